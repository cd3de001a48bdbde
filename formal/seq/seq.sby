# =============================================================================
# seq.sby : timing isolation proof of two sequencer copies
# =============================================================================

[tasks]
bmc
fixed
stalls
abort

[options]
bmc: mode bmc
bmc: depth 26
fixed: mode bmc
fixed: depth 2500
stalls: mode bmc
stalls: depth 2700
abort: mode bmc
abort: depth 1100

[engines]
bmc: smtbmc yices
fixed: abc bmc3
stalls: abc bmc3
abort: abc bmc3

[script]
bmc: read_slang -DSYNTHESIS -DFORMAL --top fv_seq_pair ipk_pkg.sv ipk_ucode_pkg.sv ipk_ucode_rom.sv ipk_seq_count.sv ipk_seq_decode.sv ipk_seq_sb.sv ipk_seq_train.sv ipk_seq.sv fv_seq_env.sv fv_seq_pair.sv
fixed: read_slang -DSYNTHESIS -DFORMAL -G FIXED=1 -G END_BOUND=2450 --top fv_seq_pair ipk_pkg.sv ipk_ucode_pkg.sv ipk_ucode_rom.sv ipk_seq_count.sv ipk_seq_decode.sv ipk_seq_sb.sv ipk_seq_train.sv ipk_seq.sv fv_seq_env.sv fv_seq_pair.sv
abort: read_slang -DSYNTHESIS -DFORMAL -G FIXED=1 -G ABORT_AT=900 -G END_BOUND=1000 --top fv_seq_pair ipk_pkg.sv ipk_ucode_pkg.sv ipk_ucode_rom.sv ipk_seq_count.sv ipk_seq_decode.sv ipk_seq_sb.sv ipk_seq_train.sv ipk_seq.sv fv_seq_env.sv fv_seq_pair.sv
stalls: read_slang -DSYNTHESIS -DFORMAL -G FIXED=1 -G STALLS=1 -G E_BYTES=16 -G N_BITS=64 -G END_BOUND=2650 --top fv_seq_pair ipk_pkg.sv ipk_ucode_pkg.sv ipk_ucode_rom.sv ipk_seq_count.sv ipk_seq_decode.sv ipk_seq_sb.sv ipk_seq_train.sv ipk_seq.sv fv_seq_env.sv fv_seq_pair.sv
prep -top fv_seq_pair
flatten
memory_map
opt -fast

[files]
rtl/ipk_pkg.sv
rtl/ipk_ucode_pkg.sv
rtl/ipk_ucode_rom.sv
rtl/ipk_seq_count.sv
rtl/ipk_seq_decode.sv
rtl/ipk_seq_sb.sv
rtl/ipk_seq_train.sv
rtl/ipk_seq.sv
formal/seq/fv_seq_env.sv
formal/seq/fv_seq_pair.sv
