// =============================================================================
// ppr_status.sv : STATUS counters and flags
// =============================================================================
module ppr_status
  import ppr_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input lanes_e      lanes,
    input status_evt_t evt,

    output logic [STATUS_BITS-1:0] status
);

  localparam int unsigned COUNT_MAX = (1 << STATUS_COUNT_BITS) - 1;
  localparam int unsigned STEP_BITS = $clog2(NUM_LANES + 1);

  typedef logic [STATUS_COUNT_BITS-1:0] count_t;

  function automatic count_t saturate(count_t count, logic [STEP_BITS-1:0] increment);
    logic [STATUS_COUNT_BITS:0] sum;
    sum = (STATUS_COUNT_BITS + 1)'(count) + (STATUS_COUNT_BITS + 1)'(increment);
    return (sum > (STATUS_COUNT_BITS + 1)'(COUNT_MAX)) ? count_t'(COUNT_MAX) : sum[STATUS_COUNT_BITS-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Event registers
  // ---------------------------------------------------------------------------
  logic        [NUM_LANES-1:0] active;
  logic        [STEP_BITS-1:0] code_errors_q;
  status_evt_t                 evt_q;

  always_comb begin
    unique case (lanes)
      LANES_X2: active = NUM_LANES'(2'b11);
      LANES_X4: active = '1;
      default:  active = NUM_LANES'(1'b1);
    endcase
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      code_errors_q <= '0;
      evt_q         <= '0;
    end else begin
      code_errors_q <= STEP_BITS'($countones(evt_q.code_err & active));
      evt_q         <= evt;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  count_t code_errors_count_q;
  count_t crc_errors_count_q;
  count_t format_errors_count_q;
  count_t discards_count_q;
  count_t align_losses_count_q;
  count_t overflows_count_q;
  logic timeout_seen_q;
  logic [4:0] timeout_tile_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      code_errors_count_q   <= '0;
      crc_errors_count_q    <= '0;
      format_errors_count_q <= '0;
      discards_count_q      <= '0;
      align_losses_count_q  <= '0;
      overflows_count_q     <= '0;
      timeout_seen_q        <= 1'b0;
      timeout_tile_q        <= '0;
    end else begin
      code_errors_count_q   <= saturate(code_errors_count_q, code_errors_q);
      crc_errors_count_q    <= saturate(crc_errors_count_q, STEP_BITS'(evt_q.crc_err));
      format_errors_count_q <= saturate(format_errors_count_q, STEP_BITS'(evt_q.format_err));
      discards_count_q      <= saturate(discards_count_q, STEP_BITS'(evt_q.discard));
      align_losses_count_q  <= saturate(align_losses_count_q, STEP_BITS'(evt_q.align_loss));
      overflows_count_q     <= saturate(overflows_count_q, STEP_BITS'(evt_q.overflow));
      if (evt_q.capture_timeout) begin
        timeout_seen_q <= 1'b1;
        timeout_tile_q <= evt_q.timeout_tile;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status word
  // ---------------------------------------------------------------------------
  assign status = {
    3'b000,
    evt_q.locked,
    timeout_tile_q,
    timeout_seen_q,
    evt_q.xoff,
    evt_q.aligned,
    evt_q.error_hold,
    overflows_count_q,
    align_losses_count_q,
    discards_count_q,
    format_errors_count_q,
    crc_errors_count_q,
    code_errors_count_q
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(evt));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(status));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
