[tasks]
mmx_s2
mmx_s2_exact
mmx_s2_full
mm_s2
mmx_s3
mm_s3

[options]
mode bmc
mmx_s2: depth 112
mmx_s2_exact: depth 112
mmx_s2_full: depth 160
mm_s2: depth 112
mmx_s3: depth 150
mm_s3: depth 140
mmx_s2: skip 108
mmx_s2_exact: skip 108
mmx_s2_full: skip 156
mm_s2: skip 108
mmx_s3: skip 146
mm_s3: skip 136

[engines]
smtbmc --nopresat bitwuzla

[script]
mmx_s2: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont -G FV_WORDS=2 -G FV_ROWS=2 -G FV_MMX=1 -G FV_BOUND=110
mmx_s2_exact: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont -G FV_WORDS=2 -G FV_ROWS=2 -G FV_MMX=1 -G FV_BOUND=110 -G FV_EXACT=1
mmx_s2_full: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont -G FV_WORDS=2 -G FV_ROWS=5 -G FV_MMX=1 -G FV_BOUND=158
mm_s2: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont -G FV_WORDS=2 -G FV_ROWS=5 -G FV_MMX=0 -G FV_BOUND=110
mmx_s3: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont -G FV_WORDS=3 -G FV_ROWS=3 -G FV_MMX=1 -G FV_BOUND=148
mm_s3: read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_mont -G FV_WORDS=3 -G FV_ROWS=6 -G FV_MMX=0 -G FV_BOUND=137
prep -top fv_mont
memory_map
opt -fast

[files]
files.f
../../rtl/ipk_pkg.sv
../../rtl/ipk_mont_pkg.sv
../../rtl/ipk_ram_sp.sv
../../rtl/ipk_mul64.sv
../../rtl/ipk_mont_pe.sv
../../rtl/ipk_mont_feed.sv
../../rtl/ipk_mont_out.sv
../../rtl/ipk_mont_array.sv
fv_mont.sv
