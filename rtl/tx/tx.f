rtl/tx/ppr_tx_frame.sv
rtl/tx/ppr_tx_arb.sv
rtl/tx/ppr_tx_encode.sv
rtl/tx/ppr_tx_loop.sv
rtl/tx/ppr_tx.sv
