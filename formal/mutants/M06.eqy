# =============================================================================
# M06.eqy : read data stage of the DMA with mutant M06
# =============================================================================
# The beat registers of the mutant load on every cycle with rready high, but a
# beat is used only while r_valid_r is set, which both designs set alike. The
# beat registers, and every net of the read contexts that carries a beat
# field before it is qualified by the beat's valid, are left unmatched, so
# the partitions that read them hold r_valid_r too. The bank RAMs are mapped
# to registers, whose words are compared like any other register.

[gold]
read_slang -DSYNTHESIS --top ipk_dma_rd rtl/ipk_pkg.sv rtl/ipk_ram_sp.sv rtl/ipk_dma_burst.sv rtl/ipk_dma_rd_ctx.sv rtl/ipk_dma_rd.sv
prep -top ipk_dma_rd
flatten
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --top ipk_dma_rd rtl/ipk_pkg.sv rtl/ipk_ram_sp.sv rtl/ipk_dma_burst.sv rtl/ipk_dma_rd_ctx.sv @GATE@/ipk_dma_rd.sv
prep -top ipk_dma_rd
flatten
memory_map
opt_clean

[match ipk_dma_rd]
gold-nomatch r_valid_r
gold-nomatch r_id_r
gold-nomatch r_data_r
gold-nomatch r_resp_r
gold-nomatch *.r_mine
gold-nomatch *.i_r_valid
gold-nomatch *.i_r_region
gold-nomatch *.i_r_data
gold-nomatch *.i_r_resp
gold-nomatch *.wr_addr
gold-nomatch *.wr_bank
gold-nomatch *.r_cnt
gold-nomatch *.r_entry
gold-nomatch *.r_error
gold-nomatch *.poison_resp
gold-nomatch *.bank_we
gold-nomatch *.bank_addr
gold-nomatch *.u_bank.i_en
gold-nomatch *.u_bank.i_we
gold-nomatch *.u_bank.i_addr
gold-nomatch *.u_bank.i_wdata

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 4
engine abc pdr
