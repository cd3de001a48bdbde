rtl/ipk_pkg.sv
rtl/ipk_reg_pkg.sv
rtl/ipk_alu_pkg.sv
rtl/ipk_sha_const_pkg.sv
rtl/ipk_sha_pkg.sv
rtl/ipk_mont_pkg.sv
rtl/ipk_ucode_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_lite_sub.sv
rtl/ipk_host_regs.sv
rtl/ipk_rot_regs.sv
rtl/ipk_wrr_arb.sv
rtl/ipk_qmgr.sv
rtl/ipk_cmpl.sv
rtl/ipk_dma_burst.sv
rtl/ipk_dma_rd_ctx.sv
rtl/ipk_dma_rd.sv
rtl/ipk_dma_wr.sv
rtl/ipk_dma.sv
rtl/ipk_keystore.sv
rtl/ipk_entropy.sv
rtl/ipk_mul64.sv
rtl/ipk_mont_link.sv
rtl/ipk_mont_pe.sv
rtl/ipk_mont_sched.sv
rtl/ipk_mont_feed.sv
rtl/ipk_mont_wq.sv
rtl/ipk_mont_out.sv
rtl/ipk_mont_array.sv
rtl/ipk_ucode_rom.sv
rtl/ipk_seq_count.sv
rtl/ipk_seq_decode.sv
rtl/ipk_seq_sb.sv
rtl/ipk_seq_train.sv
rtl/ipk_seq.sv
rtl/ipk_sha512.sv
rtl/ipk_alu_n0.sv
rtl/ipk_alu_exec.sv
rtl/ipk_alu.sv
rtl/ipk_opmem.sv
rtl/ipk_thread_decode.sv
rtl/ipk_thread_stage.sv
rtl/ipk_thread_svc.sv
rtl/ipk_thread_wrq.sv
rtl/ipk_thread.sv
rtl/ipk_top.sv
