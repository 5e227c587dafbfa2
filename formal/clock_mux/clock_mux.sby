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
techmap -map step_map.v t:$__step_dff
opt_clean

[files]
../../rtl/common/macros/ICGx1_ASAP7_75t_R.sv
../../rtl/common/ppr_clock_gate.sv
../../rtl/common/ppr_clock_mux.sv
clock_mux_formal.sv

[file step_map.v]
// Harness flops on gclk become flops of the solver step, because the
// frontend does not take gclk as the global clock
module \$__step_dff (CLK, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;
  \$ff #(.WIDTH(WIDTH)) _TECHMAP_REPLACE_ (.D(D), .Q(Q));
endmodule
