rtl/ipk_pkg.sv
rtl/ipk_entropy.sv
dv/entropy/tb_entropy.sv
