# =============================================================================
# M26.eqy : ALU execute stage with mutant M26
# =============================================================================
# The mutant resets lowbit_r to 1. The stage reads it only for a beat that
# does not open its pass, after the opening beat has loaded it. lowbit_r, the
# adder input and results that follow it, the beat tags on their way in, and
# the handshakes that order the beats through the add stage, the n0' engine
# and the forwarding buffer are left unmatched, so the partitions that read
# lowbit_r hold the stage's own order of beats. A reset leaves an old tag in
# the add stage, so the adder input and results differ after a reset until
# the stage is valid again, and only then are they written.

[gold]
read_slang -DSYNTHESIS --top fv_alu_exec_first rtl/ipk_pkg.sv rtl/ipk_alu_pkg.sv rtl/ipk_alu_n0.sv rtl/ipk_alu_exec.sv formal/mutants/fv_alu_exec_first.sv
prep -top fv_alu_exec_first
flatten

[gate]
read_slang -DSYNTHESIS --top fv_alu_exec_first rtl/ipk_pkg.sv rtl/ipk_alu_pkg.sv rtl/ipk_alu_n0.sv @GATE@/ipk_alu_exec.sv formal/mutants/fv_alu_exec_first.sv
prep -top fv_alu_exec_first
flatten

[match fv_alu_exec_first]
gold-nomatch popped_r
gold-nomatch tag
gold-nomatch beat_pop
gold-nomatch u_exec.o_beat_pop
gold-nomatch /u_exec\.(in_tag|i_beat_tag)/
gold-nomatch u_exec.lowbit_r
gold-nomatch u_exec.add_y
gold-nomatch u_exec.carry_out
gold-nomatch u_exec.res0
gold-nomatch u_exec.res1
gold-nomatch /u_exec\.(a_valid_r|a_tag_r|a_accept|a_to_w|load_a|queue_to_a|n0_.*)/
gold-nomatch /u_exec\.u_n0\.(state_r|o_busy|o_done|i_start|i_take)/
gold-nomatch /u_exec\.fwd_(push|pop|index)/

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 4
engine abc pdr
