# =============================================================================
# m18.sby : equivalence of the thread and its M18 mutant copy
# =============================================================================

[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
prove: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_thread_m18 ipk_pkg.sv ipk_ram_sp.sv ipk_thread_wrq.sv ipk_thread_decode.sv ipk_thread_stage.sv ipk_thread_svc.sv ipk_thread.sv ipk_thread_m18.sv fv_thread_m18.sv
prep -top fv_thread_m18
memory_map
opt -fast

[files]
rtl/ipk_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_thread_wrq.sv
rtl/ipk_thread_decode.sv
rtl/ipk_thread_stage.sv
rtl/ipk_thread_svc.sv
rtl/ipk_thread.sv
${M18_COPY}/ipk_thread_m18.sv
formal/thread/fv_thread_m18.sv
