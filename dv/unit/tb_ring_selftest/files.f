rtl/pkg/ppr_pkg.sv
+define+PPR_TB_DEVICE=ppr_tb_device_model
+incdir+dv/common
+incdir+dv/top
dv/common/ppr_tb_ctrl_if.sv
dv/common/ppr_tb_pkg.sv
dv/common/ppr_tb_clock.sv
dv/common/ppr_tb_tiles.sv
dv/unit/tb_ring_selftest/ppr_tb_device_model.sv
dv/top/ppr_top_tests_pkg.sv
dv/top/tb.sv
+STANDIN=1
