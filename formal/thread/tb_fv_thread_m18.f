rtl/ipk_pkg.sv
rtl/ipk_ram_sp.sv
rtl/ipk_thread_wrq.sv
rtl/ipk_thread_decode.sv
rtl/ipk_thread_stage.sv
rtl/ipk_thread_svc.sv
rtl/ipk_thread.sv
ipk_thread_m18.sv
formal/thread/fv_thread_m18.sv
formal/thread/tb_fv_thread_m18.sv
