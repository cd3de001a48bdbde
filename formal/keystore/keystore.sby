# =============================================================================
# keystore.sby : key store read port ownership proof
# =============================================================================

[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL --top fv_keystore ipk_pkg.sv fv_ram_echo.sv ipk_keystore.sv fv_keystore.sv
prep -top fv_keystore

[files]
rtl/ipk_pkg.sv
formal/keystore/fv_ram_echo.sv
rtl/ipk_keystore.sv
formal/keystore/fv_keystore.sv
