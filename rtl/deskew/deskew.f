rtl/deskew/ppr_deskew_fifo.sv
rtl/deskew/ppr_deskew.sv
