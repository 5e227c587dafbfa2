[tasks]
reset_clk0
reset_none

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
reset_clk0: read_slang -D FORMAL -G RESET_CLK0=1 ICGx1_ASAP7_75t_R.sv ppr_clock_gate.sv ppr_clock_mux.sv clock_mux_formal.sv --top clock_mux_formal
reset_none: read_slang -D FORMAL -G RESET_CLK0=0 ICGx1_ASAP7_75t_R.sv ppr_clock_gate.sv ppr_clock_mux.sv clock_mux_formal.sv --top clock_mux_formal
prep -top clock_mux_formal
chtype -map $dff $__step_dff w:gclk %co1:+[CLK] t:$dff %i
chtype -map $aldff $__race_aldff w:clk0 w:clk1 %u %co1:+[CLK] t:$aldff %i
techmap -map race_map.v t:$__step_dff t:$__race_*
opt_clean

[files]
../tap_reset/race_map.v
../../rtl/common/macros/ICGx1_ASAP7_75t_R.sv
../../rtl/common/ppr_clock_gate.sv
../../rtl/common/ppr_clock_mux.sv
clock_mux_formal.sv
