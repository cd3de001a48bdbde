rtl/ipk_pkg.sv
formal/keystore/fv_ram_echo.sv
rtl/ipk_keystore.sv
formal/keystore/fv_keystore_rtl_sva.sv
formal/keystore/fv_keystore.sv
formal/keystore/fv_keystore_sva.sv
formal/keystore/tb_fv_keystore.sv
