// =============================================================================
// ppr_forward.sv : forward path with pass-through and merge FIFO
// =============================================================================
module ppr_forward
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG         = CFG_BUILD,
    parameter type      marked_t    = fwd_word_t,
    parameter type      forwarded_t = fwd_out_t
) (
    input logic core_clk,
    input logic core_rst_n,

    // Framed words with forward marks
    input marked_t fwd_in,

    // Forwarded stream to the transmitter
    output logic       out_valid,
    output forwarded_t out,
    input  logic       out_ready,

    // Close of a packet whose last word waits in the transmitter slot
    output logic [1:0] slot_close,
    input  logic       slot_close_ok = 1'b0,

    // Status
    output logic [8:0] fifo_free,
    output logic       discard
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  // A build without forwarding keeps a small FIFO for link events only.
  localparam int unsigned LEAN_WORDS = 8;
  localparam int unsigned FIFO_WORDS = CFG.has_forward ? int'(CFG.fwd_fifo_words) : LEAN_WORDS;
  localparam int unsigned AW = $clog2(FIFO_WORDS);
  localparam int unsigned FREE_MAX = 511;

  localparam col_t FILL_COL = '{kind: COL_P, data: COL_DATA_P};
  localparam col_t END_COL = '{kind: COL_T, data: COL_DATA_T};
  localparam col_t ERROR_COL = '{kind: COL_E, data: COL_DATA_E};
  localparam col_t CUT_COL = '{kind: COL_D, data: '0};

  typedef enum logic [1:0] {
    LINE_CLOSED,
    LINE_OPEN,
    LINE_NEED_T
  } line_e;

  // What goes out ahead of an item: a close word of a forwarded packet whose
  // columns have already left, or a fill word that spaces a start
  typedef enum logic [1:0] {
    CLOSE_NONE,
    CLOSE_E_T,
    CLOSE_T,
    CLOSE_FILL
  } close_e;

  // Close placed in the last columns of the item ahead
  typedef enum logic [1:0] {
    TAIL_KEEP,
    TAIL_E_T,
    TAIL_E
  } tail_e;

  typedef struct packed {
    close_e close;
    tail_e  tail;
    logic   valid;
    word_t  word;
    link_e  evt;
    logic   open;
  } item_t;

  localparam int unsigned ITEM_BITS = $bits(item_t);

  // Output buffer and FIFO state
  item_t  [           1:0] buf_q;
  logic   [           1:0] buf_count_q;
  logic                    read_pending_q;
  logic   [          AW:0] ram_count_q;
  logic   [          AW:0] ram_count_next;
  logic   [        AW-1:0] wr_ptr_q;
  logic   [        AW-1:0] rd_ptr_q;
  item_t                   ram_rd_data;

  // ---------------------------------------------------------------------------
  // Column walk
  // ---------------------------------------------------------------------------
  // Only columns from a forwarded S through its T pass, and a word of E
  // columns outside every packet (an ERROR word) passes whole. Everything else
  // turns into fill. A forwarded packet that a CLEAR, a restart or an accepted
  // S ends without its T is closed with E and T in the place of its last two
  // columns ahead of the cut, which keeps the stream length. When those
  // columns have already gone out, a CLEAR or a forwarded accepted S passes
  // without a close, because every receiver downstream ends the packet at the
  // same place. Only a break of the word stream then gets a close word of its
  // own. A packet whose forwarded columns stop is closed in place.
  line_e                   line_q;
  line_e                   line;
  close_e                  close;
  tail_e                   tail;
  logic   [ WORD_COLS-1:0] fwd_cols;
  logic                    evt_pass;
  logic                    restart;
  logic                    closing;
  word_t                   out_word;
  logic                    walk_any;
  logic                    any_col;
  logic                    after_start;
  logic                    push;
  logic                    keep_fill;
  logic                    sop_late;
  logic                    sop_early;
  logic   [ WORD_COLS-1:0] sop_cols;
  logic   [ WORD_COLS-1:0] sop_tail_q;
  logic                    spacer;
  logic                    error_in;
  item_t                   in_item;

  // Cut of an open packet
  logic   [COL_IDX_BITS:0] cut_cols;
  logic   [ WORD_COLS-1:0] start_kinds;
  logic                    cut_free;
  logic                    place_here;
  logic                    place_ahead;
  logic                    place_slot;
  logic                    carrier;
  logic                    placed;
  logic                    ended_downstream;
  logic   [COL_IDX_BITS:0] keep_cols;
  logic   [COL_IDX_BITS:0] mark_cols;
  logic                    last_word_q;
  logic                    ahead_held;
  logic                    ahead_is_head;
  logic                    head_waited_q;

  assign fwd_cols = CFG.has_forward ? fwd_in.fwd : '0;
  assign evt_pass = fwd_in.frm.evt inside {LINK_XOFF, LINK_XON, LINK_CLEAR, LINK_BOND};
  assign restart  = fwd_in.frm.evt == LINK_CLEAR || fwd_in.frm.abort;
  assign closing  = restart && line_q != LINE_CLOSED;

  // Forwarded starts and ERROR words
  // Only the S that the framer accepts starts a packet. An S it rejects inside
  // a forwarded packet is one of that packet's columns.
  always_comb begin
    error_in = CFG.has_forward && fwd_in.frm.valid && fwd_in.frm.pkt == '0;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      sop_cols[c] = fwd_in.frm.valid && fwd_in.frm.sop && fwd_in.frm.sop_col == COL_IDX_BITS'(c)
          && fwd_cols[c];
      start_kinds[c] = fwd_in.frm.word[c].kind == COL_S;
      error_in = error_in && fwd_in.frm.word[c].kind == COL_E;
    end
  end

  // Place of the close
  // An S that the framer takes inside the open packet leaves the packet's
  // columns ahead of it in the word, and the close takes the last two of them.
  // A CLEAR or a restart cuts ahead of the word, and so does an S in column 0
  // or 1 for one column or both. Those go into the tail of the word ahead,
  // which the successor item carries while that word is still held here, or
  // which the transmitter patches while the word waits in its slot (x1 and
  // x2). A word shown to the transmitter and not taken keeps its columns.
  // When neither place is left, only a break sends the close as a word of its
  // own.
  always_comb begin
    cut_cols = '0;
    if (fwd_in.frm.evt != LINK_CLEAR && fwd_in.frm.valid && fwd_in.frm.sop && fwd_cols[0]) begin
      cut_cols = (COL_IDX_BITS + 1)'(fwd_in.frm.sop_col);
    end
    cut_free = 1'b1;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      if (c + 3 >= 32'(cut_cols) && c < 32'(cut_cols) && start_kinds[c]) begin
        cut_free = 1'b0;
      end
    end
  end

  assign ahead_held = buf_count_q != '0 || read_pending_q || ram_count_q != '0;
  assign ahead_is_head = buf_count_q == 2'd1 && !read_pending_q && ram_count_q == '0;
  assign carrier       = evt_pass || (fwd_in.frm.valid && (cut_cols == (COL_IDX_BITS + 1)'(1)
      || sop_cols != '0 || error_in || sop_tail_q != '0));
  assign place_here    = closing && line_q == LINE_OPEN && cut_cols >= (COL_IDX_BITS + 1)'(2)
      && cut_free;
  assign place_ahead   = closing && line_q == LINE_OPEN && cut_cols < (COL_IDX_BITS + 1)'(2)
      && cut_free && carrier && last_word_q && ahead_held && !(ahead_is_head && head_waited_q);
  assign place_slot = closing && line_q == LINE_OPEN && cut_cols < (COL_IDX_BITS + 1)'(2)
      && cut_free && last_word_q && !ahead_held && slot_close_ok;
  assign placed = place_here || place_ahead || place_slot;

  // Cut that the next receiver sees too
  // The columns of the packet ahead of a forwarded S pass unchanged, so the
  // S lands in the same column downstream.
  assign ended_downstream = fwd_in.frm.evt == LINK_CLEAR || (sop_cols != '0 && fwd_cols[0]);
  assign keep_cols = (placed || (closing && ended_downstream && line_q == LINE_OPEN)) ? cut_cols : '0;
  assign mark_cols = placed ? cut_cols : '0;

  always_comb begin
    close      = CLOSE_NONE;
    tail       = TAIL_KEEP;
    slot_close = TAIL_KEEP;
    if (place_ahead) begin
      tail = (cut_cols == '0) ? TAIL_E_T : TAIL_E;
    end else if (place_slot) begin
      slot_close = (cut_cols == '0) ? TAIL_E_T : TAIL_E;
    end else if (closing && !place_here && !ended_downstream) begin
      close = (line_q == LINE_OPEN) ? CLOSE_E_T : CLOSE_T;
    end
  end

  always_comb begin
    line = closing ? LINE_CLOSED : line_q;

    walk_any    = 1'b0;
    after_start = 1'b0;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      out_word[c] = FILL_COL;
      if (fwd_in.frm.valid) begin
        if (c < 32'(keep_cols) && (placed || fwd_cols[c])) begin
          out_word[c] = fwd_in.frm.word[c];
          if (c + 2 == 32'(mark_cols)) begin
            out_word[c] = ERROR_COL;
          end
          if (c + 1 == 32'(mark_cols)) begin
            out_word[c] = END_COL;
          end
        end else if (error_in) begin
          out_word[c] = fwd_in.frm.word[c];
        end else begin
          unique case (line)
            LINE_OPEN: begin
              if (fwd_cols[c]) begin
                out_word[c] = fwd_in.frm.word[c];
                if (fwd_in.frm.word[c].kind == COL_T) begin
                  line = LINE_CLOSED;
                end
              end else if (c % 2 == 1 && after_start) begin
                // No block carries an S followed by a character, so a cut right
                // after the S puts one filler data column ahead of the E
                out_word[c] = CUT_COL;
              end else begin
                out_word[c] = ERROR_COL;
                line        = LINE_NEED_T;
              end
            end
            LINE_NEED_T: begin
              if (sop_cols[c]) begin
                out_word[c] = fwd_in.frm.word[c];
                line        = LINE_OPEN;
              end else begin
                out_word[c] = END_COL;
                line        = LINE_CLOSED;
              end
            end
            default: begin
              if (sop_cols[c]) begin
                out_word[c] = fwd_in.frm.word[c];
                line        = LINE_OPEN;
              end
            end
          endcase
        end
      end
      walk_any    = walk_any || out_word[c].kind != COL_P;
      after_start = out_word[c].kind == COL_S;
    end
  end

  // Words with columns
  // Every S that is forwarded passes whatever the line state, and an open line
  // puts out its word in every cycle, a word of forwarded fill included, so the
  // packet keeps its length. Both are decided without the column walk, which
  // keeps the walk out of the FIFO control.
  logic [WORD_COLS-1:0] fill_cols;
  logic                 line_first_open;

  always_comb begin
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      fill_cols[c] = fwd_cols[c] && fwd_in.frm.word[c].kind == COL_P;
    end
  end

  assign line_first_open = !restart && line_q != LINE_CLOSED;
  assign any_col = fwd_in.frm.valid && (line_first_open || sop_cols != '0 || error_in
      || keep_cols != '0);

  // Packet spacing
  // A word without forwarded columns is kept as fill while the last word sent
  // holds an S after column 0 and no close word follows it. Dropping it would
  // bring the next forwarded S closer than eight columns to that one, and the
  // next receiver would reject it.
  assign sop_late = |sop_cols[WORD_COLS-1:1];

  // After a CLEAR or a restart the framer accepts an S in any column, and the
  // fill between the two starts may have been lost with a partial word at the
  // link word. An S that would come less than eight columns after the last one
  // sent therefore gets a fill word of its own ahead of it.
  always_comb begin
    sop_early = 1'b0;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      sop_early = sop_early || (sop_cols[c] && (sop_tail_q >> (c + 1)) != '0);
    end
  end

  assign keep_fill     = fwd_in.frm.valid && !any_col && sop_tail_q != '0 && close == CLOSE_NONE;
  assign spacer        = fwd_in.frm.valid && sop_early && close == CLOSE_NONE;
  assign push          = any_col || keep_fill || evt_pass || close != CLOSE_NONE;
  assign in_item.close = spacer ? CLOSE_FILL : close;
  assign in_item.tail  = tail;
  assign in_item.valid = any_col || keep_fill;
  assign in_item.word  = out_word;
  assign in_item.evt   = evt_pass ? fwd_in.frm.evt : LINK_NONE;
  assign in_item.open  = line != LINE_CLOSED;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      line_q      <= LINE_CLOSED;
      sop_tail_q  <= '0;
      last_word_q <= 1'b0;
    end else begin
      line_q <= line;
      if (push && in_item.valid) begin
        sop_tail_q <= sop_late ? sop_cols : '0;
      end else if (push && close != CLOSE_NONE) begin
        sop_tail_q <= '0;
      end
      // The last item pushed can take a close in its tail
      if (push) begin
        last_word_q <= in_item.valid && in_item.open && line == LINE_OPEN
            && out_word[WORD_COLS-1].kind != COL_S && out_word[WORD_COLS-2].kind != COL_S;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Discards of a build without forwarding
  // ---------------------------------------------------------------------------
  // A packet is counted at its accepted S. An S the framer rejects inside a
  // packet belongs to that packet.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      discard <= 1'b0;
    end else begin
      discard <= !CFG.has_forward && fwd_in.frm.valid && fwd_in.frm.sop
                 && fwd_in.fwd[fwd_in.frm.sop_col];
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer and FIFO control
  // ---------------------------------------------------------------------------
  // Two output entries sit behind the RAM. While the RAM is empty an item goes
  // straight into them, which is the fixed one-cycle pass-through.
  item_t head;
  logic  head_rest;
  logic  head_close;
  logic  take;
  logic  pop;
  logic  close_done;
  logic  buf_space;
  logic  ram_empty;
  logic  bypass;
  logic  ram_full;
  logic  write;
  logic  read;
  logic  drop;

  assign head       = buf_q[0];
  assign head_rest  = head.valid || head.evt != LINK_NONE;
  assign out_valid  = buf_count_q != '0;
  assign take       = out_valid && out_ready;

  // A close goes out as a word of its own ahead of the rest of its item
  assign head_close = head.close != CLOSE_NONE && head_rest;
  assign close_done = take && head_close;
  assign pop        = take && !head_close;

  // The item behind the head, which carries the close of the head's packet.
  // Only an item that is pushed has a tail close, so the push itself is left
  // out of the select, which keeps it off the ready of the arbiter.
  tail_e next_tail;

  always_comb begin
    next_tail = TAIL_KEEP;
    if (buf_count_q == 2'd2) begin
      next_tail = buf_q[1].tail;
    end else if (read_pending_q) begin
      next_tail = ram_rd_data.tail;
    end else begin
      next_tail = in_item.tail;
    end
  end

  always_comb begin
    out.valid = head.valid;
    out.word  = head.word;
    out.evt   = head.evt;
    out.open  = head.open;
    if (next_tail == TAIL_E_T) begin
      out.word[WORD_COLS-2] = ERROR_COL;
      out.word[WORD_COLS-1] = END_COL;
    end else if (next_tail == TAIL_E) begin
      out.word[WORD_COLS-1] = ERROR_COL;
    end
    // A fill word that spaces a start takes the link event of its item, so a
    // CLEAR passes right behind the packet it ends
    if (head.close != CLOSE_NONE) begin
      out.valid = 1'b1;
      out.evt   = (head.close == CLOSE_FILL) ? head.evt : LINK_NONE;
      out.open  = 1'b0;
      for (int unsigned c = 0; c < WORD_COLS; c++) begin
        out.word[c] = FILL_COL;
      end
      if (head.close == CLOSE_E_T) begin
        out.word[0] = ERROR_COL;
        out.word[1] = END_COL;
      end else if (head.close == CLOSE_T) begin
        out.word[0] = END_COL;
      end
    end
  end

  // A pop always leaves an entry free, so the ready only joins the buffer
  // space at the last gate of the bypass and the read
  assign buf_space = 32'(buf_count_q) + 32'(read_pending_q) < 2;
  assign ram_empty = ram_count_q == '0;
  assign ram_full  = ram_count_q == (AW + 1)'(FIFO_WORDS);
  assign bypass    = push && ram_empty && (buf_space || pop);
  assign drop      = push && !bypass && ram_full;
  assign write     = push && !bypass && !ram_full;
  assign read      = !ram_empty && (buf_space || pop);

  // Next buffer
  // The buffer is worked out for a cycle without a take, one that sends the
  // close word of the head and one that pops the head, and the take selects
  // last, because the ready arrives late from the arbiter.
  typedef item_t [1:0] buffer_t;

  function automatic buffer_t buffer_load(buffer_t entries, logic [1:0] count, logic from_ram,
                                          item_t ram_item, logic from_in, item_t new_item);
    buffer_t    b;
    logic [1:0] n;
    b = entries;
    n = count;
    if (from_ram) begin
      b[n[0]] = ram_item;
      n       = n + 1'b1;
    end
    if (from_in) begin
      b[n[0]] = new_item;
    end
    return b;
  endfunction

  buffer_t       buf_stay;
  buffer_t       buf_closed;
  buffer_t       buf_shifted;
  buffer_t       buf_popped;
  buffer_t       buf_next;
  logic    [1:0] count_stay;
  logic    [1:0] count_popped;
  logic    [1:0] count_next;
  logic          bypass_stay;
  logic          bypass_popped;

  assign bypass_stay   = push && ram_empty && buf_space;
  assign bypass_popped = push && ram_empty;

  always_comb begin
    // No take
    buf_stay = buffer_load(buf_q, buf_count_q, read_pending_q, ram_rd_data, bypass_stay, in_item);
    count_stay = buf_count_q + 2'(read_pending_q) + 2'(bypass_stay);

    // Close word of the head sent
    buf_closed = buf_stay;
    buf_closed[0].close = CLOSE_NONE;
    if (buf_q[0].close == CLOSE_FILL) begin
      buf_closed[0].evt = LINK_NONE;
    end

    // Head sent
    buf_shifted = buf_q;
    buf_shifted[0] = buf_q[1];
    buf_popped = buffer_load(buf_shifted, buf_count_q - 2'd1, read_pending_q, ram_rd_data,
                             bypass_popped, in_item);
    count_popped = buf_count_q - 2'd1 + 2'(read_pending_q) + 2'(bypass_popped);

    if (!take) begin
      buf_next   = buf_stay;
      count_next = count_stay;
    end else if (head_close) begin
      buf_next   = buf_closed;
      count_next = count_stay;
    end else begin
      buf_next   = buf_popped;
      count_next = count_popped;
    end
  end

  function automatic logic [AW-1:0] next_ptr(logic [AW-1:0] ptr);
    return (ptr == AW'(FIFO_WORDS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      buf_q          <= '0;
      buf_count_q    <= '0;
      head_waited_q  <= 1'b0;
      read_pending_q <= 1'b0;
      ram_count_q    <= '0;
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
    end else begin
      head_waited_q  <= out_valid && !out_ready && head.close == CLOSE_NONE;
      buf_q          <= buf_next;
      buf_count_q    <= count_next;
      read_pending_q <= read;
      ram_count_q    <= ram_count_next;
      if (write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
    end
  end

  // Free words for the transmit arbiter
  // The free words are counted in a register of their own, because the
  // arbiter's start decision already fills the cycle behind them.
  logic [AW:0] free_count_q;

  assign ram_count_next = ram_count_q + (AW + 1)'(write) - (AW + 1)'(read);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      free_count_q <= (AW + 1)'(FIFO_WORDS);
    end else begin
      free_count_q <= free_count_q + (AW + 1)'(read) - (AW + 1)'(write);
    end
  end

  assign fifo_free = (32'(free_count_q) > FREE_MAX) ? 9'(FREE_MAX) : 9'(free_count_q);

  // ---------------------------------------------------------------------------
  // FIFO RAM
  // ---------------------------------------------------------------------------
  ppr_ram_1r1w #(
      .DEPTH(FIFO_WORDS),
      .WIDTH(ITEM_BITS)
  ) u_fifo_ram (
      .clk    (core_clk),
      .wr_en  (write),
      .wr_addr(wr_ptr_q),
      .wr_data(in_item),
      .rd_en  (read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_no_drop :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !drop);

  a_buffer_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   buf_count_q + 2'(read_pending_q) <= 2'd2);

  a_ram_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   ram_count_q <= (AW + 1)'(FIFO_WORDS));

  a_out_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out
  ));

  // The shortcuts agree with the column walk
  logic [WORD_COLS-1:0] walk_starts;

  always_comb begin
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      walk_starts[c] = out_word[c].kind == COL_S;
    end
  end

  // A word of forwarded fill in an open packet is pushed, although the walk
  // gives it nothing but P columns
  a_any_col_by_walk :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   any_col == (walk_any || fwd_in.frm.valid && line_first_open
                               && line_q == LINE_OPEN && &fill_cols));

  a_open_word_pushed :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   fwd_in.frm.valid && line_first_open |-> push && in_item.valid);

  // Every forwarded S column passes, the rejected ones inside a packet too,
  // unless a close word replaces the columns ahead of the cut
  a_starts_by_walk :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   fwd_in.frm.valid && close == CLOSE_NONE
                   |-> $countones(
      start_kinds & fwd_cols
  ) == $countones(
      walk_starts
  ));

  a_start_opens :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (walk_starts & sop_cols) == sop_cols);

  a_error_word_whole :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   error_in |-> push && in_item.valid && in_item.word == fwd_in.frm.word);

  // A close in the tail replaces two columns of a forwarded packet, never a start
  a_tail_on_packet :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   out_valid && next_tail != TAIL_KEEP |-> head.valid && head.open
                   && head.word[WORD_COLS-1].kind != COL_S && head.word[WORD_COLS-2].kind != COL_S);

  // A close for the transmitter slot only when the slot can take it and the
  // word is no longer here
  a_slot_close_taken :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   slot_close != '0 |-> slot_close_ok && !ahead_held && line_q == LINE_OPEN);

  // The RAM holds items only behind a full output buffer, so the item behind
  // the head is always in view
  a_successor_in_view :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   ram_count_q != '0 |-> 32'(buf_count_q) + 32'(read_pending_q) == 2);

  // Word balance
  // Every word out is a word in, except a close word for columns that have
  // already left and a spacing fill word, so a close in place never adds one.
  // The S columns pushed all come out.
  logic signed [31:0] word_balance_q;
  logic        [31:0] starts_held_q;
  logic        [31:0] starts_out;

  always_comb begin
    starts_out = '0;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      starts_out = starts_out + 32'(take && out.valid && out.word[c].kind == COL_S);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      word_balance_q <= '0;
      starts_held_q  <= '0;
    end else begin
      word_balance_q <= word_balance_q + 32'(fwd_in.frm.valid)
          + 32'(push && !drop && in_item.close != CLOSE_NONE) - 32'(take && out.valid);
      starts_held_q <= starts_held_q + 32'(push && !drop) * 32'($countones(
          walk_starts
      )) - starts_out;
    end
  end

  a_no_word_gained :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) word_balance_q >= 0);

  a_starts_out :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   !out_valid |-> starts_held_q == '0);

  // A close word goes out only for a packet whose last columns have left or
  // hold a start
  a_close_word_needed :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   close == CLOSE_E_T && cut_free && cut_cols < (COL_IDX_BITS + 1)'(2) && carrier
                   |-> !last_word_q || (ahead_held ? ahead_is_head && head_waited_q : !slot_close_ok));

  // A close word only for a break of the word stream
  a_close_word_on_break :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   close inside {CLOSE_E_T, CLOSE_T}
                   |-> fwd_in.frm.evt != LINK_CLEAR && (sop_cols == '0 || !fwd_cols[0]));

  a_tail_pushed :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) in_item.tail != TAIL_KEEP |-> push);

  // The buffer update in the order of its steps
  buffer_t       buf_by_steps;
  logic    [1:0] count_by_steps;

  always_comb begin
    buf_by_steps   = buf_q;
    count_by_steps = buf_count_q;
    if (close_done) begin
      buf_by_steps[0].close = CLOSE_NONE;
      if (buf_q[0].close == CLOSE_FILL) begin
        buf_by_steps[0].evt = LINK_NONE;
      end
    end
    if (pop) begin
      buf_by_steps[0] = buf_q[1];
      count_by_steps  = count_by_steps - 1'b1;
    end
    if (read_pending_q) begin
      buf_by_steps[count_by_steps[0]] = ram_rd_data;
      count_by_steps                  = count_by_steps + 1'b1;
    end
    if (bypass) begin
      buf_by_steps[count_by_steps[0]] = in_item;
      count_by_steps                  = count_by_steps + 1'b1;
    end
  end

  a_buffer_by_steps :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   buf_next == buf_by_steps && count_next == count_by_steps);

  a_bypass_in_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   bypass |-> ram_count_q == '0 && !write);

  // Tracked item
  // One queued item at a time is followed with the count of items ahead of
  // it. Once they have left it is the next item out, its close word goes
  // ahead of it and it leaves once.
  logic           track_q;
  item_t          track_item_q;
  logic  [AW+1:0] track_ahead_q;
  logic  [AW+1:0] held_items;
  logic           track_at_head;

  assign held_items = (AW + 2)'(buf_count_q) + (AW + 2)'(read_pending_q) + (AW + 2)'(ram_count_q);
  assign track_at_head = track_q && track_ahead_q == '0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      track_q       <= 1'b0;
      track_ahead_q <= '0;
    end else if (track_q) begin
      track_q       <= !(track_at_head && pop);
      track_ahead_q <= track_ahead_q - (AW + 2)'(pop && !track_at_head);
    end else if (push && !drop) begin
      track_q       <= 1'b1;
      track_item_q  <= in_item;
      track_ahead_q <= held_items - (AW + 2)'(pop);
    end
  end

  a_tracked_item_at_head :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   track_at_head && out_valid |-> head.valid == track_item_q.valid
                   && head.word == track_item_q.word
                   && (head.evt == track_item_q.evt || track_item_q.close == CLOSE_FILL
                       && head.close == CLOSE_NONE && head.evt == LINK_NONE)
                   && head.open == track_item_q.open && head.tail == track_item_q.tail);

  a_free_count_of_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   32'(free_count_q) + 32'(ram_count_q) == FIFO_WORDS);

  a_tracked_close :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   track_at_head && out_valid && head.close != CLOSE_NONE
                   |-> head.close == track_item_q.close);

  if (!CFG.has_forward) begin : g_lean_checks
    a_lean_no_words :
    assert property (@(posedge core_clk) disable iff (!core_rst_n) !(out_valid && out.valid));
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
