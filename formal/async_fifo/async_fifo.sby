[tasks]
hold
no_hold

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
hold:    read_slang -D FORMAL -G HOLD=1 ppr_pkg.sv ppr_sync_bit.sv ppr_reset_sync.sv ppr_reset_hold.sv ppr_async_fifo.sv async_fifo_formal.sv --top async_fifo_formal
no_hold: read_slang -D FORMAL -G HOLD=0 ppr_pkg.sv ppr_sync_bit.sv ppr_reset_sync.sv ppr_reset_hold.sv ppr_async_fifo.sv async_fifo_formal.sv --top async_fifo_formal
prep -top async_fifo_formal

[files]
../../rtl/pkg/ppr_pkg.sv
../../rtl/common/ppr_sync_bit.sv
../../rtl/common/ppr_reset_sync.sv
../../rtl/common/ppr_reset_hold.sv
../../rtl/common/ppr_async_fifo.sv
async_fifo_formal.sv
