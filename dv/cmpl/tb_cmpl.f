rtl/ipk_pkg.sv
rtl/ipk_cmpl.sv
dv/cmpl/tb_cmpl.sv
