rtl/pkg/ppr_pkg.sv
-f rtl/framer/framer.f
dv/unit/crc32/tb.sv
