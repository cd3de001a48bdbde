+define+IPK_TB_PE_RESULT=tb_top.dut.u_mont_array.o_wr_data
+define+IPK_TB_ROM_ADDR=tb_top.dut.rom_addr
+define+IPK_TB_PE_WRITE=tb_top.dut.u_mont_array
+define+IPK_TB_HELD_FLIP
+define+IPK_TB_WQ_FREE0=tb_top.dut.u_mont_array.g_thread[0].u_out.u_wq.free
+define+IPK_TB_WQ_FREE1=tb_top.dut.u_mont_array.g_thread[1].u_out.u_wq.free
-f rtl/ipk.f
dv/top/ipk_tb_lite_master.sv
dv/top/ipk_tb_axi_mem.sv
dv/top/ipk_tb_axi_check.sv
dv/top/ipk_tb_lite_check.sv
dv/top/ipk_tb_entropy.sv
dv/top/ipk_tb_ecc_pkg.sv
dv/top/tb_top.sv
