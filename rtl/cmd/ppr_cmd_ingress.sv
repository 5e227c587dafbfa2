// =============================================================================
// ppr_cmd_ingress.sv : selection, forward decisions and record writes
// =============================================================================
module ppr_cmd_ingress
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG = CFG_BUILD
) (
    input  logic             core_clk,
    input  logic             core_rst_n,
    input  frm_t             frm,
    output fwd_word_t        fwd,
    output logic             rec_wr_valid,
    output rec_wr_t          rec_wr,
    output verdict_t         verdict,
    input  logic             buffer_overflow,
    output logic      [ 1:0] error_words,
    output logic      [ 1:0] format_errors,
    output logic             good_record,
    input  logic             hold_set,
    output logic             clear_seen,
    output logic             selected,
    output logic      [15:0] target_id
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_W = $clog2(WORD_COLS + 1);
  localparam int unsigned LEN_W = RECORD_COLS_W;
  localparam int unsigned GROUP_NUM_W = $clog2(NUM_GROUPS + 1);

  typedef logic [WORD_COLS-1:0] mask_t;
  typedef logic [WORD_COLS-1:0][COL_BITS-1:0] cols_t;
  typedef logic [LEN_W-1:0] len_t;

  function automatic logic [31:0] be32(logic [31:0] col);
    return {col[7:0], col[15:8], col[23:16], col[31:24]};
  endfunction

  function automatic logic [COUNT_W-1:0] ones(mask_t mask);
    logic [COUNT_W-1:0] count = '0;
    for (int i = 0; i < WORD_COLS; i++) begin
      count = count + COUNT_W'(mask[i]);
    end
    return count;
  endfunction

  // Field, range and length checks of an acted-on packet
  // A count above its range fails the check whatever the length, so the
  // length and group sums take only the low bits of N and FRAMES, which keeps
  // the carry chains short.
  function automatic logic fields_ok(logic [23:0] s_fields, logic [31:0] col1, logic [31:0] col2,
                                     len_t len);
    logic [          7:0] code;
    logic [         15:0] field;
    logic [         16:0] entries;
    logic                 entries_high;
    logic [         16:0] first_entry;
    logic [GROUP_NUM_W:0] last_group;
    logic [         31:0] frames_col;
    logic                 frames_high;
    logic [         31:0] frames;
    logic [         31:0] cycles;
    logic [          7:0] id;
    logic [          7:0] icsu;
    logic                 id_ok;
    logic                 shape_ok;
    code = s_fields[7:0];
    field = {s_fields[15:8], s_fields[23:16]};
    entries = {1'b0, col1[7:0], col1[15:8]};
    first_entry = {1'b0, col1[23:16], col1[31:24]};
    entries_high = entries[16:GROUP_NUM_W] != '0;
    last_group  = (GROUP_NUM_W + 1)'(field[GROUP_NUM_W-1:0]) +
        (GROUP_NUM_W + 1)'(entries[GROUP_NUM_W-1:0]) - 1'b1;
    frames_col = be32(col1);
    frames_high = frames_col[31:FRAMES_BITS] != '0;
    frames = 32'(frames_col[FRAMES_BITS-1:0]);
    cycles = be32(col2);
    id = s_fields[15:8];
    icsu = s_fields[23:16];
    case (code)
      CMD_CONFIG: return len == len_t'(1) && field != 16'h0000;
      CMD_TARGET: return len == len_t'(1);
      CMD_RESET:  return len == len_t'(1) && (field == RESET_TYPE_TMS || field == RESET_TYPE_TRST);
      CMD_RAW:    return len == len_t'(2) && CFG.has_raw;
      CMD_CHSELECT: begin
        shape_ok = entries != '0 && !entries_high &&
            17'(len) == 17'd2 + 17'(entries[GROUP_NUM_W-1:1]);
        if (field >= 16'd1 && field <= 16'(NUM_GROUPS)) begin
          return shape_ok && last_group <= (GROUP_NUM_W + 1)'(NUM_GROUPS);
        end
        if (field == 16'(SCAN_ID_BRIDGE)) begin
          return shape_ok && entries == 17'd1 && first_entry <= 17'd1;
        end
        if (field == 16'(GROUP_BCAST)) begin
          return shape_ok && entries == 17'd1 && CFG.has_compare;
        end
        return 1'b0;
      end
      CMD_SCAN: begin
        id_ok = id <= 8'(NUM_GROUPS) || id == SCAN_ID_ALL || (id == SCAN_ID_BCAST && CFG.has_compare);
        shape_ok = (icsu[ICSU_S] && cycles != '0) ||
            (!icsu[ICSU_S] && cycles == '0 && !frames_high && frames == '0);
        return id_ok && icsu[7:4] == 4'h0 && !frames_high && frames <= 32'(MAX_PAYLOAD_FRAMES) &&
            32'(len) == 32'd3 + frames && shape_ok;
      end
      default:    return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: packet tracking and field checks
  // ---------------------------------------------------------------------------
  logic                     open_q;
  len_t                     body_q;
  logic  [    COL_BITS-1:8] s_col_q;
  logic  [    COL_BITS-1:0] col1_q;
  logic  [    COL_BITS-1:0] col2_q;

  cols_t                    in_cols;
  logic                     restart;
  logic                     start;
  logic  [COL_IDX_BITS-1:0] start_col;
  mask_t                    before_start;
  mask_t                    old_body;
  mask_t                    new_body;
  logic                     over;
  mask_t                    before_over;
  logic                     end_old;
  logic                     end_new;
  logic                     good_new;
  logic                     drop_old;
  logic                     drop_fail;
  len_t                     old_len;
  len_t                     new_len;
  logic  [    COL_BITS-1:0] old_col1;
  logic  [    COL_BITS-1:0] old_col2;
  logic  [    COL_BITS-1:8] new_s_col;
  logic  [    COL_BITS-1:0] new_col1;
  logic  [    COL_BITS-1:0] new_col2;

  always_comb begin
    for (int c = 0; c < WORD_COLS; c++) begin
      in_cols[c] = frm.word[c].data;
    end
  end

  assign restart      = frm.evt == LINK_CLEAR;
  assign start        = frm.valid && frm.sop;
  assign start_col    = frm.sop_col;
  assign before_start = start ? mask_t'((1 << start_col) - 1) : '1;
  assign old_body     = (frm.valid && open_q) ? frm.body & before_start : '0;
  assign new_body     = start ? frm.body & ~before_start : '0;

  // The framer marks the 1,033rd column of the open packet and leaves the
  // packet open, so a forwarded packet passes whole. The record of an acted-on
  // packet ends there as failed.
  assign over         = open_q && frm.valid && frm.over;
  assign before_over  = over ? mask_t'((1 << frm.over_col) - 1) : '1;

  // The first end closes the open packet when it lies before the new S
  assign end_old      = open_q && frm.valid && frm.eop[0] && (!start || frm.eop_col[0] < start_col);
  assign end_new      = start && (end_old ? frm.eop[1] : frm.eop[0]);
  assign good_new     = end_old ? frm.eop_good[1] : frm.eop_good[0];

  // An abort without a CLEAR is a dropped packet after a loss of alignment,
  // unless an S inside the packet cut it, which fails it.
  assign drop_old     = open_q && frm.abort;
  assign drop_fail    = !restart && start;

  // A CRC column in column 7 is marked as body until its T is seen, so an end
  // in column 0 takes one column off the length. Every length the word can give
  // is formed from the register ahead, and the column count picks one. The
  // running length of an open packet is picked from the same sums.
  len_t [WORD_COLS+1:0] body_lens;
  logic                 end_first;

  always_comb begin
    for (int k = 0; k <= WORD_COLS + 1; k++) begin
      body_lens[k] = body_q + len_t'(k) - len_t'(1);
    end
  end

  assign end_first = end_old && frm.eop_col[0] == '0;
  assign old_len   = body_lens[ones(old_body)+COUNT_W'(!end_first)];
  assign new_len   = len_t'(ones(new_body));

  always_comb begin
    old_col1 = col1_q;
    old_col2 = col2_q;
    for (int c = 0; c < WORD_COLS; c++) begin
      if (old_body[c] && 32'(body_q) + 32'(c) == 1) old_col1 = in_cols[c];
      if (old_body[c] && 32'(body_q) + 32'(c) == 2) old_col2 = in_cols[c];
    end
    new_s_col = in_cols[start_col][COL_BITS-1:8];
    new_col1  = in_cols[start_col+1'b1];
    new_col2  = in_cols[start_col+2'd2];
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_q  <= 1'b0;
      body_q  <= '0;
      s_col_q <= '0;
      col1_q  <= '0;
      col2_q  <= '0;
    end else begin
      if (end_new) begin
        open_q <= 1'b0;
      end else if (start) begin
        open_q <= 1'b1;
        body_q <= new_len;
      end else if (end_old || drop_old) begin
        open_q <= 1'b0;
      end else if (open_q && frm.valid) begin
        body_q <= body_lens[ones(old_body)+1'b1];
      end

      // The first columns are read only while a packet is open, so they load
      // on every S and every word of an open packet, also where the packet
      // then ends. That keeps the end checks off their enables.
      if (start) begin
        s_col_q <= new_s_col;
        col1_q  <= new_col1;
        col2_q  <= new_col2;
      end else if (open_q && frm.valid) begin
        col1_q <= old_col1;
        col2_q <= old_col2;
      end
    end
  end

  // Stage 1 register
  frm_t                     s1_frm;
  logic                     s1_restart;
  logic                     s1_start;
  logic  [COL_IDX_BITS-1:0] s1_start_col;
  mask_t                    s1_before_start;
  mask_t                    s1_old_body;
  mask_t                    s1_new_body;
  logic                     s1_over;
  mask_t                    s1_before_over;
  logic                     s1_end_old;
  logic                     s1_end_old_first;
  logic                     s1_end_new;
  logic                     s1_good_old;
  logic                     s1_good_new;
  logic                     s1_drop_old;
  logic                     s1_drop_fail;
  logic  [    COL_BITS-1:8] s1_new_s_col;
  logic  [    COL_BITS-1:8] s1_old_s_col;
  logic  [    COL_BITS-1:0] s1_old_col1;
  logic  [    COL_BITS-1:0] s1_old_col2;
  len_t                     s1_old_len;
  logic  [    COL_BITS-1:0] s1_new_col1;
  logic  [    COL_BITS-1:0] s1_new_col2;
  len_t                     s1_new_len;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s1_frm           <= '0;
      s1_restart       <= 1'b0;
      s1_start         <= 1'b0;
      s1_start_col     <= '0;
      s1_before_start  <= '0;
      s1_old_body      <= '0;
      s1_new_body      <= '0;
      s1_over          <= 1'b0;
      s1_before_over   <= '0;
      s1_end_old       <= 1'b0;
      s1_end_old_first <= 1'b0;
      s1_end_new       <= 1'b0;
      s1_good_old      <= 1'b0;
      s1_good_new      <= 1'b0;
      s1_drop_old      <= 1'b0;
      s1_drop_fail     <= 1'b0;
      s1_new_s_col     <= '0;
      s1_old_s_col     <= '0;
      s1_old_col1      <= '0;
      s1_old_col2      <= '0;
      s1_old_len       <= '0;
      s1_new_col1      <= '0;
      s1_new_col2      <= '0;
      s1_new_len       <= '0;
    end else begin
      s1_frm <= frm;
      s1_restart <= restart;
      s1_start <= start;
      s1_start_col <= start_col;
      s1_before_start <= before_start;
      s1_old_body <= old_body;
      s1_new_body <= new_body;
      s1_over <= over;
      s1_before_over <= before_over;
      s1_end_old <= end_old;
      s1_end_old_first <= end_old && frm.eop_col[0] == '0;
      s1_end_new <= end_new;
      s1_good_old <= frm.eop_good[0];
      s1_good_new <= good_new;
      s1_drop_old <= drop_old;
      s1_drop_fail <= drop_fail;
      s1_new_s_col <= new_s_col;

      // Field check inputs
      s1_old_s_col <= s_col_q;
      s1_old_col1 <= old_col1;
      s1_old_col2 <= old_col2;
      s1_old_len <= old_len;
      s1_new_col1 <= start_col <= 3'd6 && new_body[start_col+1'b1] ? new_col1 : '0;
      s1_new_col2 <= start_col <= 3'd5 && new_body[start_col+2'd2] ? new_col2 : '0;
      s1_new_len <= new_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: field checks
  // ---------------------------------------------------------------------------
  // The checks take a cycle of their own, because the field columns and the
  // length come late in stage 1. Everything else waits here alongside them.
  frm_t                     s2_frm;
  logic                     s2_restart;
  logic                     s2_start;
  logic  [COL_IDX_BITS-1:0] s2_start_col;
  mask_t                    s2_before_start;
  mask_t                    s2_old_body;
  mask_t                    s2_new_body;
  logic                     s2_end_old;
  logic                     s2_end_old_first;
  logic                     s2_ok_old;
  logic                     s2_end_new;
  logic                     s2_ok_new;
  logic                     s2_good_old;
  logic                     s2_good_new;
  logic                     s2_drop_old;
  logic                     s2_drop_fail;
  logic                     s2_over;
  mask_t                    s2_before_over;
  logic  [    COL_BITS-1:8] s2_new_s_col;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s2_frm           <= '0;
      s2_restart       <= 1'b0;
      s2_start         <= 1'b0;
      s2_start_col     <= '0;
      s2_before_start  <= '0;
      s2_old_body      <= '0;
      s2_new_body      <= '0;
      s2_end_old       <= 1'b0;
      s2_end_old_first <= 1'b0;
      s2_ok_old        <= 1'b0;
      s2_end_new       <= 1'b0;
      s2_ok_new        <= 1'b0;
      s2_good_old      <= 1'b0;
      s2_good_new      <= 1'b0;
      s2_drop_old      <= 1'b0;
      s2_drop_fail     <= 1'b0;
      s2_over          <= 1'b0;
      s2_before_over   <= '0;
      s2_new_s_col     <= '0;
    end else begin
      s2_frm           <= s1_frm;
      s2_restart       <= s1_restart;
      s2_start         <= s1_start;
      s2_start_col     <= s1_start_col;
      s2_before_start  <= s1_before_start;
      s2_old_body      <= s1_old_body;
      s2_new_body      <= s1_new_body;
      s2_end_old       <= s1_end_old;
      s2_end_old_first <= s1_end_old_first;
      s2_ok_old        <= fields_ok(s1_old_s_col, s1_old_col1, s1_old_col2, s1_old_len);
      s2_end_new       <= s1_end_new;
      s2_ok_new        <= fields_ok(s1_new_s_col, s1_new_col1, s1_new_col2, s1_new_len);
      s2_good_old      <= s1_good_old;
      s2_good_new      <= s1_good_new;
      s2_drop_old      <= s1_drop_old;
      s2_drop_fail     <= s1_drop_fail;
      s2_over          <= s1_over;
      s2_before_over   <= s1_before_over;
      s2_new_s_col     <= s1_new_s_col;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: selection state and decisions
  // ---------------------------------------------------------------------------
  // The decision for a packet uses the state left by every packet that ended
  // before its S, including one that ends in the same word.
  logic [        15:0] target_id_q;
  logic                match_q;
  logic                cur_record_q;
  logic                cur_selected_q;
  logic                cur_forward_q;
  logic [         7:0] cur_code_q;
  logic [        15:0] cur_id_q;
  logic                hold_q;
  logic                carry_valid_q;
  logic                carry_first_q;
  logic [COL_BITS-1:0] carry_data_q;

  logic [         7:0] new_code;
  logic [        15:0] new_id;
  logic [        15:0] target_mid;
  logic                match_mid;
  logic                selected_mid;
  logic                new_record;
  logic                new_forward;
  logic                new_quiet;
  logic [        15:0] target_next;
  logic                match_next;

  assign new_code = s2_new_s_col[15:8];
  assign new_id   = {s2_new_s_col[23:16], s2_new_s_col[31:24]};

  always_comb begin
    // Old packet end
    target_mid = target_id_q;
    match_mid  = match_q;
    if (s2_end_old && s2_good_old && s2_ok_old) begin
      if (cur_code_q == CMD_TARGET) begin
        match_mid = cur_id_q == target_id_q;
      end else if (cur_code_q == CMD_CONFIG && cur_record_q) begin
        target_mid = cur_id_q;
        match_mid  = 1'b0;
      end
    end
    selected_mid = target_mid == 16'h0000 || match_mid;

    // New packet decision
    new_record = 1'b0;
    new_forward = 1'b0;
    new_quiet = 1'b0;
    if (s2_start) begin
      if (new_code == CMD_TARGET) begin
        new_forward = 1'b1;
        new_record  = selected_mid || new_id == target_mid;
        new_quiet   = new_id != target_mid;
      end else if (new_code == CMD_CONFIG) begin
        new_record  = target_mid == 16'h0000;
        new_forward = target_mid != 16'h0000;
      end else if (new_code >= RSP_CONFIGR && new_code <= RSP_BONDR) begin
        new_forward = 1'b1;
      end else begin
        new_record  = selected_mid;
        new_forward = !selected_mid;
      end
    end

    // New packet end in the same word
    target_next = target_mid;
    match_next  = match_mid;
    if (s2_end_new && s2_good_new && s2_ok_new) begin
      if (new_code == CMD_TARGET) begin
        match_next = new_id == target_mid;
      end else if (new_code == CMD_CONFIG && new_record) begin
        target_next = new_id;
        match_next  = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RX buffer overflow
  // ---------------------------------------------------------------------------
  // The RX buffer reports a dropped record three cycles after stage 2 handled
  // its columns. The CLEARs seen since then tell which interval it belongs to,
  // and an interval that has already ended still gets its one ERROR word.
  logic restart_1_q;
  logic restart_2_q;
  logic held_1_q;
  logic held_2_q;
  logic overflow_2;
  logic overflow_1;
  logic overflow_now;
  logic overflow_word;

  assign overflow_2 = buffer_overflow && restart_2_q;
  assign overflow_1 = buffer_overflow && !restart_2_q && restart_1_q;
  assign overflow_now = buffer_overflow && !restart_2_q && !restart_1_q;
  assign overflow_word = (overflow_2 && !held_2_q) || (overflow_1 && !held_1_q) ||
      (overflow_now && !hold_q);

  // ---------------------------------------------------------------------------
  // Verdicts and errors
  // ---------------------------------------------------------------------------
  logic           old_verdict;
  verdict_e       old_kind;
  logic           new_verdict;
  verdict_e       new_kind;
  verdict_t       verdict_next;
  logic           any_fail;
  logic           hold_pre;
  logic           hold_mid;
  logic     [1:0] format_next;

  always_comb begin
    // A record cut by a CLEAR while its S column still waits in the carry never
    // reached the RX buffer, so it gets no verdict
    old_verdict = cur_record_q && (s2_end_old || s2_drop_old || s2_over) &&
        !(s2_restart && carry_valid_q && carry_first_q);
    if (s2_over) begin
      old_kind = VERDICT_FAIL;
    end else if (s2_end_old) begin
      old_kind = (s2_good_old && s2_ok_old) ? VERDICT_GOOD : VERDICT_FAIL;
    end else begin
      old_kind = s2_drop_fail ? VERDICT_FAIL : VERDICT_DROP;
    end
    new_verdict = new_record && s2_end_new;
    new_kind    = (s2_good_new && s2_ok_new) ? VERDICT_GOOD : VERDICT_FAIL;

    // Only a selected device enters error hold. A TARGET of the own ID that
    // reaches a deselected device and fails is dropped without a FAIL marker.
    if (old_kind == VERDICT_FAIL && !cur_selected_q) old_kind = VERDICT_DROP;
    if (new_kind == VERDICT_FAIL && !selected_mid) new_kind = VERDICT_DROP;

    verdict_next = '0;
    if (old_verdict) begin
      verdict_next.valid[0] = 1'b1;
      verdict_next.kind[0]  = old_kind;
      verdict_next.valid[1] = new_verdict;
      verdict_next.kind[1]  = new_kind;
    end else begin
      verdict_next.valid[0] = new_verdict;
      verdict_next.kind[0]  = new_kind;
    end

    any_fail    = (old_verdict && old_kind == VERDICT_FAIL) || (new_verdict && new_kind == VERDICT_FAIL);
    hold_pre = hold_q || overflow_now;
    hold_mid = s2_restart ? 1'b0 : hold_pre;
    format_next = 2'(cur_record_q && s2_end_old && s2_good_old && !s2_ok_old) +
        2'(new_record && s2_end_new && s2_good_new && !s2_ok_new);
  end

  // ---------------------------------------------------------------------------
  // Record columns
  // ---------------------------------------------------------------------------
  // Record columns leave one column late, so a CRC column in column 7 can be
  // taken back when its T turns up in column 0 of the next word.
  mask_t   record_mask;
  mask_t   first_mask;
  cols_t   record_cols;
  logic    carry_out;
  rec_wr_t rec_wr_next;

  always_comb begin
    record_mask = (cur_record_q ? s2_old_body & s2_before_over : '0) |
        (new_record ? s2_new_body : '0);
    first_mask = new_record ? mask_t'(1 << s2_start_col) : '0;
    for (int c = 0; c < WORD_COLS; c++) begin
      record_cols[c] = s2_frm.word[c].data;
    end
    // The SOP byte of a TARGET record tells the executor whether to answer,
    // because the selection may have moved on by the time it executes.
    if (new_record) begin
      record_cols[s2_start_col][7:0] = new_quiet ? 8'h00 : CHAR_SOP;
    end

    carry_out = carry_valid_q && s2_frm.valid && !s2_restart && !(s2_end_old && s2_end_old_first);

    rec_wr_next = '0;
    rec_wr_next.clear_mark = s2_restart;
    if (s2_frm.valid) begin
      rec_wr_next.col_valid = {record_mask[WORD_COLS-2:0], carry_out};
      rec_wr_next.col_first = {first_mask[WORD_COLS-2:0], carry_out && carry_first_q};
      rec_wr_next.data = {record_cols[WORD_COLS-2:0], carry_data_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      target_id_q    <= '0;
      match_q        <= 1'b0;
      cur_record_q   <= 1'b0;
      cur_selected_q <= 1'b0;
      cur_forward_q  <= 1'b0;
      cur_code_q     <= '0;
      cur_id_q       <= '0;
      hold_q         <= 1'b0;
      restart_1_q    <= 1'b0;
      restart_2_q    <= 1'b0;
      held_1_q       <= 1'b0;
      held_2_q       <= 1'b0;
      carry_valid_q  <= 1'b0;
      carry_first_q  <= 1'b0;
      carry_data_q   <= '0;
      fwd            <= '0;
      rec_wr_valid   <= 1'b0;
      rec_wr         <= '0;
      verdict        <= '0;
      error_words    <= '0;
      format_errors  <= '0;
      good_record    <= 1'b0;
    end else begin
      target_id_q <= target_next;
      match_q     <= match_next;
      if (s2_start) begin
        cur_record_q   <= new_record;
        cur_selected_q <= selected_mid;
        cur_forward_q  <= new_forward;
        cur_code_q     <= new_code;
        cur_id_q       <= new_id;
      end else if (s2_over) begin
        cur_record_q <= 1'b0;
      end
      hold_q      <= hold_mid || any_fail || hold_set;
      error_words <= 2'(overflow_word) + 2'((any_fail || hold_set) && !hold_mid);
      restart_1_q <= s2_restart;
      restart_2_q <= restart_1_q;
      held_1_q    <= hold_pre;
      held_2_q    <= held_1_q || overflow_1;

      // One column of delay on the record stream
      if (s2_frm.valid) begin
        carry_valid_q <= record_mask[WORD_COLS-1];
        carry_first_q <= first_mask[WORD_COLS-1];
        carry_data_q  <= record_cols[WORD_COLS-1];
      end else if (s2_restart) begin
        carry_valid_q <= 1'b0;
      end

      fwd.frm <= s2_frm;
      fwd.fwd       <= (cur_forward_q ? s2_frm.pkt & s2_before_start : '0) |
          (new_forward ? s2_frm.pkt & ~s2_before_start : '0);
      rec_wr_valid <= rec_wr_next.col_valid != '0 || rec_wr_next.clear_mark;
      rec_wr <= rec_wr_next;
      verdict <= verdict_next;
      format_errors <= format_next;
      good_record   <= (old_verdict && old_kind == VERDICT_GOOD) || (new_verdict && new_kind == VERDICT_GOOD);
    end
  end

  assign clear_seen = s2_restart;
  assign selected   = target_id_q == 16'h0000 || match_q;
  assign target_id  = target_id_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  default clocking @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  // The framer and the packet tracking agree on open packets
  assert property (frm.valid && frm.eop[0] && !end_old |-> end_new);
  assert property (frm.eop[1] |-> end_old && end_new);
  assert property (frm.valid && frm.sop && open_q |-> end_old || frm.abort);
  assert property (frm.abort |-> open_q);
  assert property (frm.over |-> open_q && frm.valid && (!frm.sop || frm.over_col < frm.sop_col));
  assert property (s2_end_new |-> s2_start);
  // Every record write carries a column or a CLEAR mark
  assert property (rec_wr_valid |-> rec_wr.col_valid != '0 || rec_wr.clear_mark);
  // At most one S column per word and two verdicts
  assert property ($onehot0(rec_wr.col_first));
  assert property (rec_wr_valid |-> (rec_wr.col_first & ~rec_wr.col_valid) == '0);
  assert property (verdict.valid[1] |-> verdict.valid[0]);
  // Back-to-back ERROR words only across a CLEAR
  assert property (error_words != '0 && !s2_restart && !restart_1_q && !restart_2_q |=> error_words == '0);
  assert property (hold_set |-> !s2_restart);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
