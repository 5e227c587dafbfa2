+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
rtl/common/ppr_reset_sync.sv
rtl/common/ppr_sync_bit.sv
rtl/common/ppr_reset_hold.sv
rtl/common/ppr_async_fifo.sv
dv/unit/async_fifo/async_fifo_tb_pkg.sv
dv/unit/async_fifo/async_fifo_if.sv
dv/unit/async_fifo/tb.sv
