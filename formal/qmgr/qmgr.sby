# =============================================================================
# qmgr.sby : job ordering proof of the queue manager and completion unit
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top ipk_qmgr_formal ipk_pkg.sv ipk_wrr_arb.sv ipk_qmgr.sv ipk_cmpl.sv ipk_qmgr_formal.sv
prep -top ipk_qmgr_formal

[files]
rtl/ipk_pkg.sv
rtl/ipk_wrr_arb.sv
rtl/ipk_qmgr.sv
rtl/ipk_cmpl.sv
formal/qmgr/ipk_qmgr_formal.sv
