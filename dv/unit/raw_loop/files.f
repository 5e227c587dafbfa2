rtl/pkg/ppr_pkg.sv
rtl/common/ppr_reset_sync.sv
rtl/common/ppr_sync_bit.sv
rtl/common/ppr_reset_hold.sv
rtl/common/ppr_async_fifo.sv
-f rtl/lane_rx/lane_rx.f
-f rtl/tx/tx.f
dv/unit/raw_loop/tb.sv
