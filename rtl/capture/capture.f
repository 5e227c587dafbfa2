rtl/capture/ppr_capture.sv
