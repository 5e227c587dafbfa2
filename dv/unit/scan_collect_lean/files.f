+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
rtl/common/ppr_ram_sp.sv
rtl/common/ppr_ram_1r1w.sv
-f rtl/common/macros.f
-f rtl/scan/scan_collect.f
dv/unit/scan_collect/scan_collect_tb_pkg.sv
dv/unit/scan_collect/tb.sv
