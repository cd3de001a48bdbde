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
dv/mont/tb_mont.sv
