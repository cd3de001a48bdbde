rtl/ipk_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_dma_burst.sv
rtl/ipk_dma_rd_ctx.sv
rtl/ipk_dma_rd.sv
rtl/ipk_dma_wr.sv
rtl/ipk_dma.sv
dv/dma/tb_dma.sv
