rtl/common/ppr_reset_sync.sv
rtl/common/ppr_sync_bit.sv
rtl/common/ppr_reset_hold.sv
rtl/common/ppr_sync_pulse.sv
rtl/common/ppr_clock_gate.sv
rtl/common/ppr_clock_mux.sv
rtl/common/ppr_ram_sp.sv
rtl/common/ppr_ram_1r1w.sv
rtl/common/ppr_async_fifo.sv
rtl/common/ppr_pulse_queue.sv
