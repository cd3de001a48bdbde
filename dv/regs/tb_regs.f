rtl/ipk_pkg.sv
rtl/ipk_reg_pkg.sv
rtl/ipk_lite_sub.sv
rtl/ipk_host_regs.sv
rtl/ipk_rot_regs.sv
dv/regs/tb_regs.sv
