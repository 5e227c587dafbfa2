[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -G DEPTH=4 -G ORDER=1 ppr_pkg.sv ppr_ram_1r1w.sv fakeregfile_64x64.sv ppr_deskew_fifo.sv deskew_fifo_formal.sv --top deskew_fifo_formal
prep -top deskew_fifo_formal
async2sync

[files]
../../rtl/pkg/ppr_pkg.sv
../../rtl/common/ppr_ram_1r1w.sv
../../rtl/deskew/ppr_deskew_fifo.sv
fakeregfile_64x64.sv
deskew_fifo_formal.sv
