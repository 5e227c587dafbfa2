// =============================================================================
// ppr_lane_descramble.sv : 64b/66b descrambler with IDLE detection
// =============================================================================
module ppr_lane_descramble
  import ppr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic [BLOCK_BITS-1:0] in_block,
    output logic                  out_valid,
    output logic [BLOCK_BITS-1:0] out_plain,
    output logic                  out_idle
);

  localparam int unsigned PAYLOAD_BITS = BLOCK_BITS - 2;
  localparam int unsigned TAP_DISTANCE = SCRAMBLER_BITS - SCRAMBLER_TAP;

  // ---------------------------------------------------------------------------
  // Descrambler
  // ---------------------------------------------------------------------------
  // The history holds the last received scrambled bits, oldest at bit 0, so
  // received[SCRAMBLER_BITS+i] is payload bit i and the taps sit 39 and 58
  // positions below it.
  logic [             SCRAMBLER_BITS-1:0] history_q;
  logic [SCRAMBLER_BITS+PAYLOAD_BITS-1:0] received;
  logic [               PAYLOAD_BITS-1:0] payload;
  logic                                   idle;

  assign received = {in_block[BLOCK_BITS-1:2], history_q};

  for (genvar i = 0; i < PAYLOAD_BITS; i++) begin : g_descramble
    assign payload[i] = received[SCRAMBLER_BITS+i] ^ received[TAP_DISTANCE+i] ^ received[i];
  end

  // IDLE block
  assign idle = in_block[1:0] == SYNC_CTRL && payload[7:0] == CHAR_IDLE;

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    history_q <= received[PAYLOAD_BITS+:SCRAMBLER_BITS];
    out_plain <= {payload, in_block[1:0]};
    out_idle  <= idle;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read resets as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_block_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_plain, out_idle}
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
