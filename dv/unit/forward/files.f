rtl/pkg/ppr_pkg.sv
rtl/common/ppr_ram_1r1w.sv
-f rtl/common/macros.f
-f rtl/forward/forward.f
dv/unit/forward/fwd_stream_pkg.sv
dv/unit/forward/tb.sv
