rtl/ipk_pkg.sv
rtl/ipk_alu_pkg.sv
rtl/ipk_sha_const_pkg.sv
rtl/ipk_sha_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_opmem.sv
rtl/ipk_sha512.sv
rtl/ipk_alu_n0.sv
rtl/ipk_alu_exec.sv
rtl/ipk_alu.sv
dv/alu/tb_alu.sv
