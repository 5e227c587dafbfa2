// =============================================================================
// ppr_scan_capture_outcome.sv : capture done, abandon and timeout report
// =============================================================================
module ppr_scan_capture_outcome
  import ppr_pkg::*;
#(
    localparam int unsigned TILE_W = $clog2(NUM_GROUPS)
) (
    input logic core_clk,
    input logic core_rst_n,

    // Sequencer state
    input logic                  plan_tick,
    input logic                  apply_tick,
    input logic                  waiting,
    input logic [NUM_GROUPS-1:0] plan_start,
    input logic [NUM_GROUPS-1:0] cap_missing,
    input logic                  abandon,
    input logic                  ok,
    input logic                  abandoned,

    // Capture outcome of the SCAN at the head
    output logic              capture_ok,
    output logic              capture_abandoned,
    output logic              capture_done,
    output logic              scan_abandon,
    output logic              capture_timeout,
    output logic [TILE_W-1:0] timeout_tile
);

  // ---------------------------------------------------------------------------
  // Timeout report
  // ---------------------------------------------------------------------------
  logic [TILE_W-1:0] missing_tile;
  logic              abandon_q;
  logic [TILE_W-1:0] timeout_tile_q;

  always_comb begin
    missing_tile = '0;
    for (int tile = NUM_GROUPS - 1; tile >= 0; tile--) begin
      if (cap_missing[tile]) begin
        missing_tile = TILE_W'(tile);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      abandon_q      <= 1'b0;
      timeout_tile_q <= '0;
    end else begin
      abandon_q <= plan_tick && abandon;
      if (plan_tick && abandon) begin
        timeout_tile_q <= missing_tile;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture done
  // ---------------------------------------------------------------------------
  // The acknowledges are watched in every core cycle, so the job can go to
  // the collector before the plan that raises SE, and the first shift is
  // not held back by it. Until the requests are out the acknowledges still
  // show the previous capture. They stay up until the next request, so once
  // all are in, the capture can no longer time out and its done is final.
  logic issued_q;
  logic acked_all_q;
  logic done_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      issued_q    <= 1'b0;
      acked_all_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      issued_q    <= waiting && (issued_q || (apply_tick && plan_start != '0));
      acked_all_q <= waiting && issued_q && cap_missing == '0;
      done_q      <= waiting && issued_q && cap_missing == '0 && !acked_all_q;
    end
  end

  assign capture_ok        = ok || acked_all_q;
  assign capture_done      = done_q;
  assign capture_abandoned = abandoned;
  assign scan_abandon      = abandon_q;
  assign capture_timeout   = abandon_q;
  assign timeout_tile      = timeout_tile_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  // One capture outcome per capturing SCAN, and a done is never followed by
  // an abandon of the same SCAN
  a_done_or_abandon :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !(done_q && abandon_q));

  a_no_abandon_after_done :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      plan_tick && acked_all_q |-> !abandon);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
