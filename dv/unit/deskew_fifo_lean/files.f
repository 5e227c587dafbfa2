+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
rtl/common/ppr_ram_1r1w.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
-f rtl/deskew/deskew.f
dv/unit/deskew_fifo/tb.sv
