// =============================================================================
// forward_formal.sv : no lost or repeated word in the forwarder
// =============================================================================
module forward_formal
  import ppr_pkg::*;
#(
    parameter bit ORDER = 1'b1
) (
    input logic                         core_clk,
    input logic                         core_rst_n,
    input logic                         in_valid,
    input col_kind_e [   WORD_COLS-1:0] in_kind,
    input logic      [   WORD_COLS-1:0] in_bit,
    input link_e                        in_evt,
    input logic                         in_abort,
    input logic                         in_sop,
    input logic      [COL_IDX_BITS-1:0] in_sop_col,
    input logic      [   WORD_COLS-1:0] in_fwd,
    input logic                         out_ready
);

  localparam int unsigned FIFO_WORDS = 4;
  localparam int unsigned BUFFER_WORDS = 2;
  localparam int unsigned ITEM_NUMBER_BITS = 4;
  localparam int unsigned WAIT_LIMIT = 3;

  // Forwarding build with a four-word FIFO
  localparam ppr_cfg_t FORMAL_CFG = '{
      idcode: CFG_DEFAULT.idcode,
      rx_buffer_words: CFG_DEFAULT.rx_buffer_words,
      prefetch_words: CFG_DEFAULT.prefetch_words,
      xoff_free_words: CFG_DEFAULT.xoff_free_words,
      xon_free_words: CFG_DEFAULT.xon_free_words,
      fwd_fifo_words: 16'(FIFO_WORDS),
      resp_buffer_words: CFG_DEFAULT.resp_buffer_words,
      deskew_blocks: CFG_DEFAULT.deskew_blocks,
      has_compare: 1'b1,
      has_capture: 1'b1,
      has_raw: 1'b1,
      has_forward: 1'b1
  };

  typedef logic [ITEM_NUMBER_BITS-1:0] number_t;

  // A register without reset that keeps its value starts free and stays
  // constant, which chooses the tracked item
  number_t tracked;

  always_ff @(posedge core_clk) begin
    tracked <= tracked;
  end

  fwd_word_t       fwd_in;
  logic            out_valid;
  fwd_out_t        out;
  logic      [8:0] fifo_free;
  logic            discard;

  // Column data is cut to one free bit a column, which the queue moves as it
  // moves the other 31
  always_comb begin
    fwd_in             = '0;
    fwd_in.frm.valid   = in_valid;
    fwd_in.frm.evt     = in_evt;
    fwd_in.frm.abort   = in_abort;
    fwd_in.frm.sop     = in_sop;
    fwd_in.frm.sop_col = in_sop_col;
    fwd_in.fwd         = in_fwd;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      fwd_in.frm.word[c].kind = in_kind[c];
      fwd_in.frm.word[c].data = 32'(in_bit[c]);
    end
  end

  ppr_forward #(
      .CFG(FORMAL_CFG)
  ) u_forward (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .fwd_in    (fwd_in),
      .out_valid (out_valid),
      .out       (out),
      .out_ready (out_ready),
      .fifo_free (fifo_free),
      .discard   (discard)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge core_clk) begin
    init_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Expected words of an item
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [1:0] close;
    logic [1:0] tail;
    logic       valid;
    word_t      word;
    link_e      evt;
    logic       open;
  } item_t;

  // A fill word that spaces a start carries the link event of its item
  function automatic fwd_out_t close_word(logic [1:0] close, link_e evt);
    fwd_out_t result;
    result.valid = 1'b1;
    result.evt   = (close == 2'd3) ? evt : LINK_NONE;
    result.open  = 1'b0;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      result.word[c] = '{kind: COL_P, data: COL_DATA_P};
    end
    if (close == 2'd1) begin
      result.word[0] = '{kind: COL_E, data: COL_DATA_E};
      result.word[1] = '{kind: COL_T, data: COL_DATA_T};
    end else if (close == 2'd2) begin
      result.word[0] = '{kind: COL_T, data: COL_DATA_T};
    end
    return result;
  endfunction

  // The item behind carries a close in the tail of this one
  function automatic fwd_out_t item_word(item_t item, logic [1:0] tail);
    fwd_out_t result;
    result.valid = item.valid;
    result.word  = item.word;
    result.evt   = item.evt;
    result.open  = item.open;
    if (tail == 2'd1) begin
      result.word[WORD_COLS-2] = '{kind: COL_E, data: COL_DATA_E};
      result.word[WORD_COLS-1] = '{kind: COL_T, data: COL_DATA_T};
    end else if (tail == 2'd2) begin
      result.word[WORD_COLS-1] = '{kind: COL_E, data: COL_DATA_E};
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Tracked item
  // ---------------------------------------------------------------------------
  // Items are numbered as they enter the queue. The item whose number is the
  // free constant tracked is kept aside, and the words that leave while it is
  // the oldest item must be its close word, if any, then its own word, each
  // exactly once. Any lost, repeated or reordered item changes the content
  // seen there for some choice of inputs.
  item_t   tracked_item_q;
  logic    tracked_in_q;
  logic    close_sent_q;
  number_t pushed_q;
  number_t popped_q;

  // The link event of an item leaves with its spacing fill word
  item_t   sent_item;

  always_comb begin
    sent_item = tracked_item_q;
    if (tracked_item_q.close == 2'd3 && close_sent_q) begin
      sent_item.evt = LINK_NONE;
    end
  end

  number_t level;
  logic    [1:0] wait_q;
  logic    entered;
  logic    at_head;
  logic    has_rest;
  item_t   pushed_item;

  assign pushed_item = item_t'(u_forward.in_item);
  assign entered     = u_forward.push && !u_forward.drop;
  assign level       = pushed_q - popped_q;
  assign at_head     = tracked_in_q && popped_q == tracked;
  assign has_rest    = tracked_item_q.valid || tracked_item_q.evt != LINK_NONE;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pushed_q     <= '0;
      popped_q     <= '0;
      tracked_in_q <= 1'b0;
      close_sent_q <= 1'b0;
      wait_q       <= '0;
    end else begin
      pushed_q <= pushed_q + number_t'(entered);
      popped_q <= popped_q + number_t'(u_forward.pop);
      if (entered && pushed_q == tracked) begin
        tracked_in_q   <= 1'b1;
        tracked_item_q <= pushed_item;
      end
      if (at_head && out_valid && out_ready && u_forward.pop) begin
        tracked_in_q <= 1'b0;
      end
      if (at_head && out_valid && out_ready && !u_forward.pop) begin
        close_sent_q <= 1'b1;
      end
      if (at_head && out_valid && out_ready && u_forward.pop) begin
        close_sent_q <= 1'b0;
      end
      wait_q <= (level != '0 && !out_valid && wait_q != '1) ? wait_q + 1'b1 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Words inside an open packet
  // ---------------------------------------------------------------------------
  // The items above are numbered only once pushed, so a word the forwarder
  // leaves out must be caught at its input. The packet counts as open here
  // from a forwarded S that the framer accepts through forwarded columns up to
  // a T, and a restart, an unforwarded column or an ERROR word ends it. The
  // forwarder never has the line closed while this model has it open.
  logic open_q;
  logic open_next;
  logic restart_in;
  logic error_word;
  logic plain_word;

  always_comb begin
    restart_in = in_evt == LINK_CLEAR || in_abort;
    error_word = 1'b1;
    plain_word = 1'b1;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      error_word = error_word && in_kind[c] == COL_E;
      plain_word = plain_word && in_fwd[c] && in_kind[c] != COL_T;
    end
    open_next = open_q && !restart_in;
    if (in_valid) begin
      for (int unsigned c = 0; c < WORD_COLS; c++) begin
        if (in_sop && in_sop_col == COL_IDX_BITS'(c) && in_fwd[c] && in_kind[c] == COL_S) begin
          open_next = 1'b1;
        end else if (!in_fwd[c] || in_kind[c] == COL_T) begin
          open_next = 1'b0;
        end
      end
      if (error_word) begin
        open_next = 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The link stops sending once the FIFO has no free word, as XOFF makes it
  // do with the full-size FIFO.
  always_comb begin
    if (init_q) begin
      assume (!core_rst_n);
    end
    if (fifo_free == '0) begin
      assume (!in_valid && in_evt == LINK_NONE && !in_abort);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_q && core_rst_n) begin
      assert (!u_forward.drop);
      assert (32'(level) <= FIFO_WORDS + BUFFER_WORDS);
      assert (32'(level) == 32'(u_forward.buf_count_q) + 32'(u_forward.read_pending_q)
              + 32'(u_forward.ram_count_q));
      // A held item reaches the output within a few cycles
      assert (32'(wait_q) < WAIT_LIMIT);
      // A word inside an open packet is pushed, a word of P columns too, and
      // one with every column forwarded and no T keeps them all
      if (in_valid && open_q && !restart_in) begin
        assert (entered && pushed_item.valid);
        if (plain_word) begin
          assert (pushed_item.word == fwd_in.frm.word);
        end
      end
      if (ORDER && at_head && out_valid) begin
        if (tracked_item_q.close != 2'd0 && !close_sent_q) begin
          assert (out == close_word(tracked_item_q.close, tracked_item_q.evt));
          // A close with nothing behind it is the whole item
          if (out_ready) begin
            assert (u_forward.pop == !has_rest);
          end
        end else begin
          assert (out == item_word(sent_item, u_forward.next_tail));
          assert (!out_ready || u_forward.pop);
        end
      end
    end
  end

endmodule
