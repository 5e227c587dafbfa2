+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
-f rtl/common/common.f
rtl/common/macros/ICGx1_ASAP7_75t_R.sv
dv/unit/common_sync/tb_sync_bit_bench.sv
dv/unit/common_sync/tb_sync_pulse_bench.sv
dv/unit/common_sync/tb_clock_bench.sv
dv/unit/common_sync/tb.sv
