rtl/forward/ppr_forward.sv
