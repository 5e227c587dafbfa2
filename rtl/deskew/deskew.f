rtl/deskew/ppr_deskew_fifo.sv
rtl/deskew/ppr_deskew_set_reader.sv
rtl/deskew/ppr_deskew_alignment.sv
rtl/deskew/ppr_deskew.sv
