rtl/pkg/ppr_pkg.sv
-f rtl/common/common.f
-f rtl/lane_rx/lane_rx.f
-f rtl/deskew/deskew.f
-f rtl/framer/framer.f
-f rtl/cmd/cmd.f
-f rtl/rx_buffer/rx_buffer.f
-f rtl/capture/capture.f
-f rtl/scan/scan_dist.f
-f rtl/scan/scan_collect.f
-f rtl/forward/forward.f
-f rtl/tx/tx.f
-f rtl/tap/tap.f
rtl/top/ppr_hstap.sv
