rtl/rx_buffer/ppr_rx_buffer_write.sv
rtl/rx_buffer/ppr_rx_buffer_banks.sv
rtl/rx_buffer/ppr_rx_buffer_read.sv
rtl/rx_buffer/ppr_rx_buffer_prefetch.sv
rtl/rx_buffer/ppr_rx_buffer.sv
