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
    input  logic      [ 1:0] frm_stray,
    input  logic             frm_loss,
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
  mask_t                    ahead_body;
  mask_t                    old_body;
  mask_t                    new_body;
  logic                     over;
  mask_t                    before_over;
  logic                     end_old;
  logic                     end_new;
  logic                     good_new;
  logic                     drop_old;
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
  assign ahead_body   = frm.body & before_start;
  assign old_body     = (frm.valid && open_q) ? ahead_body : '0;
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

  // The framer aborts the open packet at a break of the stream (a CLEAR, a
  // loss of alignment, a split link word or a restart of the link) and at an S
  // inside it. A CLEAR drops the record and every other abort fails it.
  assign drop_old     = open_q && frm.abort;

  // A CRC column in column 7 is marked as body until its T is seen, so an end
  // in column 0 takes one column off the length. Every length the word can give
  // is formed from the register ahead, and the column count picks one. The
  // running length of an open packet is picked from the same sums.
  len_t [WORD_COLS+1:0] body_lens;
  logic                 ahead_end_first;

  always_comb begin
    for (int k = 0; k <= WORD_COLS + 1; k++) begin
      body_lens[k] = body_q + len_t'(k) - len_t'(1);
    end
  end

  // The field columns and the length of the old packet are read only where it
  // ends in the word, so they are formed without the open and valid gates,
  // which fan out over every column.
  assign ahead_end_first = frm.eop[0] && frm.eop_col[0] == '0 && (!start || frm.eop_col[0] < start_col);
  assign old_len = body_lens[ones(ahead_body)+COUNT_W'(!ahead_end_first)];
  assign new_len = len_t'(ones(new_body));

  always_comb begin
    old_col1 = col1_q;
    old_col2 = col2_q;
    for (int c = 0; c < WORD_COLS; c++) begin
      if (ahead_body[c] && 32'(body_q) + 32'(c) == 1) old_col1 = in_cols[c];
      if (ahead_body[c] && 32'(body_q) + 32'(c) == 2) old_col2 = in_cols[c];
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
        body_q <= body_lens[ones(ahead_body)+1'b1];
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
  logic  [             1:0] s1_stray;
  logic                     s1_loss;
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
      s1_stray         <= '0;
      s1_loss          <= 1'b0;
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
      s1_stray <= frm_stray;
      s1_loss <= frm_loss;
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
  // The ends that pass their checks and the command codes are kept as flags,
  // so the selection of stage 3 starts from registers.
  logic        ok_old;
  logic        ok_new;
  logic [ 7:0] s1_new_code;
  logic [15:0] s1_new_id;

  assign ok_old      = fields_ok(s1_old_s_col, s1_old_col1, s1_old_col2, s1_old_len);
  assign ok_new      = fields_ok(s1_new_s_col, s1_new_col1, s1_new_col2, s1_new_len);
  assign s1_new_code = s1_new_s_col[15:8];
  assign s1_new_id   = {s1_new_s_col[23:16], s1_new_s_col[31:24]};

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
  logic                     s2_done_old;
  logic                     s2_end_new;
  logic                     s2_ok_new;
  logic                     s2_done_new;
  logic                     s2_new_target;
  logic                     s2_new_config;
  logic                     s2_new_answer;
  logic                     s2_new_zero;
  logic                     s2_good_old;
  logic                     s2_good_new;
  logic                     s2_drop_old;
  logic  [             1:0] s2_stray;
  logic                     s2_loss;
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
      s2_done_old      <= 1'b0;
      s2_end_new       <= 1'b0;
      s2_ok_new        <= 1'b0;
      s2_done_new      <= 1'b0;
      s2_new_target    <= 1'b0;
      s2_new_config    <= 1'b0;
      s2_new_answer    <= 1'b0;
      s2_new_zero      <= 1'b1;
      s2_good_old      <= 1'b0;
      s2_good_new      <= 1'b0;
      s2_drop_old      <= 1'b0;
      s2_stray         <= '0;
      s2_loss          <= 1'b0;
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
      s2_ok_old        <= ok_old;
      s2_done_old      <= s1_end_old && s1_good_old && ok_old;
      s2_end_new       <= s1_end_new;
      s2_ok_new        <= ok_new;
      s2_done_new      <= s1_end_new && s1_good_new && ok_new;
      s2_new_target    <= s1_new_code == CMD_TARGET;
      s2_new_config    <= s1_new_code == CMD_CONFIG;
      s2_new_answer    <= s1_new_code >= RSP_CONFIGR && s1_new_code <= RSP_BONDR;
      s2_new_zero      <= s1_new_id == 16'h0000;
      s2_good_old      <= s1_good_old;
      s2_good_new      <= s1_good_new;
      s2_drop_old      <= s1_drop_old;
      s2_stray         <= s1_stray;
      s2_loss          <= s1_loss;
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
  logic                cur_write_q;
  logic                cur_selected_q;
  logic                cur_forward_q;
  logic                cur_target_q;
  logic                cur_config_q;
  logic [        15:0] cur_id_q;
  logic                hold_q;
  logic                carry_valid_q;
  logic                carry_first_q;
  logic [COL_BITS-1:0] carry_data_q;

  // The ID compares are kept as flags, formed from the next values of the
  // IDs, so the selection takes no wide compare after the registers
  logic                target_zero_q;
  logic                cur_zero_q;
  logic                cur_is_target_q;
  logic                s2_new_is_target;
  logic                s2_new_is_cur;

  logic [        15:0] new_id;
  logic                old_config;
  logic                match_mid;
  logic                zero_mid;
  logic                new_is_mid;
  logic                selected_mid;
  logic                new_record;
  logic                new_forward;
  logic                new_quiet;
  logic                new_config;
  logic [        15:0] target_next;
  logic                match_next;
  logic                zero_next;
  logic                selected_next;

  assign new_id = {s2_new_s_col[23:16], s2_new_s_col[31:24]};

  always_comb begin
    // Old packet end
    old_config = s2_done_old && cur_config_q && cur_record_q;
    zero_mid   = old_config ? cur_zero_q : target_zero_q;
    new_is_mid = old_config ? s2_new_is_cur : s2_new_is_target;
    if (old_config) begin
      match_mid = 1'b0;
    end else if (s2_done_old && cur_target_q) begin
      match_mid = cur_is_target_q;
    end else begin
      match_mid = match_q;
    end
    selected_mid = zero_mid || match_mid;

    // New packet decision
    new_record = 1'b0;
    new_forward = 1'b0;
    new_quiet = 1'b0;
    if (s2_start) begin
      if (s2_new_target) begin
        new_forward = 1'b1;
        new_record  = selected_mid || new_is_mid;
        new_quiet   = !new_is_mid;
      end else if (s2_new_config) begin
        new_record  = zero_mid;
        new_forward = !zero_mid;
      end else if (s2_new_answer) begin
        new_forward = 1'b1;
      end else begin
        new_record  = selected_mid;
        new_forward = !selected_mid;
      end
    end

    // New packet end in the same word
    new_config  = s2_done_new && s2_new_config && s2_start && zero_mid;
    target_next = new_config ? new_id : old_config ? cur_id_q : target_id_q;
    zero_next   = new_config ? s2_new_zero : zero_mid;
    if (new_config) begin
      match_next = 1'b0;
    end else if (s2_done_new && s2_new_target) begin
      match_next = new_is_mid;
    end else begin
      match_next = match_mid;
    end
    selected_next = zero_next || match_next;
  end

  // Next values of the ID compares, from the compares of the registers
  logic s1_new_is_new;
  logic s1_new_is_cur;
  logic s1_new_is_target;
  logic cur_is_target_next;
  logic s1_new_is_target_next;
  logic s1_new_is_cur_next;

  assign s1_new_is_new    = s1_new_id == new_id;
  assign s1_new_is_cur    = s1_new_id == cur_id_q;
  assign s1_new_is_target = s1_new_id == target_id_q;

  always_comb begin
    if (new_config) begin
      cur_is_target_next    = s2_start || s2_new_is_cur;
      s1_new_is_target_next = s1_new_is_new;
    end else if (old_config) begin
      cur_is_target_next    = s2_start ? s2_new_is_cur : 1'b1;
      s1_new_is_target_next = s1_new_is_cur;
    end else begin
      cur_is_target_next    = s2_start ? s2_new_is_target : cur_is_target_q;
      s1_new_is_target_next = s1_new_is_target;
    end
    s1_new_is_cur_next = s2_start ? s1_new_is_new : s1_new_is_cur;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      target_zero_q    <= 1'b1;
      cur_zero_q       <= 1'b1;
      cur_is_target_q  <= 1'b1;
      s2_new_is_target <= 1'b1;
      s2_new_is_cur    <= 1'b1;
    end else begin
      target_zero_q    <= zero_next;
      cur_zero_q       <= s2_start ? s2_new_zero : cur_zero_q;
      cur_is_target_q  <= cur_is_target_next;
      s2_new_is_target <= s1_new_is_target_next;
      s2_new_is_cur    <= s1_new_is_cur_next;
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
  // A selected device fails at the point of the stream where it loses packet
  // data: a record that a break or an S inside cuts, a loss of alignment (in
  // x1 a lost lock on lane 0) and a framing error outside a packet. The FAIL
  // marker goes to the RX buffer in stream order in one of three ways:
  // * as the verdict of the cut record, whose S column leaves the carry with it
  //   when it still waits there,
  // * as a failed record of one column alone (a lone failure) in column 7 of
  //   the record write, which the framing rules keep free, and which stands in
  //   for the new record of the word, so a record behind it in the word is not
  //   written (the executor would discard it in error hold anyway),
  // * as a column of four ERROR characters appended to a record that closes
  //   just before the framing error, in the free column of its CRC. The reader
  //   takes the length of a committed record from its header, so the column
  //   reads as a FAIL marker behind it, and a failed record reclaims it.
  logic           old_verdict;
  verdict_e       old_kind;
  logic           withhold;
  logic           abort_fail;
  logic           flush_first;
  logic           loss_lone;
  logic           pre_fail;
  logic           pre_append;
  logic           pre_lone;
  logic           post_fail;
  logic           post_append;
  logic           lone;
  logic           suppress_new;
  logic           new_write;
  logic           new_verdict;
  verdict_e       new_kind;
  logic           new_slot;
  verdict_e       new_slot_kind;
  verdict_t       verdict_next;
  logic           any_fail;
  logic           hold_pre;
  logic           hold_mid;
  logic           carry_out;
  logic     [1:0] format_next;

  always_comb begin
    hold_pre = hold_q || overflow_now;
    hold_mid = s2_restart ? 1'b0 : hold_pre;

    // Old record
    if (s2_over) begin
      old_kind = VERDICT_FAIL;
    end else if (s2_end_old) begin
      old_kind = (s2_good_old && s2_ok_old) ? VERDICT_GOOD : VERDICT_FAIL;
    end else begin
      old_kind = s2_restart ? VERDICT_DROP : VERDICT_FAIL;
    end
    // Only a selected device enters error hold. A TARGET of the own ID that
    // reaches a deselected device and fails is dropped without a FAIL marker.
    if (old_kind == VERDICT_FAIL && !cur_selected_q) old_kind = VERDICT_DROP;

    // Record columns leave one column late. The carried column of an aborted
    // record leaves with a failing verdict and is dropped with a dropping one.
    // A CRC column carried ahead of its T in column 0 is dropped, unless it is
    // the S column of the record.
    carry_out = carry_valid_q && !s2_restart &&
        !(s2_end_old && s2_end_old_first && !carry_first_q) &&
        (s2_drop_old ? old_kind == VERDICT_FAIL : s2_frm.valid);

    // A record whose S column never left the carry gets no verdict
    withhold = s2_drop_old && carry_valid_q && carry_first_q && !carry_out;
    old_verdict = cur_write_q && (s2_end_old || s2_drop_old || s2_over) && !withhold;
    abort_fail = old_verdict && s2_drop_old && old_kind == VERDICT_FAIL;
    flush_first = carry_out && carry_first_q && s2_drop_old;

    // Failures outside a record, each only when no earlier one in the word has
    // already put the device into error hold. A lone failure takes the first
    // column of the write, so it and the S column of an aborted record that
    // leaves the carry keep out the new record. An S inside a record that
    // leaves the carry is in column 7, so its record is carried and written.
    loss_lone = s2_loss && selected_mid && !hold_mid && !abort_fail;
    pre_fail = s2_stray[0] && !s2_loss && selected_mid && !hold_mid && !abort_fail;
    pre_append = pre_fail && cur_write_q && s2_end_old;
    pre_lone = pre_fail && !pre_append;
    suppress_new = (flush_first && s2_start_col != COL_IDX_BITS'(WORD_COLS - 1)) ||
        loss_lone || pre_lone;
    new_write = new_record && !suppress_new;
    new_verdict = new_write && s2_end_new;
    new_kind = (s2_good_new && s2_ok_new) ? VERDICT_GOOD : VERDICT_FAIL;
    if (new_kind == VERDICT_FAIL && !selected_mid) new_kind = VERDICT_DROP;
    post_fail = s2_stray[1] && selected_next && !hold_mid && !abort_fail &&
        !(selected_mid && (s2_loss || s2_stray[0]));
    post_append = post_fail && new_verdict;
    lone = loss_lone || pre_lone || (post_fail && !post_append);

    new_slot = new_verdict || lone;
    new_slot_kind = lone ? VERDICT_FAIL : new_kind;

    verdict_next = '0;
    if (old_verdict) begin
      verdict_next.valid[0] = 1'b1;
      verdict_next.kind[0]  = old_kind;
      verdict_next.valid[1] = new_slot;
      verdict_next.kind[1]  = new_slot_kind;
    end else begin
      verdict_next.valid[0] = new_slot;
      verdict_next.kind[0]  = new_slot_kind;
    end

    any_fail = (old_verdict && old_kind == VERDICT_FAIL) ||
        (new_slot && new_slot_kind == VERDICT_FAIL) || pre_append || post_append;
    format_next = 2'(cur_record_q && s2_end_old && s2_good_old && !s2_ok_old) +
        2'(new_record && s2_end_new && s2_good_new && !s2_ok_new);
  end

  // ---------------------------------------------------------------------------
  // Record columns
  // ---------------------------------------------------------------------------
  // Record columns leave one column late, so a CRC column in column 7 can be
  // taken back when its T turns up in column 0 of the next word.
  localparam int unsigned LONE_COL = WORD_COLS - 2;

  mask_t                      base_mask;
  mask_t                      record_mask;
  mask_t                      first_mask;
  cols_t                      record_cols;
  logic    [COL_IDX_BITS-1:0] old_end_col;
  logic    [COL_IDX_BITS-1:0] new_end_col;
  logic    [    COL_BITS-1:0] carry_data;
  rec_wr_t                    rec_wr_next;

  assign old_end_col = s2_frm.eop_col[0];
  assign new_end_col = s2_end_old ? s2_frm.eop_col[1] : s2_frm.eop_col[0];

  always_comb begin
    base_mask = (cur_write_q ? s2_old_body & s2_before_over : '0) | (new_write ? s2_new_body : '0);
    record_mask = base_mask;
    first_mask = new_write ? mask_t'(1 << s2_start_col) : '0;
    for (int c = 0; c < WORD_COLS; c++) begin
      record_cols[c] = s2_frm.word[c].data;
    end
    // The SOP byte of a TARGET record tells the executor whether to answer,
    // because the selection may have moved on by the time it executes.
    if (new_write) begin
      record_cols[s2_start_col][7:0] = new_quiet ? 8'h00 : CHAR_SOP;
    end

    // A FAIL marker behind the record that closes ahead of the framing error
    // takes the column of its CRC, which is the carried one for a T in
    // column 0
    carry_data = carry_data_q;
    if (pre_append && old_end_col == '0) begin
      carry_data = COL_DATA_E;
    end
    if (pre_append && old_end_col != '0) begin
      record_mask[old_end_col-1'b1] = 1'b1;
      record_cols[old_end_col-1'b1] = COL_DATA_E;
    end
    if (post_append) begin
      record_mask[new_end_col-1'b1] = 1'b1;
      record_cols[new_end_col-1'b1] = COL_DATA_E;
    end
    if (lone) begin
      record_mask[LONE_COL] = 1'b1;
      first_mask[LONE_COL]  = 1'b1;
      record_cols[LONE_COL] = COL_DATA_E;
    end

    rec_wr_next = '0;
    rec_wr_next.clear_mark = s2_restart;
    rec_wr_next.col_valid = {
      record_mask[WORD_COLS-2:0], carry_out || (pre_append && old_end_col == '0)
    };
    rec_wr_next.col_first = {first_mask[WORD_COLS-2:0], carry_out && carry_first_q};
    rec_wr_next.data = {record_cols[WORD_COLS-2:0], carry_data};
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      target_id_q    <= '0;
      match_q        <= 1'b0;
      cur_record_q   <= 1'b0;
      cur_write_q    <= 1'b0;
      cur_selected_q <= 1'b0;
      cur_forward_q  <= 1'b0;
      cur_target_q   <= 1'b0;
      cur_config_q   <= 1'b0;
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
        cur_write_q    <= new_write;
        cur_selected_q <= selected_mid;
        cur_forward_q  <= new_forward;
        cur_target_q   <= s2_new_target;
        cur_config_q   <= s2_new_config;
        cur_id_q       <= new_id;
      end else if (s2_over) begin
        cur_record_q <= 1'b0;
        cur_write_q  <= 1'b0;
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
      end else if (s2_restart || s2_drop_old) begin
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
  assign selected   = target_zero_q || match_q;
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
  // The flags kept for the selection match what they stand for
  assert property (target_zero_q == (target_id_q == 16'h0000));
  assert property (cur_zero_q == (cur_id_q == 16'h0000));
  assert property (cur_is_target_q == (cur_id_q == target_id_q));
  assert property (s2_new_is_target == (new_id == target_id_q));
  assert property (s2_new_is_cur == (new_id == cur_id_q));
  assert property (s2_new_zero == (new_id == 16'h0000));
  assert property (s2_new_target == (s2_new_s_col[15:8] == CMD_TARGET));
  assert property (s2_new_config == (s2_new_s_col[15:8] == CMD_CONFIG));
  assert property (s2_done_old == (s2_end_old && s2_good_old && s2_ok_old));
  assert property (s2_done_new == (s2_end_new && s2_good_new && s2_ok_new));

  // A framing error behind the new packet comes only once that packet has
  // closed in the word
  assert property (s2_stray[1] |-> s2_start && s2_end_new);
  // The columns that carry a failure are free, and a lone failure is the only
  // first column of its write
  assert property (lone |-> !base_mask[LONE_COL] && !new_write && !(carry_out && carry_first_q));
  assert property (pre_append && old_end_col != '0 |-> !base_mask[old_end_col-1'b1]);
  assert property (post_append |-> !base_mask[new_end_col-1'b1] && new_end_col >= 3'd2);
  // A selected device fails wherever it loses packet data outside error hold:
  // a break that cuts its record, a loss of alignment, and a framing error
  // outside a packet
  assert property (s2_drop_old && !s2_restart && cur_write_q && cur_selected_q |-> any_fail);
  assert property (s2_loss && selected_mid && !hold_mid |-> any_fail);
  assert property (s2_stray[0] && selected_mid && !hold_mid |-> any_fail);
  assert property (s2_stray[1] && selected_next && !hold_mid |-> any_fail);

  // The RX buffer's view of the record stream: every verdict meets an open
  // record, and a record starts only once the one before it has its verdict
  logic buf_open_q;
  logic buf_has_first;
  logic buf_old_close;
  logic buf_new_close;

  assign buf_has_first = rec_wr_valid && rec_wr.col_first != '0;
  assign buf_old_close = buf_open_q && verdict.valid[0];
  assign buf_new_close = buf_has_first && (buf_open_q ? verdict.valid[1] : verdict.valid[0]);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      buf_open_q <= 1'b0;
    end else begin
      buf_open_q <= (buf_open_q && !buf_old_close) || (buf_has_first && !buf_new_close);
    end
  end

  assert property (verdict.valid[0] |-> buf_open_q || buf_has_first);
  assert property (verdict.valid[1] |-> buf_open_q && buf_has_first);
  assert property (buf_has_first && buf_open_q |-> verdict.valid[0]);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
