rtl/cmd/ppr_cmd_exec_pkg.sv
rtl/cmd/ppr_cmd_ingress.sv
rtl/cmd/ppr_cmd_layout.sv
rtl/cmd/ppr_cmd_record_queue.sv
rtl/cmd/ppr_cmd_scan_check.sv
rtl/cmd/ppr_cmd_response_queue.sv
rtl/cmd/ppr_cmd_exec.sv
rtl/cmd/ppr_cmd.sv
