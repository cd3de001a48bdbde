rtl/ipk_pkg.sv
rtl/ipk_mont_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_mul64.sv
rtl/ipk_mont_link.sv
rtl/ipk_mont_pe.sv
rtl/ipk_mont_sched.sv
rtl/ipk_mont_feed.sv
rtl/ipk_mont_wq.sv
rtl/ipk_mont_out.sv
rtl/ipk_mont_array.sv
formal/mont/fv_mont_cells.sv
formal/mont/fv_mont_row.sv
formal/mont/fv_mont_ref.sv
formal/mont/fv_mont.sv
formal/mont/fv_mont_step.sv
formal/mont/fv_mont_sum.sv
formal/mont/fv_mul.sv
formal/mont/fv_mont_wq.sv
dv/mont/tb_mont_fv.sv
