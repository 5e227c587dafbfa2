+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
rtl/common/ppr_reset_sync.sv
rtl/common/ppr_sync_bit.sv
rtl/common/ppr_reset_hold.sv
rtl/common/ppr_async_fifo.sv
-f rtl/lane_rx/lane_rx.f
dv/unit/lane_rx/lane_rx_tb_pkg.sv
dv/unit/lane_rx/lane_rx_if.sv
dv/unit/lane_rx/tb.sv
