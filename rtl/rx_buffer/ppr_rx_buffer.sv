// =============================================================================
// ppr_rx_buffer.sv : record store, flow levels and prefetch
// =============================================================================
module ppr_rx_buffer
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG         = CFG_BUILD,
    parameter type      record_wr_t = rec_wr_t,
    parameter type      record_t    = rec_beat_t
) (
    input  logic              core_clk,
    input  logic              core_rst_n,
    input  logic              rec_wr_valid,
    input  record_wr_t        rec_wr,
    input  verdict_t          verdict,
    output logic              rec_valid,
    output record_t           rec,
    input  logic              rec_ready,
    output logic              xoff,
    output logic              overflow,
    output logic              record_overflow,
    output logic       [10:0] free_words
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned BUFFER_WORDS = 32'(CFG.rx_buffer_words);
  localparam int unsigned BUFFER_COLS = BUFFER_WORDS * WORD_COLS;
  localparam int unsigned PTR_W = $clog2(BUFFER_COLS) + 1;
  localparam int unsigned WORD_AW = $clog2(BUFFER_WORDS);
  localparam int unsigned LEVEL_W = WORD_AW + 1;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  logic [PTR_W-1:0]                write_col;
  logic [PTR_W-1:0]                commit_col;
  logic [PTR_W-1:0]                read_col;
  logic [      1:0]                ram_wr_valid;
  logic [      1:0][  WORD_AW-1:0] ram_wr_word;
  logic [      1:0][WORD_BITS-1:0] ram_wr_data;

  ppr_rx_buffer_write #(
      .CFG(CFG)
  ) u_write (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .rec_wr_valid   (rec_wr_valid),
      .rec_wr         (rec_wr),
      .verdict        (verdict),
      .read_col       (read_col),
      .write_col      (write_col),
      .commit_col     (commit_col),
      .ram_wr_valid   (ram_wr_valid),
      .ram_wr_word    (ram_wr_word),
      .ram_wr_data    (ram_wr_data),
      .overflow       (overflow),
      .record_overflow(record_overflow)
  );

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------
  logic                 rd_req;
  logic [  WORD_AW-1:0] rd_word;
  logic                 rd_grant;
  logic                 rd_data_valid;
  logic [WORD_BITS-1:0] rd_data;

  ppr_rx_buffer_banks #(
      .CFG(CFG)
  ) u_banks (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .wr_valid     (ram_wr_valid),
      .wr_word      (ram_wr_word),
      .wr_data      (ram_wr_data),
      .rd_req       (rd_req),
      .rd_word      (rd_word),
      .rd_grant     (rd_grant),
      .rd_data_valid(rd_data_valid),
      .rd_data      (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  logic      beat_valid;
  rec_beat_t beat;
  logic      beat_ready;

  ppr_rx_buffer_read #(
      .CFG(CFG)
  ) u_read (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .commit_col   (commit_col),
      .read_col     (read_col),
      .rd_req       (rd_req),
      .rd_word      (rd_word),
      .rd_grant     (rd_grant),
      .rd_data_valid(rd_data_valid),
      .rd_data      (rd_data),
      .beat_valid   (beat_valid),
      .beat         (beat),
      .beat_ready   (beat_ready)
  );

  ppr_rx_buffer_prefetch #(
      .CFG(CFG)
  ) u_prefetch (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .in_valid  (beat_valid),
      .in_beat   (beat),
      .in_ready  (beat_ready),
      .out_valid (rec_valid),
      .out_beat  (rec),
      .out_ready (rec_ready)
  );

  // ---------------------------------------------------------------------------
  // Level and flow state
  // ---------------------------------------------------------------------------
  // A word is in use from its first written column until its last column has
  // been read, so a word shared by two records counts once.
  logic [LEVEL_W-1:0] used_words;
  logic [LEVEL_W-1:0] free_next;

  assign used_words = (write_col == read_col) ? '0 :
      LEVEL_W'(((write_col + PTR_W'(WORD_COLS - 1)) >> COL_IDX_BITS) - (read_col >> COL_IDX_BITS));
  assign free_next = LEVEL_W'(BUFFER_WORDS) - used_words;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      free_words <= 11'(BUFFER_WORDS);
      xoff       <= 1'b0;
    end else begin
      free_words <= 11'(free_next);
      if (32'(free_next) < 32'(CFG.xoff_free_words)) begin
        xoff <= 1'b1;
      end else if (32'(free_next) >= 32'(CFG.xon_free_words)) begin
        xoff <= 1'b0;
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

  logic out_in_record_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_in_record_q <= 1'b0;
    end else if (rec_valid && rec_ready) begin
      out_in_record_q <= !rec.beat.last;
    end
  end

  assert property (32'(used_words) <= BUFFER_WORDS);
  assert property (rec_valid && !rec_ready |=> rec_valid && $stable(rec));
  // Records leave whole and in order, markers as single beats
  assert property (rec_valid |-> rec.beat.first == !out_in_record_q);
  assert property (rec_valid && out_in_record_q |-> rec.kind == REC_PACKET);
  assert property (rec_valid |-> rec.kind == REC_PACKET || rec.beat.col_valid == '0);
  assert property (rec_valid && rec.kind == REC_PACKET |-> rec.beat.col_valid[0]);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
