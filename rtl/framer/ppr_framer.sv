// =============================================================================
// ppr_framer.sv : packet boundaries, framing errors and CRC verdicts
// =============================================================================
module ppr_framer
  import ppr_pkg::*;
#(
    // The framer has no build option, the parameter keeps the unit port list uniform.
    // verilator lint_off UNUSEDPARAM
    parameter ppr_cfg_t CFG      = CFG_BUILD,
    // verilator lint_on UNUSEDPARAM
    parameter type      stream_t = wstream_t,
    parameter type      framed_t = frm_t
) (
    input logic core_clk,
    input logic core_rst_n,

    // Word stream. ws_loss marks a break that is a loss of alignment (in x1 a
    // lost block lock on lane 0).
    input stream_t ws,
    input logic    ws_break,
    input logic    ws_loss,

    // Framed words, with the framing errors outside a packet (a D or T column
    // outside a packet and outside a dropped run, and a rejected S outside a
    // packet), stray[0] for one ahead of the accepted S of the word or in a
    // word without one and stray[1] for one behind the T of the packet that
    // the accepted S starts, and the loss of alignment ahead of the word
    output framed_t       frm,
    output logic    [1:0] frm_stray,
    output logic          frm_loss,

    // Error pulses
    output logic crc_error,
    output logic frame_error
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_PACKET_COLS = 1032;
  localparam int unsigned REMAIN_BITS = $clog2(MAX_PACKET_COLS + 1);
  localparam int unsigned NUM_ENGINES = 2;
  localparam int unsigned NUM_ENDS = 2;
  localparam int unsigned FRAME_COUNT_W = $clog2(WORD_COLS + 2);
  localparam int unsigned CRC_COUNT_W = $clog2(NUM_ENDS + 1);
  localparam int unsigned PENDING_BITS = 8;

  typedef enum logic [1:0] {
    LINE_OUT,
    LINE_IN,
    LINE_DROP
  } line_e;

  typedef logic [WORD_COLS-1:0] col_mask_t;
  typedef logic [COL_IDX_BITS-1:0] col_idx_t;

  // Result of one word, carried down the pipeline
  typedef struct packed {
    logic                     valid;
    link_e                    evt;
    logic                     aborted;
    logic                     loss;
    logic [1:0]               stray;
    col_mask_t                pkt;
    col_mask_t                body;
    logic                     sop;
    col_idx_t                 sop_col;
    logic                     over;
    col_idx_t                 over_col;
    logic [NUM_ENDS-1:0]      eop;
    col_idx_t [NUM_ENDS-1:0]  eop_col;
    logic [NUM_ENDS-1:0]      eop_engine;
    logic [NUM_ENDS-1:0]      fail_frame;
    logic [NUM_ENDS-1:0]      fail_data;
    logic [FRAME_COUNT_W-1:0] frame_errors;
  } result_t;

  // Column masks of one word after the framing state, from which the result is
  // formed a cycle later
  typedef struct packed {
    logic      valid;
    link_e     evt;
    logic      aborted;
    logic      loss;
    logic      frame_abort;
    logic      over_hit;
    logic      line_out;
    logic      accept;
    col_idx_t  accept_col;
    col_mask_t accept_mark;
    col_mask_t is_start;
    col_mask_t is_end;
    col_mask_t is_data;
    col_mask_t pkt;
    col_mask_t live;
    col_mask_t old_end_mark;
    col_mask_t new_end_mark;
    col_mask_t over_mark;
    logic      engine;
    logic      fail_frame_old;
    logic      fail_frame_new;
    logic      fail_data_old;
    logic      fail_data_new;
  } raw_t;

  // Columns set in a mask, counted in pairs and then in fours
  function automatic logic [FRAME_COUNT_W-1:0] count_cols(col_mask_t mask);
    logic [WORD_COLS/2-1:0][1:0] pairs;
    logic [WORD_COLS/4-1:0][2:0] fours;
    logic [FRAME_COUNT_W-1:0]    count;
    for (int unsigned i = 0; i < WORD_COLS / 2; i++) begin
      pairs[i] = 2'(mask[2*i]) + 2'(mask[2*i+1]);
    end
    for (int unsigned i = 0; i < WORD_COLS / 4; i++) begin
      fours[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    end
    count = '0;
    for (int unsigned i = 0; i < WORD_COLS / 4; i++) begin
      count = count + FRAME_COUNT_W'(fours[i]);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  // The S, T and D columns are decoded ahead of the register, because the
  // column decisions start from them.
  logic      in_valid_q;
  link_e     in_evt_q;
  logic      in_restart_q;
  logic      in_loss_q;
  word_t     in_word_q;
  col_mask_t is_start;
  col_mask_t is_end;
  col_mask_t is_data_in;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_valid_q   <= 1'b0;
      in_evt_q     <= LINK_NONE;
      in_restart_q <= 1'b0;
      in_loss_q    <= 1'b0;
    end else begin
      in_valid_q   <= ws.valid;
      in_evt_q     <= ws.evt;
      in_restart_q <= ws_break || ws.evt == LINK_CLEAR;
      in_loss_q    <= ws_loss;
    end
  end

  always_ff @(posedge core_clk) begin
    if (ws.valid) begin
      in_word_q <= ws.word;
      for (int unsigned c = 0; c < WORD_COLS; c++) begin
        is_start[c]   <= ws.word[c].kind == COL_S;
        is_end[c]     <= ws.word[c].kind == COL_T;
        is_data_in[c] <= ws.word[c].kind == COL_D;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Column kinds
  // ---------------------------------------------------------------------------
  col_mask_t                               is_data;
  logic      [WORD_COLS-1:0][COL_BITS-1:0] crc_data;

  // The SOP byte is taken as 0xFB because the receiver does not read byte 4 of
  // a 0x33 block.
  always_comb begin
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      is_data[c]  = in_word_q[c].kind == COL_D;
      crc_data[c] = in_word_q[c].data;
      if (is_start[c]) begin
        crc_data[c][7:0] = CHAR_SOP;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Framing state
  // ---------------------------------------------------------------------------
  // Starts are allowed in the columns of start_ok_q, and the open packet
  // reaches its 1,033rd column at over_mark_q. A packet past that column stays
  // open up to its T and is marked in over_q.
  line_e                       line_q;
  logic                        over_q;
  logic                        fail_frame_q;
  logic                        fail_data_q;
  logic                        engine_q;
  col_mask_t                   start_ok_q;
  col_mask_t                   over_mark_q;
  logic      [REMAIN_BITS-1:0] remain_q;

  // ---------------------------------------------------------------------------
  // Column decisions
  // ---------------------------------------------------------------------------
  // The old packet is the one open ahead of the word, the new one starts at the
  // accepted S. Outside both, the state between columns is set by the last
  // T (outside), or rejected S or D column (dropping) before them, so a run of
  // D columns outside a packet is dropped up to its T. A restart ends an open
  // packet and drops the rest of it up to its T. Only what the framing state
  // and the CRC engines need is formed here, the rest of the result in stage 2.
  line_e                       line;
  line_e                       line_end;
  logic                        old_open;
  col_mask_t                   start_ok;
  col_mask_t                   over_mark;
  logic                        accept;
  col_idx_t                    accept_col;
  col_mask_t                   accept_mark;
  col_mask_t                   new_region;
  col_mask_t                   stop_mark;
  col_mask_t                   stop_before;
  col_mask_t                   new_stop;
  col_mask_t                   old_live;
  col_mask_t                   new_live;
  col_mask_t                   old_end_mark;
  col_mask_t                   new_end_mark;
  col_mask_t                   special;
  logic                        old_stopped;
  logic                        over_hit;
  logic                        start_inside;
  logic                        end_new;
  logic                        last_end;
  col_mask_t                   pkt;
  logic                        aborted;
  logic                        fail_frame_old;
  logic                        fail_frame_new;
  logic                        fail_data_old;
  logic                        fail_data_new;

  always_comb begin
    line      = (in_restart_q && line_q == LINE_IN) ? LINE_DROP : line_q;
    old_open  = line == LINE_IN;
    start_ok  = (in_restart_q ? '1 : start_ok_q) & is_start & {WORD_COLS{in_valid_q}};
    over_mark = over_mark_q & {WORD_COLS{old_open}};

    // Accepted start
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      new_region[c]  = |(start_ok & col_mask_t'((2 << c) - 1));
      accept_mark[c] = start_ok[c] && (c == 0 || !new_region[c-1]);
    end
    accept     = |start_ok;
    accept_col = '0;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      if (accept_mark[c]) begin
        accept_col = col_idx_t'(c);
      end
    end

    // Packet columns, each packet without its closing column
    // The new region only grows towards column 7, so the stops of the old
    // packet are found ahead of it and then cut by it.
    stop_mark = is_end & {WORD_COLS{old_open && in_valid_q}};
    new_stop  = new_region & ~accept_mark & is_end;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      stop_before[c] = |(stop_mark & col_mask_t'((1 << c) - 1));
      old_live[c] = in_valid_q && old_open && !new_region[c] && !stop_mark[c] && !stop_before[c];
      old_end_mark[c] = !new_region[c] && stop_mark[c] && !stop_before[c];
      new_live[c] = new_region[c] && !(|(new_stop & col_mask_t'((2 << c) - 1)));
      new_end_mark[c] = new_stop[c] && !(|(new_stop & col_mask_t'((1 << c) - 1)));
    end

    // Closing columns
    // The length limit does not close the packet, because only the command
    // ingress knows whether the device acts on it. A T in the 1,033rd column
    // still makes the packet too long.
    over_hit       = |(over_mark & (old_live | old_end_mark));
    old_stopped    = |old_end_mark;
    end_new        = |new_end_mark;
    start_inside   = old_open && accept && !old_stopped;
    aborted        = (in_restart_q && line_q == LINE_IN) || start_inside;
    pkt            = old_live | new_live | old_end_mark | new_end_mark;

    // Packet failures
    fail_frame_old = (fail_frame_q && old_open) || |(is_start & old_live) || over_hit;
    fail_data_old  = (fail_data_q && old_open) || |(~is_data & ~is_start & ~is_end & old_live);
    fail_frame_new = |(is_start & new_live & ~accept_mark);
    fail_data_new  = |(~is_data & ~is_start & ~is_end & new_live);

    // Line at the end of the word
    // Unless a packet stays open, the last S, T or D column of the word lies
    // outside both packets or is the T that closes the last packet, so its
    // kind sets the line.
    special        = (is_end | is_start | is_data_in) & {WORD_COLS{in_valid_q}};
    last_end       = 1'b0;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      if (special[c]) begin
        last_end = is_end[c];
      end
    end
    line_end = line;
    if (special != '0) begin
      line_end = last_end ? LINE_OUT : LINE_DROP;
    end
    if ((old_open && in_valid_q && !old_stopped && !accept) || (accept && !end_new)) begin
      line_end = LINE_IN;
    end
  end

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      line_q       <= LINE_OUT;
      over_q       <= 1'b0;
      fail_frame_q <= 1'b0;
      fail_data_q  <= 1'b0;
      engine_q     <= 1'b0;
      start_ok_q   <= '1;
      over_mark_q  <= '0;
      remain_q     <= '0;
    end else begin
      line_q       <= line_end;
      fail_frame_q <= accept ? fail_frame_new : fail_frame_old;
      fail_data_q  <= accept ? fail_data_new : fail_data_old;
      if (accept) begin
        over_q      <= 1'b0;
        engine_q    <= !engine_q;
        start_ok_q  <= ~(accept_mark - 1'b1);
        over_mark_q <= '0;
        remain_q    <= REMAIN_BITS'(MAX_PACKET_COLS - WORD_COLS) + REMAIN_BITS'(accept_col);
      end else if (in_valid_q) begin
        start_ok_q <= '1;
        if (old_open) begin
          over_q      <= over_q || over_hit;
          over_mark_q <= '0;
          // The count stops below one word, so a long packet marks only once
          if (remain_q[REMAIN_BITS-1:COL_IDX_BITS] != '0) begin
            remain_q <= remain_q - REMAIN_BITS'(WORD_COLS);
          end
          if (remain_q[REMAIN_BITS-1:COL_IDX_BITS] == (REMAIN_BITS - COL_IDX_BITS)'(1)) begin
            over_mark_q[remain_q[COL_IDX_BITS-1:0]] <= 1'b1;
          end
        end
      end else if (in_restart_q) begin
        start_ok_q <= '1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1 register
  // ---------------------------------------------------------------------------
  raw_t                        raw;
  raw_t                        s1_q;
  word_t                       s1_word_q;
  logic      [NUM_ENGINES-1:0] engine_update_q;
  logic      [NUM_ENGINES-1:0] engine_start_q;
  col_mask_t [NUM_ENGINES-1:0] engine_mask_q;
  col_idx_t                    start_col_q;

  always_comb begin
    raw.valid          = in_valid_q;
    raw.evt            = in_evt_q;
    raw.aborted        = aborted;
    raw.loss           = in_loss_q;
    // A packet over the limit counts once, also when an S later ends it
    raw.frame_abort    = over_hit || (start_inside && !over_q);
    raw.over_hit       = over_hit;
    raw.line_out       = line == LINE_OUT;
    raw.accept         = accept;
    raw.accept_col     = accept_col;
    raw.accept_mark    = accept_mark;
    raw.is_start       = is_start & {WORD_COLS{in_valid_q}};
    raw.is_end         = is_end & {WORD_COLS{in_valid_q}};
    raw.is_data        = is_data_in & {WORD_COLS{in_valid_q}};
    raw.pkt            = pkt;
    raw.live           = old_live | new_live;
    raw.old_end_mark   = old_end_mark;
    raw.new_end_mark   = new_end_mark;
    raw.over_mark      = over_mark;
    raw.engine         = engine_q;
    raw.fail_frame_old = fail_frame_old;
    raw.fail_frame_new = fail_frame_new;
    raw.fail_data_old  = fail_data_old;
    raw.fail_data_new  = fail_data_new;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s1_q            <= '0;
      engine_update_q <= '0;
      engine_start_q  <= '0;
      engine_mask_q   <= '0;
      start_col_q     <= '0;
    end else begin
      s1_q        <= raw;
      start_col_q <= accept_col;
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        if (engine_q == 1'(e)) begin
          engine_update_q[e] <= in_valid_q && old_open;
          engine_start_q[e]  <= 1'b0;
          engine_mask_q[e]   <= old_live;
        end else begin
          engine_update_q[e] <= accept;
          engine_start_q[e]  <= accept;
          engine_mask_q[e]   <= new_live;
        end
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (in_valid_q) begin
      s1_word_q <= in_word_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic                        end_old;
  logic                        s1_end_new;
  col_idx_t                    old_close_col;
  col_idx_t                    new_close_col;
  col_idx_t                    over_col;
  col_mask_t                   marker;
  col_mask_t                   stray;
  col_mask_t                   outside_error;
  col_mask_t                   before_accept;
  col_mask_t                   body;
  logic                        prior_out;
  col_idx_t  [NUM_ENGINES-1:0] engine_check;
  result_t                     result;

  always_comb begin
    end_old       = |s1_q.old_end_mark;
    s1_end_new    = |s1_q.new_end_mark;
    old_close_col = '0;
    new_close_col = '0;
    over_col      = '0;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      if (s1_q.old_end_mark[c]) begin
        old_close_col = col_idx_t'(c);
      end
      if (s1_q.new_end_mark[c]) begin
        new_close_col = col_idx_t'(c);
      end
      if (s1_q.over_mark[c]) begin
        over_col = col_idx_t'(c);
      end
    end

    // Columns outside both packets
    // A D or T column outside a packet with the line outside is a framing
    // error, and the D columns and the T behind it are dropped with it.
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      marker[c] = !s1_q.live[c] && (s1_q.is_end[c] || s1_q.is_start[c] || s1_q.is_data[c]);
    end
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      prior_out = s1_q.line_out;
      for (int unsigned j = 0; j < c; j++) begin
        if (marker[j]) begin
          prior_out = s1_q.is_end[j];
        end
      end
      stray[c] = marker[c] && (s1_q.is_end[c] || s1_q.is_data[c]) && !s1_q.pkt[c] && prior_out;
    end
    // A rejected S outside a packet is a framing error outside a packet too
    outside_error = stray | (marker & s1_q.is_start);
    before_accept = s1_q.accept ? col_mask_t'((1 << s1_q.accept_col) - 1) : '1;

    // Body and CRC coverage
    // A CRC column in column 7 is marked as body, because its T is not seen
    // before the word leaves. An end in column 0 tells the consumer.
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      body[c] = s1_q.pkt[c] && !s1_q.is_end[c];
      if (c + 1 < WORD_COLS) begin
        body[c] = body[c] && !(s1_q.pkt[c+1] && s1_q.is_end[c+1]);
      end
    end

    // The CRC engines register their check column themselves
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      engine_check[e] = (s1_q.engine == 1'(e)) ? old_close_col : new_close_col;
    end

    result.valid = s1_q.valid;
    result.evt = s1_q.evt;
    result.aborted = s1_q.aborted;
    result.loss = s1_q.loss;
    result.stray[0] = |(outside_error & before_accept);
    result.stray[1] = |(outside_error & ~before_accept);
    result.pkt = s1_q.pkt;
    result.body = body;
    result.sop = s1_q.accept;
    result.sop_col = s1_q.accept_col;
    result.over = s1_q.over_hit;
    result.over_col = over_col;
    result.eop[0] = end_old || s1_end_new;
    result.eop[1] = end_old && s1_end_new;
    result.eop_col[0] = end_old ? old_close_col : new_close_col;
    result.eop_col[1] = new_close_col;
    result.eop_engine[0] = end_old ? s1_q.engine : !s1_q.engine;
    result.eop_engine[1] = !s1_q.engine;
    result.fail_frame[0] = end_old ? s1_q.fail_frame_old : s1_q.fail_frame_new;
    result.fail_frame[1] = s1_q.fail_frame_new;
    result.fail_data[0] = end_old ? s1_q.fail_data_old : s1_q.fail_data_new;
    result.fail_data[1] = s1_q.fail_data_new;
    // A rejected S and a framing error outside a packet never share a column
    result.frame_errors = FRAME_COUNT_W'(s1_q.frame_abort) +
        count_cols((s1_q.is_start & ~s1_q.accept_mark) | stray);
  end

  // ---------------------------------------------------------------------------
  // CRC engines
  // ---------------------------------------------------------------------------
  logic [NUM_ENGINES-1:0] engine_match;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    ppr_crc32 u_crc32 (
        .core_clk  (core_clk),
        .core_rst_n(core_rst_n),
        .data      (crc_data),
        .update    (engine_update_q[e]),
        .start     (engine_start_q[e]),
        .start_col (start_col_q),
        .mask      (engine_mask_q[e]),
        .check_col (engine_check[e]),
        .match     (engine_match[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 2 register
  // ---------------------------------------------------------------------------
  result_t s2_q;
  word_t   s2_word_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s2_q <= '0;
    end else begin
      s2_q <= result;
    end
  end

  always_ff @(posedge core_clk) begin
    if (s1_q.valid) begin
      s2_word_q <= s1_word_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------
  logic [     NUM_ENDS-1:0] eop_good;
  logic [  CRC_COUNT_W-1:0] crc_errors;
  logic [FRAME_COUNT_W-1:0] frame_errors;

  always_comb begin
    frame_errors = s2_q.frame_errors;
    crc_errors   = '0;
    for (int unsigned r = 0; r < NUM_ENDS; r++) begin
      eop_good[r] = s2_q.eop[r] && engine_match[s2_q.eop_engine[r]] && !s2_q.fail_frame[r]
                    && !s2_q.fail_data[r];
      if (s2_q.eop[r] && !s2_q.fail_frame[r] && !eop_good[r]) begin
        crc_errors = crc_errors + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frm       <= '0;
      frm_stray <= '0;
      frm_loss  <= 1'b0;
    end else begin
      frm_stray    <= s2_q.stray;
      frm_loss     <= s2_q.loss;
      frm.valid    <= s2_q.valid;
      frm.evt      <= s2_q.evt;
      frm.abort    <= s2_q.aborted;
      frm.pkt      <= s2_q.pkt;
      frm.body     <= s2_q.body;
      frm.sop      <= s2_q.sop;
      frm.sop_col  <= s2_q.sop_col;
      frm.over     <= s2_q.over;
      frm.over_col <= s2_q.over_col;
      frm.eop      <= s2_q.eop;
      frm.eop_col  <= s2_q.eop_col;
      frm.eop_good <= eop_good;
      if (s2_q.valid) begin
        frm.word <= s2_word_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error pulses
  // ---------------------------------------------------------------------------
  // A word can hold several errors, so they queue and leave one per cycle. The
  // queue saturates at the STATUS counter limit.
  ppr_pulse_queue #(
      .PENDING_BITS(PENDING_BITS),
      .COUNT_BITS  (FRAME_COUNT_W)
  ) u_frame_errors (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .count(frame_errors),
      .pulse(frame_error)
  );

  ppr_pulse_queue #(
      .PENDING_BITS(PENDING_BITS),
      .COUNT_BITS  (CRC_COUNT_W)
  ) u_crc_errors (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .count(crc_errors),
      .pulse(crc_error)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_good_with_end :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (frm.eop_good & ~frm.eop) == '0);

  a_ends_ordered :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   frm.eop[1] |-> frm.eop[0] && frm.eop_col[0] < frm.eop_col[1]);

  a_start_in_packet :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) frm.sop |-> frm.pkt[frm.sop_col]);

  a_end_in_packet :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   frm.eop[0] |-> frm.pkt[frm.eop_col[0]]);

  a_second_end_after_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   frm.eop[1] |-> frm.sop && frm.eop_col[1] > frm.sop_col);

  a_body_in_packet :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (frm.body & ~frm.pkt) == '0);

  a_idle_beat_empty :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   !frm.valid |-> frm.pkt == '0 && !frm.sop && frm.eop == '0);

  a_one_engine_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $onehot0(engine_start_q));

  // The line update agrees with a walk over the columns outside both packets
  col_mask_t marker_ref;
  line_e     line_ref;

  always_comb begin
    line_ref = line;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      marker_ref[c] = in_valid_q && !old_live[c] && !new_live[c] &&
          (is_end[c] || is_start[c] || is_data_in[c]);
      if (marker_ref[c]) begin
        line_ref = is_end[c] ? LINE_OUT : LINE_DROP;
      end
    end
    if ((old_open && in_valid_q && !old_stopped && !accept) || (accept && !end_new)) begin
      line_ref = LINE_IN;
    end
  end

  a_line_by_markers :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) line_end == line_ref);

  a_over_in_packet :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) frm.over |-> frm.pkt[frm.over_col]);

  a_over_once :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) over_hit |-> !over_q);

  // A loss of alignment is a break of the stream
  a_loss_is_break :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) ws_loss |-> ws_break);

  // Framing errors outside a packet come with their word, and one behind the
  // new packet only once that packet has closed in the word
  a_stray_with_word :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) frm_stray != '0 |-> frm.valid);

  a_stray_behind_new_end :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   frm_stray[1] |-> frm.sop &&
                   (frm.eop[1] || (frm.eop[0] && frm.eop_col[0] > frm.sop_col)));

  // A restart leaves no packet open and drops the rest of an open one
  a_restart_drops_rest :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   in_restart_q && line_q == LINE_IN |-> !old_open && line != LINE_OUT);

  a_remain_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   line_q == LINE_IN |-> remain_q <= REMAIN_BITS'(MAX_PACKET_COLS));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
