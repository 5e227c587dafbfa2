`verilator_config
// Waivers for Verilator -Wall, each with its reason

// Package constants serve every unit; a build need not use each one
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/ppr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/ppr_pkg.sv"

// frm_t.abort names the framer's abort flag; the clash is only with a C library name
lint_off -rule SYMRSVDWORD -file "*/rtl/pkg/ppr_pkg.sv"
lint_off -rule SYMRSVDWORD -file "rtl/pkg/ppr_pkg.sv"
