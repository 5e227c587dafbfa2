rtl/pkg/ppr_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/framer/framer.f
rtl/cmd/ppr_cmd_ingress.sv
-f rtl/forward/forward.f
dv/unit/length_limit/tb.sv
