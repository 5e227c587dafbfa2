rtl/tap/ppr_tap_fsm.sv
rtl/tap/ppr_tap_shift.sv
rtl/tap/ppr_tap.sv
rtl/tap/ppr_status.sv
rtl/tap/ppr_regs.sv
rtl/tap/ppr_bridge.sv
rtl/tap/ppr_resp_mux.sv
