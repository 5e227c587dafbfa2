+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
rtl/common/ppr_ram_1r1w.sv
-f rtl/common/macros.f
-f rtl/forward/forward.f
-f rtl/tx/tx.f
dv/unit/forward/fwd_stream_pkg.sv
dv/unit/tx/tx_tb_pkg.sv
dv/unit/tx/tb.sv
