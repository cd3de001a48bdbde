`verilator_config
// =============================================================================
// lint_waivers.vlt : lint waivers of the shipped build, each with its reason
// =============================================================================

// Struct fields named queue are design identifiers, never C++ symbols of the model
lint_off -rule SYMRSVDWORD

// Package constants of the specification are also read by benches and software
lint_off -rule UNUSEDPARAM -file "*/ipk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ipk_reg_pkg.sv"
