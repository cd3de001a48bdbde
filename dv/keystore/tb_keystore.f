rtl/ipk_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_keystore.sv
dv/keystore/tb_keystore.sv
