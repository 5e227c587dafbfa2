// =============================================================================
// ppr_rx_buffer_read.sv : committed column reader and record realigner
// =============================================================================
module ppr_rx_buffer_read
  import ppr_pkg::*;
#(
    parameter  ppr_cfg_t    CFG         = CFG_BUILD,
    localparam int unsigned BUFFER_COLS = 32'(CFG.rx_buffer_words) * WORD_COLS,
    localparam int unsigned PTR_W       = $clog2(BUFFER_COLS) + 1,
    localparam int unsigned WORD_AW     = $clog2(32'(CFG.rx_buffer_words))
) (
    input  logic                      core_clk,
    input  logic                      core_rst_n,
    input  logic      [    PTR_W-1:0] commit_col,
    output logic      [    PTR_W-1:0] read_col,
    output logic                      rd_req,
    output logic      [  WORD_AW-1:0] rd_word,
    input  logic                      rd_grant,
    input  logic                      rd_data_valid,
    input  logic      [WORD_BITS-1:0] rd_data,
    output logic                      beat_valid,
    output rec_beat_t                 beat,
    input  logic                      beat_ready
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned CHUNK_DEPTH = 4;
  localparam int unsigned CHUNK_AW = $clog2(CHUNK_DEPTH);
  localparam int unsigned CHUNK_CW = CHUNK_AW + 1;
  localparam int unsigned WINDOW_COLS = 2 * WORD_COLS;
  localparam int unsigned WINDOW_CW = $clog2(WINDOW_COLS + 1);
  localparam int unsigned SPAN_W = COL_IDX_BITS + 1;

  typedef logic [WORD_COLS-1:0][COL_BITS-1:0] cols_t;
  typedef logic [WINDOW_CW-1:0] window_count_t;
  typedef logic [RECORD_COLS_W-1:0] record_cols_t;

  typedef struct packed {
    cols_t                   cols;
    logic [COL_IDX_BITS-1:0] lo;
    logic [SPAN_W-1:0]       hi;
  } chunk_t;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  // Every column up to the commit point is read once, except that the word at
  // the commit point is read again for the columns committed after it.
  logic [       PTR_W-1:0] issue_q;
  logic                    same_word;
  logic [      SPAN_W-1:0] issue_hi;
  logic                    inflight_q;
  logic [COL_IDX_BITS-1:0] inflight_lo_q;
  logic [      SPAN_W-1:0] inflight_hi_q;
  logic [    CHUNK_CW-1:0] chunk_count_q;

  assign same_word = commit_col[PTR_W-1:COL_IDX_BITS] == issue_q[PTR_W-1:COL_IDX_BITS];
  assign issue_hi  = same_word ? SPAN_W'(commit_col[COL_IDX_BITS-1:0]) : SPAN_W'(WORD_COLS);
  assign rd_req    = commit_col != issue_q &&
      32'(chunk_count_q) + 32'(inflight_q) < CHUNK_DEPTH;
  assign rd_word   = issue_q[PTR_W-2:COL_IDX_BITS];
  assign read_col  = issue_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      issue_q       <= '0;
      inflight_q    <= 1'b0;
      inflight_lo_q <= '0;
      inflight_hi_q <= '0;
    end else begin
      inflight_q <= rd_grant;
      if (rd_grant) begin
        issue_q       <= same_word ? commit_col :
            {issue_q[PTR_W-1:COL_IDX_BITS] + 1'b1, COL_IDX_BITS'(0)};
        inflight_lo_q <= issue_q[COL_IDX_BITS-1:0];
        inflight_hi_q <= issue_hi;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk FIFO
  // ---------------------------------------------------------------------------
  chunk_t [CHUNK_DEPTH-1:0] chunk_q;
  logic   [   CHUNK_AW-1:0] chunk_head_q;
  logic   [   CHUNK_AW-1:0] chunk_tail_q;
  chunk_t                   chunk;
  logic                     chunk_valid;
  logic                     chunk_take;
  logic   [     SPAN_W-1:0] chunk_cols;

  assign chunk_valid = chunk_count_q != '0;
  assign chunk       = chunk_q[chunk_head_q];
  assign chunk_cols  = chunk.hi - SPAN_W'(chunk.lo);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chunk_head_q  <= '0;
      chunk_tail_q  <= '0;
      chunk_count_q <= '0;
    end else begin
      if (rd_data_valid) begin
        chunk_tail_q <= chunk_tail_q + 1'b1;
      end
      if (chunk_take) begin
        chunk_head_q <= chunk_head_q + 1'b1;
      end
      chunk_count_q <= chunk_count_q + CHUNK_CW'(rd_data_valid) - CHUNK_CW'(chunk_take);
    end
  end

  always_ff @(posedge core_clk) begin
    if (rd_data_valid) begin
      chunk_q[chunk_tail_q] <= '{cols: cols_t'(rd_data), lo: inflight_lo_q, hi: inflight_hi_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Record parser
  // ---------------------------------------------------------------------------
  logic          [WINDOW_COLS-1:0][COL_BITS-1:0] window_q;
  window_count_t                                 count_q;
  logic                                          in_record_q;
  record_cols_t                                  remaining_q;

  logic          [            7:0]               mark;
  logic          [            7:0]               code;
  // The ingress checks bound N and FRAMES, so their high bits are not read
  // verilator lint_off UNUSEDSIGNAL
  logic          [           15:0]               entries;
  logic          [           31:0]               frames;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          front_fail;
  logic                                          front_clear;
  logic                                          needs_second;
  record_cols_t                                  record_len;
  record_cols_t                                  beat_len;
  logic                                          emit;
  logic                                          emit_marker;
  window_count_t                                 step;
  logic                                          beat_take;

  assign mark = window_q[0][7:0];
  assign code = window_q[0][15:8];
  assign entries = {window_q[1][7:0], window_q[1][15:8]};
  assign frames = {window_q[1][7:0], window_q[1][15:8], window_q[1][23:16], window_q[1][31:24]};
  assign front_fail = mark == CHAR_ERROR;
  assign front_clear = mark == CHAR_CLEAR;
  assign needs_second = code == CMD_CHSELECT || code == CMD_SCAN;

  // Record length from its header, which the ingress checks already passed
  always_comb begin
    case (code)
      CMD_RAW:      record_len = record_cols_t'(2);
      CMD_CHSELECT: record_len = record_cols_t'(2) + record_cols_t'(entries[RECORD_COLS_W-1:1]);
      CMD_SCAN:     record_len = record_cols_t'(3) + record_cols_t'(frames);
      default:      record_len = record_cols_t'(1);
    endcase
  end

  always_comb begin
    emit        = 1'b0;
    emit_marker = 1'b0;
    beat_len    = '0;
    if (in_record_q) begin
      beat_len = (remaining_q > record_cols_t'(WORD_COLS)) ? record_cols_t'(WORD_COLS) : remaining_q;
      emit = 32'(count_q) >= 32'(beat_len);
    end else if (count_q != '0) begin
      if (front_fail || front_clear) begin
        emit_marker = 1'b1;
        emit        = 1'b1;
      end else if (!needs_second || count_q >= window_count_t'(2)) begin
        beat_len = (record_len > record_cols_t'(WORD_COLS)) ? record_cols_t'(WORD_COLS) : record_len;
        emit = 32'(count_q) >= 32'(beat_len);
      end
    end
  end

  assign beat_valid = emit;

  always_comb begin
    beat = '0;
    beat.kind = !emit_marker ? REC_PACKET : front_fail ? REC_FAIL : REC_CLEAR;
    beat.beat.first = !in_record_q;
    beat.beat.last      = emit_marker || (in_record_q ? remaining_q : record_len) <= record_cols_t'(WORD_COLS);
    if (!emit_marker) begin
      for (int c = 0; c < WORD_COLS; c++) begin
        if (32'(c) < 32'(beat_len)) begin
          beat.beat.col_valid[c]               = 1'b1;
          beat.beat.data[c*COL_BITS+:COL_BITS] = window_q[c];
        end
      end
    end
  end

  assign step      = emit_marker ? window_count_t'(1) : window_count_t'(beat_len);
  assign beat_take = emit && beat_ready;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // The window after a taken beat and the window after none are both formed,
  // and the take, which waits on the consumer, picks one
  logic          [WINDOW_COLS-1:0][   COL_BITS-1:0]               window_next;
  window_count_t [            1:0]                                kept_by_take;
  window_count_t [            1:0]                                count_by_take;
  logic          [            1:0]                                chunk_take_by_take;
  logic          [            1:0][WINDOW_COLS-1:0][COL_BITS-1:0] window_by_take;

  always_comb begin
    for (int taken = 0; taken < 2; taken++) begin
      window_count_t consumed;
      consumed = taken != 0 ? step : '0;
      kept_by_take[taken] = count_q - consumed;
      chunk_take_by_take[taken] = chunk_valid &&
          32'(kept_by_take[taken]) + 32'(chunk_cols) <= WINDOW_COLS;
      count_by_take[taken] = kept_by_take[taken] +
          (chunk_take_by_take[taken] ? window_count_t'(chunk_cols) : '0);
      for (int p = 0; p < WINDOW_COLS; p++) begin
        if (32'(p) < 32'(kept_by_take[taken])) begin
          window_by_take[taken][p] = window_q[(p+32'(consumed))%WINDOW_COLS];
        end else begin
          window_by_take[taken][p] =
              chunk.cols[(p-32'(kept_by_take[taken])+32'(chunk.lo))%WORD_COLS];
        end
      end
    end
  end

  assign chunk_take  = chunk_take_by_take[beat_take];
  assign window_next = window_by_take[beat_take];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      window_q    <= '0;
      count_q     <= '0;
      in_record_q <= 1'b0;
      remaining_q <= '0;
    end else begin
      window_q <= window_next;
      count_q  <= count_by_take[beat_take];
      if (emit && beat_ready && !emit_marker) begin
        if (in_record_q) begin
          remaining_q <= remaining_q - beat_len;
          in_record_q <= remaining_q > record_cols_t'(WORD_COLS);
        end else begin
          remaining_q <= record_len - beat_len;
          in_record_q <= record_len > record_cols_t'(WORD_COLS);
        end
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

  // Reads stay behind the commit point
  assert property (rd_req |-> PTR_W'(commit_col - issue_q) <= PTR_W'(BUFFER_COLS));
  assert property (rd_grant |-> 32'(issue_hi) > 32'(issue_q[COL_IDX_BITS-1:0]));
  assert property (rd_data_valid |-> inflight_q);
  assert property (chunk_count_q <= CHUNK_CW'(CHUNK_DEPTH));
  assert property (count_q <= window_count_t'(WINDOW_COLS));
  // Only known commands reach the buffer as records
  assert property (emit && !in_record_q && !emit_marker |->
      code inside {CMD_CONFIG, CMD_TARGET, CMD_RESET, CMD_RAW, CMD_CHSELECT, CMD_SCAN});
  assert property (emit && !in_record_q && !emit_marker |-> record_len <= record_cols_t'(MAX_RECORD_COLS));
  // A beat is held until taken
  assert property (beat_valid && !beat_ready |=> beat_valid && $stable(beat));
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
