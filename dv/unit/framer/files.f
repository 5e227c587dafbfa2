rtl/pkg/ppr_pkg.sv
-f rtl/framer/framer.f
dv/unit/framer/framer_tb_pkg.sv
dv/unit/framer/tb.sv
