rtl/cmd/ppr_cmd_ingress.sv
rtl/cmd/ppr_cmd_layout.sv
rtl/cmd/ppr_cmd_exec.sv
rtl/cmd/ppr_cmd.sv
