rtl/framer/ppr_crc32.sv
rtl/framer/ppr_framer.sv
