// =============================================================================
// ppr_cmd_response_queue.sv : response headers in record order
// =============================================================================
module ppr_cmd_response_queue
  import ppr_pkg::*;
  import ppr_cmd_exec_pkg::*;
#(
    parameter type entry_t    = resp_entry_t,
    parameter type response_t = resp_col_t
) (
    input  logic                                   core_clk,
    input  logic                                   core_rst_n,
    input  logic                                   resp_push,
    input  entry_t                                 resp_new,
    input  logic                                   resp_drop,
    input  logic                                   emit_load,
    input  emit_e                                  emit_load_mode,
    input  logic                                   capture_pending,
    input  logic      [CHS_COLS-1:0][COL_BITS-1:0] chs_cols,
    output logic                                   resp_valid,
    output response_t                              resp,
    input  logic                                   resp_ready,
    output logic                                   resp_room,
    output logic                                   resp_empty,
    output logic                                   chs_queued
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned RESP_DEPTH = 4;
  localparam int unsigned RESP_AW = $clog2(RESP_DEPTH);
  localparam int unsigned RESP_CW = RESP_AW + 1;

  // ---------------------------------------------------------------------------
  // Response queue
  // ---------------------------------------------------------------------------
  // Response headers wait here in record order, so the next SCAN is handed
  // over while the TX side still frames the SCANR payload before it.
  entry_t [RESP_DEPTH-1:0] resp_q;
  logic   [   RESP_AW-1:0] resp_head_q;
  logic   [   RESP_AW-1:0] resp_tail_q;
  logic   [   RESP_CW-1:0] resp_count_q;
  logic   [RESP_LEN_W-1:0] emit_index_q;
  logic                    chs_queued_q;
  entry_t                  emit;
  logic                    resp_pop;
  logic                    emit_last;

  assign emit       = resp_q[resp_head_q];
  assign emit_last  = emit_index_q == emit.len - 1'b1;
  assign resp_room  = resp_count_q != RESP_CW'(RESP_DEPTH);
  assign resp_empty = resp_count_q == '0;
  assign chs_queued = chs_queued_q;

  // The SCANR of a capturing SCAN is the newest entry, and it waits until the
  // engine reports the capture done or abandoned.
  assign resp_valid = !resp_empty && !(capture_pending && resp_count_q == RESP_CW'(1));
  assign resp_pop   = resp_valid && resp_ready && emit_last;

  always_comb begin
    resp.last         = emit_last;
    resp.payload_cols = (emit_index_q == '0 && emit.mode == EMIT_FIELDS) ? emit.frames : '0;
    if (emit_index_q == '0) begin
      resp.data = emit.col0;
    end else if (emit.mode == EMIT_FIELDS) begin
      resp.data = (emit_index_q == RESP_LEN_W'(1)) ? emit.col1 : emit.col2;
    end else begin
      resp.data = chs_cols[32'(emit_index_q)%CHS_COLS];
    end
  end

  always_ff @(posedge core_clk) begin
    if (resp_push) begin
      resp_q[resp_tail_q] <= resp_new;
    end
  end

  // The newest entry is dropped when its capture is abandoned
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      resp_head_q  <= '0;
      resp_tail_q  <= '0;
      resp_count_q <= '0;
      emit_index_q <= '0;
      chs_queued_q <= 1'b0;
    end else begin
      if (resp_valid && resp_ready) begin
        emit_index_q <= emit_last ? '0 : emit_index_q + 1'b1;
      end
      if (resp_push) begin
        resp_tail_q <= resp_tail_q + 1'b1;
      end else if (resp_drop) begin
        resp_tail_q <= resp_tail_q - 1'b1;
      end
      if (resp_pop) begin
        resp_head_q <= resp_head_q + 1'b1;
      end
      resp_count_q <= resp_count_q + RESP_CW'(resp_push) - RESP_CW'(resp_drop) - RESP_CW'(resp_pop);
      if (emit_load && emit_load_mode == EMIT_CHS) begin
        chs_queued_q <= 1'b1;
      end else if (resp_pop && emit.mode == EMIT_CHS) begin
        chs_queued_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  default clocking @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  assert property (resp_valid && !resp_ready |=> resp_valid && $stable(resp));
  assert property (resp_count_q <= RESP_CW'(RESP_DEPTH));
  assert property (resp_push |-> resp_room);
  assert property (resp_drop |-> !resp_empty && !resp_push);
  assert property (resp_pop && emit.mode == EMIT_CHS |-> chs_queued_q);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
