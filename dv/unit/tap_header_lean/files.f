+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
-f rtl/common/common.f
-f rtl/tap/tap.f
dv/unit/tap_header/tb.sv
