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
formal/seq/fv_seq_pair_sva.sv
formal/seq/fv_seq_end_sva.sv
formal/seq/tb_fv_seq.sv
formal/seq/fv_seq_bound_sva.sv
