rtl/ipk_pkg.sv
rtl/ipk_wrr_arb.sv
rtl/ipk_qmgr.sv
rtl/ipk_cmpl.sv
formal/qmgr/ipk_qmgr_formal.sv
formal/qmgr/ipk_cmpl_lemmas.sv
formal/qmgr/fv_qmgr_sva.sv
formal/qmgr/fv_cmpl_lemmas_sva.sv
formal/qmgr/tb_fv_qmgr.sv
