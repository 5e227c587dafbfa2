// =============================================================================
// ppr_cmd_record_queue.sv : executor beat FIFO and header queue
// =============================================================================
module ppr_cmd_record_queue
  import ppr_pkg::*;
  import ppr_cmd_exec_pkg::*;
#(
    parameter type record_t        = rec_beat_t,
    parameter type record_header_t = header_t
) (
    input  logic           core_clk,
    input  logic           core_rst_n,
    input  logic           rec_valid,
    input  record_t        rec,
    output logic           rec_ready,
    input  logic           beat_pop,
    input  logic           header_pop,
    output record_t        head_beat,
    output logic           head_beat_valid,
    output record_header_t head,
    output record_header_t next,
    output logic           head_valid,
    output logic           next_valid,
    output logic           packet_queued
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned DEPTH = 8;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned CW = AW + 1;

  // ---------------------------------------------------------------------------
  // Beat FIFO and header queue
  // ---------------------------------------------------------------------------
  // Headers are taken as beats arrive, so the next SCAN is checked and handed
  // over while the one before still streams its payload.
  record_t        [DEPTH-1:0] beat_q;
  record_header_t [DEPTH-1:0] header_q;
  logic           [   AW-1:0] beat_head_q;
  logic           [   AW-1:0] beat_tail_q;
  logic           [   CW-1:0] beat_count_q;
  logic           [   AW-1:0] header_head_q;
  logic           [   AW-1:0] header_tail_q;
  logic           [   CW-1:0] header_count_q;
  logic           [   CW-1:0] packet_count_q;

  logic                       beat_push;
  logic                       head_answered;
  logic                       rec_answered;
  logic                       answer_push;
  logic                       answer_pop;

  // A CH-SELECT keeps its header after its beats have left, so the header
  // queue is checked for room as well.
  assign rec_ready       = beat_count_q < CW'(DEPTH) && header_count_q < CW'(DEPTH);
  assign beat_push       = rec_valid && rec_ready;
  assign head_beat       = beat_q[beat_head_q];
  assign head_beat_valid = beat_count_q != '0;
  assign head            = header_q[header_head_q];
  assign next            = header_q[header_head_q+1'b1];
  assign head_valid      = header_count_q != '0 && head_beat_valid;
  assign next_valid      = header_count_q >= CW'(2);
  assign packet_queued   = packet_count_q != '0;

  // Only packets that produce a response are counted. A TARGET to another ID
  // is written without its SOP byte and gets none, like a marker.
  assign head_answered   = head.kind == REC_PACKET && head.s_col[7:0] == CHAR_SOP;
  assign rec_answered    = rec.kind == REC_PACKET && rec.beat.data[7:0] == CHAR_SOP;
  assign answer_push     = beat_push && rec.beat.first && rec_answered;
  assign answer_pop      = header_pop && head_answered;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beat_head_q    <= '0;
      beat_tail_q    <= '0;
      beat_count_q   <= '0;
      header_head_q  <= '0;
      header_tail_q  <= '0;
      header_count_q <= '0;
      packet_count_q <= '0;
    end else begin
      if (beat_push) begin
        beat_tail_q <= beat_tail_q + 1'b1;
      end
      if (beat_pop) begin
        beat_head_q <= beat_head_q + 1'b1;
      end
      beat_count_q <= beat_count_q + CW'(beat_push) - CW'(beat_pop);
      if (beat_push && rec.beat.first) begin
        header_tail_q <= header_tail_q + 1'b1;
      end
      if (header_pop) begin
        header_head_q <= header_head_q + 1'b1;
      end
      header_count_q <= header_count_q + CW'(beat_push && rec.beat.first) - CW'(header_pop);
      packet_count_q <= packet_count_q + CW'(answer_push) - CW'(answer_pop);
    end
  end

  always_ff @(posedge core_clk) begin
    if (beat_push) begin
      beat_q[beat_tail_q] <= rec;
    end
    if (beat_push && rec.beat.first) begin
      header_q[header_tail_q] <= '{
          kind: rec.kind,
          s_col: rec.beat.data[0+:COL_BITS],
          col1: rec.beat.data[COL_BITS+:COL_BITS],
          col2: rec.beat.data[2*COL_BITS+:COL_BITS]
      };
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

  assert property (beat_count_q <= CW'(DEPTH));
  assert property (header_count_q <= beat_count_q + 1'b1);
  assert property (header_count_q <= CW'(DEPTH));
  assert property (packet_count_q <= header_count_q);
  assert property (header_count_q != '0 && head_answered |-> packet_count_q != '0);
  assert property (beat_pop |-> head_beat_valid);
  assert property (header_pop |-> header_count_q != '0);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
