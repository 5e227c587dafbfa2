+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros.f
dv/unit/common_ram/tb_ram_sp_bench.sv
dv/unit/common_ram/tb_ram_1r1w_bench.sv
dv/unit/common_ram/tb.sv
