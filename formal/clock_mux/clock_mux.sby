[tasks]
reset_clk0
reset_none

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
reset_clk0: read_slang -D FORMAL -G RESET_CLK0=1 ppr_clock_mux.sv clock_mux_formal.sv --top clock_mux_formal
reset_none: read_slang -D FORMAL -G RESET_CLK0=0 ppr_clock_mux.sv clock_mux_formal.sv --top clock_mux_formal
prep -top clock_mux_formal

[files]
../../rtl/common/ppr_clock_mux.sv
clock_mux_formal.sv
