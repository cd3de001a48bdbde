rtl/ipk_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_thread_wrq.sv
rtl/ipk_thread_decode.sv
rtl/ipk_thread_stage.sv
rtl/ipk_thread_svc.sv
rtl/ipk_thread.sv
dv/thread/tb_thread.sv
