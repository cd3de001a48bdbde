rtl/ipk_pkg.sv
rtl/ipk_cmpl.sv
formal/qmgr/ipk_cmpl_formal.sv
formal/qmgr/ipk_cmpl_lemmas.sv
formal/qmgr/fv_cmpl_sva.sv
formal/qmgr/fv_cmpl_lemmas_sva.sv
formal/qmgr/tb_fv_cmpl.sv
