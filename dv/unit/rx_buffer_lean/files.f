+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/rx_buffer/rx_buffer.f
dv/unit/rx_buffer/rx_buffer_tb_pkg.sv
dv/unit/rx_buffer/tb.sv
