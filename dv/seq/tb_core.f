rtl/ipk_pkg.sv
rtl/ipk_alu_pkg.sv
rtl/ipk_sha_const_pkg.sv
rtl/ipk_sha_pkg.sv
rtl/ipk_mont_pkg.sv
rtl/ipk_ucode_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_ucode_rom.sv
rtl/ipk_seq_count.sv
rtl/ipk_seq_decode.sv
rtl/ipk_seq_sb.sv
rtl/ipk_seq_train.sv
rtl/ipk_seq.sv
dv/seq/tb_seq_pkg.sv
rtl/ipk_mul64.sv
rtl/ipk_mont_link.sv
rtl/ipk_mont_pe.sv
rtl/ipk_mont_sched.sv
rtl/ipk_mont_feed.sv
rtl/ipk_mont_wq.sv
rtl/ipk_mont_out.sv
rtl/ipk_mont_array.sv
rtl/ipk_sha512.sv
rtl/ipk_alu_n0.sv
rtl/ipk_alu_exec.sv
rtl/ipk_alu.sv
rtl/ipk_opmem.sv
dv/seq/tb_core_thread.sv
dv/seq/tb_core.sv
