rtl/ipk_pkg.sv
rtl/ipk_wrr_arb.sv
rtl/ipk_qmgr.sv
rtl/ipk_cmpl.sv
dv/qmgr/tb_qmgr.sv
