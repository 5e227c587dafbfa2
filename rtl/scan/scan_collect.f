rtl/scan/ppr_scan_compress_setup.sv
rtl/scan/ppr_scan_compress.sv
rtl/scan/ppr_scan_pack.sv
rtl/scan/ppr_scan_sample_fifo.sv
rtl/scan/ppr_scan_compare.sv
rtl/scan/ppr_scan_collect.sv
rtl/scan/ppr_resp_buffer.sv
