-f rtl/ppr_default.f
+incdir+dv/common
+incdir+dv/top
dv/common/ppr_tb_ctrl_if.sv
dv/common/ppr_tb_pkg.sv
dv/common/ppr_tb_clock.sv
dv/common/ppr_tb_tiles.sv
dv/top/ppr_top_tests_pkg.sv
dv/top/tb.sv
