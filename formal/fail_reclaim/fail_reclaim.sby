[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS ppr_pkg.sv ppr_rx_buffer_write.sv fail_reclaim_formal.sv --top fail_reclaim_formal
prep -top fail_reclaim_formal
async2sync

[files]
../../rtl/pkg/ppr_pkg.sv
../../rtl/rx_buffer/ppr_rx_buffer_write.sv
fail_reclaim_formal.sv
