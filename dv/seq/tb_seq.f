rtl/ipk_pkg.sv
rtl/ipk_ucode_pkg.sv
rtl/ipk_ucode_rom.sv
rtl/ipk_seq_count.sv
rtl/ipk_seq_decode.sv
rtl/ipk_seq_sb.sv
rtl/ipk_seq_train.sv
rtl/ipk_seq.sv
dv/seq/tb_seq_pkg.sv
dv/seq/tb_seq_env.sv
dv/seq/tb_seq.sv
