ipk_pkg.sv
ipk_mont_pkg.sv
ipk_ram_sp.sv
ipk_mul64.sv
ipk_mont_link.sv
ipk_mont_pe.sv
ipk_mont_sched.sv
ipk_mont_feed.sv
ipk_mont_wq.sv
ipk_mont_out.sv
ipk_mont_array.sv
fv_mont_cells.sv
fv_mont_row.sv
fv_mont_ref.sv
fv_mont.sv
fv_mont_step.sv
fv_mont_sum.sv
fv_mul.sv
fv_mont_wq.sv
fv_mont_wq_room.sv
