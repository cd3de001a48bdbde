rtl/ipk_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_opmem.sv
dv/opmem/tb_opmem.sv
