// =============================================================================
// ppr_resp_mux.sv : collector and bridge into one response buffer
// =============================================================================
module ppr_resp_mux
  import ppr_pkg::*;
#(
    parameter type beat_t = colword_t
) (
    input logic core_clk,
    input logic core_rst_n,

    input  logic  collect_valid,
    input  beat_t collect,
    output logic  collect_ready,
    output logic  collect_released,

    input  logic  bridge_valid,
    input  beat_t bridge,
    output logic  bridge_ready,

    output logic  out_valid,
    output beat_t out,
    input  logic  out_ready,
    input  logic  released
);

  // The buffer holds at most three payloads, so four owner entries suffice.
  localparam int unsigned OWNER_DEPTH = 4;
  localparam int unsigned OWNER_AW = $clog2(OWNER_DEPTH);

  // ---------------------------------------------------------------------------
  // Payload lock
  // ---------------------------------------------------------------------------
  // A payload is passed whole, from its first beat to its last, and a beat
  // once offered stays offered. The collector wins when both start together.
  logic open_q;
  logic open_bridge_q;
  logic offered_q;
  logic offered_bridge_q;
  logic use_bridge;
  logic take;

  always_comb begin
    if (open_q) begin
      use_bridge = open_bridge_q;
    end else if (offered_q) begin
      use_bridge = offered_bridge_q;
    end else begin
      use_bridge = !collect_valid && bridge_valid;
    end
  end

  assign out_valid     = use_bridge ? bridge_valid : collect_valid;
  assign out           = use_bridge ? bridge : collect;
  assign collect_ready = out_ready && !use_bridge;
  assign bridge_ready  = out_ready && use_bridge;
  assign take          = out_valid && out_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_q           <= 1'b0;
      open_bridge_q    <= 1'b0;
      offered_q        <= 1'b0;
      offered_bridge_q <= 1'b0;
    end else begin
      if (take) begin
        open_q        <= !out.last;
        open_bridge_q <= use_bridge;
      end
      offered_q        <= out_valid && !out_ready;
      offered_bridge_q <= use_bridge;
    end
  end

  // ---------------------------------------------------------------------------
  // Owners
  // ---------------------------------------------------------------------------
  // Only the collector counts its payloads out of the buffer.
  logic              owner_q    [OWNER_DEPTH];
  logic [OWNER_AW:0] owner_wr_q;
  logic [OWNER_AW:0] owner_rd_q;
  logic              owner_push;

  assign owner_push       = take && out.first;
  assign collect_released = released && !owner_q[owner_rd_q[OWNER_AW-1:0]];

  always_ff @(posedge core_clk) begin
    if (owner_push) begin
      owner_q[owner_wr_q[OWNER_AW-1:0]] <= use_bridge;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      owner_wr_q <= '0;
      owner_rd_q <= '0;
    end else begin
      owner_wr_q <= owner_wr_q + (OWNER_AW + 1)'(owner_push);
      owner_rd_q <= owner_rd_q + (OWNER_AW + 1)'(released);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n) released |-> owner_wr_q != owner_rd_q);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      owner_wr_q - owner_rd_q <= (OWNER_AW + 1)'(OWNER_DEPTH));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) take && open_q |-> !out.first);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) take && !open_q |-> out.first);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
