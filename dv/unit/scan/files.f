rtl/pkg/ppr_pkg.sv
rtl/common/ppr_reset_sync.sv
rtl/common/ppr_sync_bit.sv
rtl/common/ppr_clock_gate.sv
rtl/common/ppr_clock_mux.sv
rtl/capture/ppr_capture.sv
rtl/common/ppr_ram_sp.sv
rtl/common/ppr_ram_1r1w.sv
-f rtl/common/macros.f
-f rtl/scan/scan_dist.f
-f rtl/scan/scan_collect.f
dv/unit/scan/scan_tb_pkg.sv
dv/unit/scan/tb.sv
