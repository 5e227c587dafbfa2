// =============================================================================
// fail_reclaim_formal.sv : no failed record in the committed store
// =============================================================================
module fail_reclaim_formal
  import ppr_pkg::*;
(
    input logic                     core_clk,
    input logic                     core_rst_n,
    input logic                     rec_wr_valid,
    input logic                     clear_mark,
    input logic     [WORD_COLS-1:0] col_valid,
    input logic     [WORD_COLS-1:0] col_first,
    input logic                     new_failed,
    input verdict_t                 verdict,
    input logic     [          5:0] read_col_next
);

  localparam int unsigned BUFFER_WORDS = 4;
  localparam int unsigned BUFFER_COLS = BUFFER_WORDS * WORD_COLS;
  localparam int unsigned PTR_W = $clog2(BUFFER_COLS) + 1;
  localparam int unsigned WORD_AW = $clog2(BUFFER_WORDS);

  // Store of four words
  localparam ppr_cfg_t FORMAL_CFG = '{
      idcode: CFG_DEFAULT.idcode,
      rx_buffer_words: 16'(BUFFER_WORDS),
      prefetch_words: CFG_DEFAULT.prefetch_words,
      xoff_free_words: 16'd1,
      xon_free_words: 16'd2,
      fwd_fifo_words: CFG_DEFAULT.fwd_fifo_words,
      resp_buffer_words: CFG_DEFAULT.resp_buffer_words,
      deskew_blocks: CFG_DEFAULT.deskew_blocks,
      has_compare: 1'b1,
      has_capture: 1'b1,
      has_raw: 1'b1,
      has_forward: 1'b1
  };

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  rec_wr_t                            rec_wr;
  logic    [PTR_W-1:0]                read_col_q;
  logic    [PTR_W-1:0]                write_col;
  logic    [PTR_W-1:0]                commit_col;
  logic    [      1:0]                ram_wr_valid;
  logic    [      1:0][  WORD_AW-1:0] ram_wr_word;
  logic    [      1:0][WORD_BITS-1:0] ram_wr_data;
  logic                               overflow;
  logic                               record_overflow;

  ppr_rx_buffer_write #(
      .CFG(FORMAL_CFG)
  ) u_write (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .rec_wr_valid   (rec_wr_valid),
      .rec_wr         (rec_wr),
      .verdict        (verdict),
      .read_col       (read_col_q),
      .write_col      (write_col),
      .commit_col     (commit_col),
      .ram_wr_valid   (ram_wr_valid),
      .ram_wr_word    (ram_wr_word),
      .ram_wr_data    (ram_wr_data),
      .overflow       (overflow),
      .record_overflow(record_overflow)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge core_clk) begin
    init_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Records of the input stream
  // ---------------------------------------------------------------------------
  // Whether a record will fail is chosen freely at its S column, and its
  // verdict is bound to that choice. Every column of a record that will fail
  // carries a 1 in bit 0 and every other column a 0, which no marker column
  // has. The other data bits are held at 0, because the write side moves them
  // as it moves bit 0 and never decodes them.
  logic                 open_q;
  logic                 open_failed_q;
  logic [WORD_COLS-1:0] below_first;
  logic                 has_first;
  logic                 old_close;
  logic                 new_close;

  assign has_first = rec_wr_valid && col_first != '0;
  assign old_close = open_q && verdict.valid[0];
  assign new_close = has_first && (open_q ? verdict.valid[1] : verdict.valid[0]);

  always_comb begin
    below_first = '1;
    for (int i = WORD_COLS - 1; i >= 0; i--) begin
      if (col_first[i]) begin
        below_first = WORD_COLS'((1 << i) - 1);
      end
    end
  end

  always_comb begin
    rec_wr            = '0;
    rec_wr.clear_mark = clear_mark;
    rec_wr.col_valid  = col_valid;
    rec_wr.col_first  = col_first;
    for (int i = 0; i < WORD_COLS; i++) begin
      rec_wr.data[i*COL_BITS] = below_first[i] ? open_failed_q : new_failed;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_q        <= 1'b0;
      open_failed_q <= 1'b0;
    end else begin
      if (old_close) begin
        open_q <= 1'b0;
      end
      if (has_first && !new_close) begin
        open_q        <= 1'b1;
        open_failed_q <= new_failed;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow store
  // ---------------------------------------------------------------------------
  // Bit 0 of every column of the four words, with the words written in this
  // cycle already in place, because the commit point and the words that it
  // covers leave the write side together.
  logic [BUFFER_COLS-1:0] marked_q;
  logic [BUFFER_COLS-1:0] marked;

  always_comb begin
    marked = marked_q;
    for (int s = 0; s < 2; s++) begin
      if (ram_wr_valid[s]) begin
        for (int c = 0; c < WORD_COLS; c++) begin
          marked[32'(ram_wr_word[s])*WORD_COLS+c] = ram_wr_data[s][c*COL_BITS];
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      marked_q <= '0;
    end else begin
      marked_q <= marked;
    end
  end

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------
  // The read point moves up to the commit point, by at most one word a cycle
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_col_q <= '0;
    end else begin
      read_col_q <= read_col_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The ingress rules that the write side checks in simulation
  always_comb begin
    if (init_q) begin
      assume (!core_rst_n);
    end
    if (!init_q) begin
      assume (PTR_W'(read_col_next - read_col_q) <= PTR_W'(commit_col - read_col_q));
      assume (read_col_next[PTR_W-1:COL_IDX_BITS] == read_col_q[PTR_W-1:COL_IDX_BITS] ||
              read_col_next[PTR_W-1:COL_IDX_BITS] == read_col_q[PTR_W-1:COL_IDX_BITS] + 1'b1);
    end
    assume ((col_first & (col_first - 1'b1)) == '0);
    assume ((col_first & ~col_valid) == '0);
    assume (!verdict.valid[1] || verdict.valid[0]);
    assume (!verdict.valid[0] || open_q || has_first);
    assume (!verdict.valid[1] || (open_q && has_first));
    assume (verdict.kind[0] inside {VERDICT_GOOD, VERDICT_FAIL, VERDICT_DROP});
    assume (verdict.kind[1] inside {VERDICT_GOOD, VERDICT_FAIL, VERDICT_DROP});
    if (has_first && open_q) begin
      assume (old_close);
    end
    if (rec_wr_valid && clear_mark && open_q) begin
      assume (old_close && verdict.kind[0] == VERDICT_DROP);
    end
    if (old_close && open_failed_q) begin
      assume (verdict.kind[0] != VERDICT_GOOD);
    end
    if (new_close && new_failed) begin
      assume ((open_q ? verdict.kind[1] : verdict.kind[0]) != VERDICT_GOOD);
    end
  end

  // ---------------------------------------------------------------------------
  // Property
  // ---------------------------------------------------------------------------
  // No column from the read point up to the commit point belongs to a record
  // that fails
  logic [PTR_W-1:0] committed;

  assign committed = commit_col - read_col_q;

  always_comb begin
    if (!init_q && core_rst_n) begin
      assert (32'(committed) <= BUFFER_COLS);
      for (int p = 0; p < BUFFER_COLS; p++) begin
        if (PTR_W'((PTR_W'(p) - read_col_q) & PTR_W'(BUFFER_COLS - 1)) < committed) begin
          assert (!marked[p]);
        end
      end
    end
  end

endmodule
