# =============================================================================
# qmgr.sby : job ordering proof of the queue manager and completion unit
# =============================================================================

[tasks]
prove
cover
ack
ack_cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
ack: mode prove
ack: depth 12
ack_cover: mode cover
ack_cover: depth 30

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL --top ipk_qmgr_formal ipk_pkg.sv ipk_wrr_arb.sv ipk_qmgr.sv ipk_cmpl.sv ipk_cmpl_lemmas.sv ipk_qmgr_formal.sv
prove: prep -top ipk_qmgr_formal
cover: read_slang -DSYNTHESIS -DFORMAL --top ipk_qmgr_formal ipk_pkg.sv ipk_wrr_arb.sv ipk_qmgr.sv ipk_cmpl.sv ipk_cmpl_lemmas.sv ipk_qmgr_formal.sv
cover: prep -top ipk_qmgr_formal
ack: read_slang -DSYNTHESIS -DFORMAL --top ipk_cmpl_formal ipk_pkg.sv ipk_cmpl.sv ipk_cmpl_lemmas.sv ipk_cmpl_formal.sv
ack: prep -top ipk_cmpl_formal
ack_cover: read_slang -DSYNTHESIS -DFORMAL --top ipk_cmpl_formal ipk_pkg.sv ipk_cmpl.sv ipk_cmpl_lemmas.sv ipk_cmpl_formal.sv
ack_cover: prep -top ipk_cmpl_formal

[files]
rtl/ipk_pkg.sv
prove: rtl/ipk_wrr_arb.sv
prove: rtl/ipk_qmgr.sv
cover: rtl/ipk_wrr_arb.sv
cover: rtl/ipk_qmgr.sv
rtl/ipk_cmpl.sv
formal/qmgr/ipk_cmpl_lemmas.sv
prove: formal/qmgr/ipk_qmgr_formal.sv
cover: formal/qmgr/ipk_qmgr_formal.sv
ack: formal/qmgr/ipk_cmpl_formal.sv
ack_cover: formal/qmgr/ipk_cmpl_formal.sv
