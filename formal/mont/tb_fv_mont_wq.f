rtl/ipk_pkg.sv
rtl/ipk_mont_wq.sv
formal/mont/fv_mont_wq_room.sv
formal/mont/tb_fv_mont_wq.sv
