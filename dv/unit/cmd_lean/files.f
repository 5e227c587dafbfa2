+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/cmd/cmd.f
-f rtl/rx_buffer/rx_buffer.f
dv/unit/cmd/cmd_tb_pkg.sv
dv/unit/cmd/tb.sv
