rtl/ipk_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_keystore.sv
formal/keystore/fv_keystore_rtl_sva.sv
dv/keystore/tb_keystore.sv
