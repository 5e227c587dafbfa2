rtl/scan/ppr_scan_tables.sv
rtl/scan/ppr_scan_select.sv
rtl/scan/ppr_scan_expand_ctrl.sv
rtl/scan/ppr_scan_extract.sv
rtl/scan/ppr_scan_plane.sv
rtl/scan/ppr_scan_expand.sv
rtl/scan/ppr_scan_shift_fifo.sv
rtl/scan/ppr_scan_shift_sequencer.sv
rtl/scan/ppr_scan_capture_outcome.sv
rtl/scan/ppr_scan_shift.sv
rtl/scan/ppr_scan_dist.sv
