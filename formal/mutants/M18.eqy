# =============================================================================
# M18.eqy : job controller of a thread with mutant M18
# =============================================================================
# The mutant resets error_r to 1. Every read of error_r lies outside J_IDLE,
# and both grants leave J_IDLE and clear it in the same cycle. error_r and the
# job state are left unmatched, so the partitions that read error_r hold the
# job state with its reset.

[gold]
read_slang -DSYNTHESIS --top ipk_thread rtl/ipk_pkg.sv formal/mutants/fv_ram_box.sv formal/mutants/fv_ram_cut.sv rtl/ipk_thread_wrq.sv rtl/ipk_thread_decode.sv rtl/ipk_thread_stage.sv rtl/ipk_thread_svc.sv rtl/ipk_thread.sv
prep -top ipk_thread
flatten

[gate]
read_slang -DSYNTHESIS --top ipk_thread rtl/ipk_pkg.sv formal/mutants/fv_ram_box.sv formal/mutants/fv_ram_cut.sv rtl/ipk_thread_wrq.sv rtl/ipk_thread_decode.sv rtl/ipk_thread_stage.sv rtl/ipk_thread_svc.sv @GATE@/ipk_thread.sv
prep -top ipk_thread
flatten

[match ipk_thread]
gold-nomatch error_r
gold-nomatch job_r

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 4
engine abc pdr
