// =============================================================================
// race_map.v : flops that settle either way on a changing input
// =============================================================================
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

// Each selected flop samples, bit by bit, the value of its input in the step
// before its edge or in the step before that, whichever the prover picks. The
// two differ only where the input changed in the step before the edge.
module \$__race_dff (CLK, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;
  wire [WIDTH-1:0] previous;
  wire [WIDTH-1:0] pick;
  \$ff #(.WIDTH(WIDTH)) previous_ff (.D(D), .Q(previous));
  \$anyseq #(.WIDTH(WIDTH)) pick_any (.Y(pick));
  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D(D ^ ((D ^ previous) & pick)),
      .Q(Q)
  );
endmodule

module \$__race_adff (CLK, ARST, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  parameter ARST_POLARITY = 1;
  parameter ARST_VALUE = 0;
  input CLK, ARST;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;
  wire [WIDTH-1:0] previous;
  wire [WIDTH-1:0] pick;
  \$ff #(.WIDTH(WIDTH)) previous_ff (.D(D), .Q(previous));
  \$anyseq #(.WIDTH(WIDTH)) pick_any (.Y(pick));
  \$adff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY),
      .ARST_POLARITY(ARST_POLARITY),
      .ARST_VALUE(ARST_VALUE)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .ARST(ARST),
      .D(D ^ ((D ^ previous) & pick)),
      .Q(Q)
  );
endmodule

module \$__race_aldff (CLK, ALOAD, AD, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  parameter ALOAD_POLARITY = 1;
  input CLK, ALOAD;
  input [WIDTH-1:0] AD;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;
  wire [WIDTH-1:0] previous;
  wire [WIDTH-1:0] pick;
  \$ff #(.WIDTH(WIDTH)) previous_ff (.D(D), .Q(previous));
  \$anyseq #(.WIDTH(WIDTH)) pick_any (.Y(pick));
  \$aldff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY),
      .ALOAD_POLARITY(ALOAD_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .ALOAD(ALOAD),
      .AD(AD),
      .D(D ^ ((D ^ previous) & pick)),
      .Q(Q)
  );
endmodule
