[tasks]
mul
exact_mmx_s2 step
exact_mm_s2 step
exact_mmx_s3 step
exact_mm_s3 step
low_mmx step
low_mm step
sum sums
sum_small sums
words_mmx_s2 step
words_mm_s2 step
words_mmx_s3 step
words_mm_s3 step
mmx_s2 array
mmx_s2_full array
mm_s2 array
mmx_s3 array
mmx_s3_full array
mm_s3 array
mmx_s2_lanes array
wq_queue wqprove
wq_order wq
wq_dest wqroom
wq_room wqroom

[options]
mul: mode prove
mul: depth 6
step: mode bmc
step: depth 2
sums: mode prove
sums: depth 2
array: mode bmc
mmx_s2: depth 116
mmx_s2_full: depth 164
mm_s2: depth 109
mmx_s3: depth 154
mmx_s3_full: depth 202
mm_s3: depth 137
mmx_s2_lanes: depth 126
wqprove: mode prove
wqprove: depth 3
wq: mode bmc
wq_order: depth 8
wqroom: mode bmc
wq_dest: depth 12
wq_room: depth 20

[engines]
mul: smtbmc bitwuzla
step: smtbmc bitwuzla
sums: smtbmc yices
array: smtbmc --nopresat bitwuzla
wqprove: smtbmc bitwuzla
wq_order: smtbmc bitwuzla
wqroom: smtbmc yices

[script]
mul: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mul -G FV_WORD_W=8
exact_mmx_s2: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_step -G FV_WORDS=2 -G FV_MMX=1 -G FV_CHECK=0
exact_mm_s2: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_step -G FV_WORDS=2 -G FV_MMX=0 -G FV_CHECK=0
exact_mmx_s3: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_step -G FV_WORDS=3 -G FV_MMX=1 -G FV_CHECK=0
exact_mm_s3: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_step -G FV_WORDS=3 -G FV_MMX=0 -G FV_CHECK=0
low_mmx: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_step -G FV_WORDS=2 -G FV_MMX=1 -G FV_CHECK=1
low_mm: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_step -G FV_WORDS=2 -G FV_MMX=0 -G FV_CHECK=1
sum: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_sum -G FV_SMALL=0
sum_small: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_sum -G FV_SMALL=1
words_mmx_s2: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_step -G FV_WORDS=2 -G FV_MMX=1 -G FV_CHECK=2
words_mm_s2: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_step -G FV_WORDS=2 -G FV_MMX=0 -G FV_CHECK=2
words_mmx_s3: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_step -G FV_WORDS=3 -G FV_MMX=1 -G FV_CHECK=2
words_mm_s3: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_step -G FV_WORDS=3 -G FV_MMX=0 -G FV_CHECK=2
mmx_s2: read_slang -D SYNTHESIS -D FORMAL -D FV_MUL_CUT -f files.f --top fv_mont -G FV_WORDS=2 -G FV_ROWS=2 -G FV_MMX=1 -G FV_BOUND=113
mmx_s2_full: read_slang -D SYNTHESIS -D FORMAL -D FV_MUL_CUT -f files.f --top fv_mont -G FV_WORDS=2 -G FV_ROWS=5 -G FV_MMX=1 -G FV_BOUND=161
mm_s2: read_slang -D SYNTHESIS -D FORMAL -D FV_MUL_CUT -f files.f --top fv_mont -G FV_WORDS=2 -G FV_ROWS=5 -G FV_MMX=0 -G FV_BOUND=106
mmx_s3: read_slang -D SYNTHESIS -D FORMAL -D FV_MUL_CUT -f files.f --top fv_mont -G FV_WORDS=3 -G FV_ROWS=3 -G FV_MMX=1 -G FV_BOUND=151
mmx_s3_full: read_slang -D SYNTHESIS -D FORMAL -D FV_MUL_CUT -f files.f --top fv_mont -G FV_WORDS=3 -G FV_ROWS=6 -G FV_MMX=1 -G FV_BOUND=199
mm_s3: read_slang -D SYNTHESIS -D FORMAL -D FV_MUL_CUT -f files.f --top fv_mont -G FV_WORDS=3 -G FV_ROWS=6 -G FV_MMX=0 -G FV_BOUND=134
mmx_s2_lanes: read_slang -D SYNTHESIS -D FORMAL -D FV_MUL_CUT -f files.f --top fv_mont -G FV_NUM_PE=4 -G FV_WORDS=2 -G FV_ROWS=2 -G FV_MMX=1 -G FV_LANES=2 -G FV_BOUND=123
wq_queue: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_wq -G FV_CHECK=0 -G FV_ADDR_W=6
wq_order: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_wq -G FV_CHECK=2 -G FV_ADDR_W=6
wq_dest: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_wq_room -G FV_CHECK=3 -G FV_ADDR_W=9
wq_room: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont_wq_room -G FV_CHECK=1 -G FV_ADDR_W=9
mul: prep -top fv_mul
step: prep -top fv_mont_step
sums: prep -top fv_mont_sum
wqprove: prep -top fv_mont_wq
wqprove: memory_map
wqprove: opt -fast
wq: prep -top fv_mont_wq
wq: memory_map
wq: opt -fast
wqroom: prep -top fv_mont_wq_room
wqroom: memory_map
wqroom: opt -fast
array: prep -top fv_mont
array: cutpoint w:*.u_mul_ab.product_r w:*.u_mul_qm.product_r
array: memory_map
array: opt -fast

[files]
files.f
../../rtl/ipk_pkg.sv
../../rtl/ipk_mont_pkg.sv
../../rtl/ipk_ram_sp.sv
../../rtl/ipk_mul64.sv
../../rtl/ipk_mont_link.sv
../../rtl/ipk_mont_pe.sv
../../rtl/ipk_mont_sched.sv
../../rtl/ipk_mont_feed.sv
../../rtl/ipk_mont_wq.sv
../../rtl/ipk_mont_out.sv
../../rtl/ipk_mont_array.sv
fv_mont_cells.sv
fv_mont_row.sv
fv_mont_ref.sv
fv_mont.sv
fv_mont_step.sv
fv_mont_sum.sv
fv_mul.sv
fv_mont_wq.sv
fv_mont_wq_room.sv
