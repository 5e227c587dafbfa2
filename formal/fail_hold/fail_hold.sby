[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS ppr_pkg.sv ppr_cmd_exec_pkg.sv ppr_cmd_layout.sv ppr_cmd_record_queue.sv ppr_cmd_scan_check.sv ppr_cmd_response_queue.sv ppr_cmd_exec.sv fail_hold_formal.sv --top fail_hold_formal
prep -top fail_hold_formal
async2sync

[files]
../../rtl/pkg/ppr_pkg.sv
../../rtl/cmd/ppr_cmd_exec_pkg.sv
../../rtl/cmd/ppr_cmd_layout.sv
../../rtl/cmd/ppr_cmd_record_queue.sv
../../rtl/cmd/ppr_cmd_scan_check.sv
../../rtl/cmd/ppr_cmd_response_queue.sv
../../rtl/cmd/ppr_cmd_exec.sv
fail_hold_formal.sv
