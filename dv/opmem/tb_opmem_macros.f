+define+IPK_RAM_MACROS
rtl/ipk_pkg.sv
rtl/ipk_ram_sp.sv
syn/models/fakeram7_128x64.sv
rtl/ipk_opmem.sv
dv/opmem/tb_opmem.sv
