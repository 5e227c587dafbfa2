rtl/pkg/ppr_pkg.sv
+incdir+dv/common
dv/common/ppr_tb_ctrl_if.sv
dv/common/ppr_tb_pkg.sv
dv/common/ppr_tb_clock.sv
dv/unit/tb_selftest/tb.sv
