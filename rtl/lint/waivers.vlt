`verilator_config
// Waivers for Verilator -Wall, each with its reason

// Package constants serve every unit; a build need not use each one
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/ppr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/ppr_pkg.sv"

// frm_t.abort names the framer's abort flag; the clash is only with a C library name
lint_off -rule SYMRSVDWORD -file "*/rtl/pkg/ppr_pkg.sv"
lint_off -rule SYMRSVDWORD -file "rtl/pkg/ppr_pkg.sv"

// Unit outputs that no other unit reads: the lock-loss pulse (STATUS takes
// the lock level), the selection state, the RX buffer free count and the
// shift activity flag, kept at the unit ports for observation
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/ppr_hstap.sv" -match "*'lane_lock_lost'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/ppr_hstap.sv" -match "*'lane_lock_lost'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/ppr_hstap.sv" -match "*'selected'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/ppr_hstap.sv" -match "*'selected'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/ppr_hstap.sv" -match "*'target_id'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/ppr_hstap.sv" -match "*'target_id'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/ppr_hstap.sv" -match "*'free_words'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/ppr_hstap.sv" -match "*'free_words'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/ppr_hstap.sv" -match "*'shift_active'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/ppr_hstap.sv" -match "*'shift_active'*"

// The reset synchronizers' assertions sample the raw lane resets as data
lint_off -rule SYNCASYNCNET -file "*/rtl/top/ppr_hstap.sv"
lint_off -rule SYNCASYNCNET -file "rtl/top/ppr_hstap.sv"
