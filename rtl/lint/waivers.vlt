`verilator_config
// Waivers for Verilator -Wall, each with its reason

// Package constants serve every unit; a build need not use each one
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/ppr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/ppr_pkg.sv"

// frm_t.abort names the framer's abort flag; the clash is only with a C library name
lint_off -rule SYMRSVDWORD -file "*/rtl/pkg/ppr_pkg.sv"
lint_off -rule SYMRSVDWORD -file "rtl/pkg/ppr_pkg.sv"

// Status pulses and the TAP pins wait for the register file and pin TAP,
// which are not built, and the capture timeout report until the executor and
// status register take it
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/ppr_hstap.sv"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/ppr_hstap.sv"

// The reset synchronizers' assertions sample the raw lane resets as data
lint_off -rule SYNCASYNCNET -file "*/rtl/top/ppr_hstap.sv"
lint_off -rule SYNCASYNCNET -file "rtl/top/ppr_hstap.sv"
