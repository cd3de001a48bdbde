rtl/ipk_pkg.sv
rtl/ipk_sha_const_pkg.sv
rtl/ipk_sha_pkg.sv
rtl/ipk_sha512.sv
