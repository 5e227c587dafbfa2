+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
rtl/common/ppr_reset_sync.sv
rtl/common/ppr_sync_bit.sv
rtl/common/ppr_clock_gate.sv
rtl/common/macros/ICGx1_ASAP7_75t_R.sv
rtl/common/ppr_clock_mux.sv
rtl/capture/ppr_capture.sv
-f rtl/scan/scan_dist.f
dv/unit/scan_dist/scan_dist_tb_pkg.sv
dv/unit/scan_dist/tb.sv
