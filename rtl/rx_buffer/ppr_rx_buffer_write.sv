// =============================================================================
// ppr_rx_buffer_write.sv : column packing, verdicts and markers
// =============================================================================
module ppr_rx_buffer_write
  import ppr_pkg::*;
#(
    parameter  ppr_cfg_t    CFG         = CFG_BUILD,
    localparam int unsigned BUFFER_COLS = 32'(CFG.rx_buffer_words) * WORD_COLS,
    localparam int unsigned PTR_W       = $clog2(BUFFER_COLS) + 1,
    localparam int unsigned WORD_AW     = $clog2(32'(CFG.rx_buffer_words))
) (
    input  logic                                core_clk,
    input  logic                                core_rst_n,
    input  logic                                rec_wr_valid,
    input  rec_wr_t                             rec_wr,
    input  verdict_t                            verdict,
    input  logic     [PTR_W-1:0]                read_col,
    output logic     [PTR_W-1:0]                write_col,
    output logic     [PTR_W-1:0]                commit_col,
    output logic     [      1:0]                ram_wr_valid,
    output logic     [      1:0][  WORD_AW-1:0] ram_wr_word,
    output logic     [      1:0][WORD_BITS-1:0] ram_wr_data,
    output logic                                overflow,
    output logic                                record_overflow
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  // Markers sit in the column stream as one column each, told apart from an S
  // column by their first byte, and the reader takes record lengths from the
  // headers, so no descriptor store is needed.
  // Data columns always leave two columns free, so the FAIL and CLEAR markers
  // that follow an overflow still fit. A FAIL marker is left out while the last
  // marker written is a FAIL, because the executor already holds from there to
  // the next CLEAR.
  localparam int unsigned RESERVE_COLS = 2;
  localparam int unsigned AHEAD_MAX = RESERVE_COLS + 2;
  localparam int unsigned LIST_COLS = WORD_COLS + 1;
  localparam int unsigned CAT_COLS = 2 * WORD_COLS;
  localparam int unsigned COUNT_W = $clog2(LIST_COLS + 1);
  localparam logic [COL_BITS-1:0] FAIL_MARK_COL = COL_DATA_E;
  localparam logic [COL_BITS-1:0] CLEAR_MARK_COL = {4{CHAR_CLEAR}};

  typedef logic [WORD_COLS-1:0][COL_BITS-1:0] cols_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef count_t [AHEAD_MAX:1] ahead_t;

  // ---------------------------------------------------------------------------
  // Stage 1: split at the S column and compact
  // ---------------------------------------------------------------------------
  logic   [WORD_COLS-1:0] valid_mask;
  logic   [WORD_COLS-1:0] below_first;
  logic                   has_first;
  cols_t                  in_cols;
  cols_t                  packed_cols;
  count_t                 old_count;
  count_t                 new_count;

  assign valid_mask = rec_wr_valid ? rec_wr.col_valid : '0;
  assign has_first  = rec_wr_valid && (rec_wr.col_first != '0);
  assign in_cols    = cols_t'(rec_wr.data);

  always_comb begin
    below_first = '1;
    for (int i = WORD_COLS - 1; i >= 0; i--) begin
      if (rec_wr.col_first[i]) begin
        below_first = WORD_COLS'((1 << i) - 1);
      end
    end
  end

  always_comb begin
    old_count = '0;
    new_count = '0;
    for (int i = 0; i < WORD_COLS; i++) begin
      if (valid_mask[i] && below_first[i]) begin
        old_count = old_count + 1'b1;
      end
      if (valid_mask[i] && !below_first[i]) begin
        new_count = new_count + 1'b1;
      end
    end
  end

  always_comb begin
    count_t position;
    packed_cols = '0;
    position    = '0;
    for (int i = 0; i < WORD_COLS; i++) begin
      if (valid_mask[i]) begin
        packed_cols[position[COL_IDX_BITS-1:0]] = in_cols[i];
        position = position + 1'b1;
      end
    end
  end

  // The old record's space check is read from these flags, one per value of
  // the low bits of the free columns, so it takes a select and no compare.
  localparam int unsigned LOW_VALUES = 1 << COUNT_W;

  logic     [LOW_VALUES-1:0] s1_old_fits;

  logic                      s1_has_first;
  logic                      s1_clear;
  cols_t                     s1_cols;
  count_t                    s1_old_count;
  count_t                    s1_new_count;
  count_t                    s1_both_count;
  ahead_t                    s1_old_ahead;
  ahead_t                    s1_new_ahead;
  ahead_t                    s1_both_ahead;
  verdict_t                  s1_verdict;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s1_has_first  <= 1'b0;
      s1_clear      <= 1'b0;
      s1_cols       <= '0;
      s1_old_count  <= '0;
      s1_new_count  <= '0;
      s1_both_count <= '0;
      for (int k = 1; k <= AHEAD_MAX; k++) begin
        s1_old_ahead[k]  <= count_t'(k);
        s1_new_ahead[k]  <= count_t'(k);
        s1_both_ahead[k] <= count_t'(k);
      end
      s1_verdict  <= '0;
      s1_old_fits <= '1;
    end else begin
      s1_has_first  <= has_first;
      s1_clear      <= rec_wr_valid && rec_wr.clear_mark;
      s1_cols       <= packed_cols;
      s1_old_count  <= old_count;
      s1_new_count  <= new_count;
      s1_both_count <= old_count + new_count;
      for (int k = 1; k <= AHEAD_MAX; k++) begin
        s1_old_ahead[k]  <= old_count + count_t'(k);
        s1_new_ahead[k]  <= new_count + count_t'(k);
        s1_both_ahead[k] <= old_count + new_count + count_t'(k);
      end
      s1_verdict <= verdict;
      for (int free = 0; free < LOW_VALUES; free++) begin
        s1_old_fits[free] <= old_count == '0 || 32'(old_count) + RESERVE_COLS <= free;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 state
  // ---------------------------------------------------------------------------
  logic [PTR_W-1:0] wr_q;
  logic             open_q;
  logic             open_fail_q;
  logic             fail_marked_q;
  logic [PTR_W-1:0] open_start_q;
  logic [PTR_W-1:0] commit_now;

  // Everything before an open record is committed, so the commit point is
  // taken from the state registers and never closes the pointer loop.
  assign commit_now = open_q ? open_start_q : wr_q;

  // ---------------------------------------------------------------------------
  // Verdicts ahead of stage 2
  // ---------------------------------------------------------------------------
  // Whether a record is open follows from the S columns and verdicts alone,
  // never from the space. The open state that stage 2 will hold for the next
  // word is formed here, so the verdicts are sorted onto the old and the new
  // record a cycle early and stage 2 reads them from registers.
  logic     open_ahead;
  logic     old_close_ahead;
  logic     new_close_ahead;
  verdict_e new_kind_ahead;
  logic     s1_old_close;
  verdict_e s1_old_kind;
  logic     s1_new_close;
  verdict_e s1_new_kind;

  assign open_ahead      = (open_q && !s1_old_close) || (s1_has_first && !s1_new_close);
  assign old_close_ahead = open_ahead && verdict.valid[0];
  assign new_close_ahead = has_first && (open_ahead ? verdict.valid[1] : verdict.valid[0]);
  assign new_kind_ahead  = open_ahead ? verdict.kind[1] : verdict.kind[0];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s1_old_close <= 1'b0;
      s1_old_kind  <= VERDICT_GOOD;
      s1_new_close <= 1'b0;
      s1_new_kind  <= VERDICT_GOOD;
    end else begin
      s1_old_close <= old_close_ahead;
      s1_old_kind  <= verdict.kind[0];
      s1_new_close <= new_close_ahead;
      s1_new_kind  <= new_kind_ahead;
    end
  end

  // ---------------------------------------------------------------------------
  // Space
  // ---------------------------------------------------------------------------
  // No request in a cycle exceeds the range of count_t, so the space is kept
  // as its low bits and a flag for anything more, and the checks compare a
  // few bits and take the flag last.
  localparam int unsigned ROOM_MAX = 1 << COUNT_W;

  typedef struct packed {
    logic               big;
    logic [COUNT_W-1:0] low;
  } room_t;

  // The writer may not touch the word that holds the oldest unread column, so
  // the limit is one buffer length past the start of that word. The free
  // columns up to the limit are kept in registers, and the reader moves on by
  // at most one word a cycle, so each update adds a word or nothing. The
  // reader's step is compared against the register of its word, so it is
  // seen one cycle late, which keeps the pointer compare off the space checks
  // and can only make the space look smaller. Whether the free columns reach
  // past the range of a request is kept in a flag of its own, so the space
  // needs no wide compare either.
  logic  [PTR_W-COL_IDX_BITS-1:0] read_word_q;
  logic                           read_advance;
  logic  [             PTR_W-1:0] free_wr_q;
  logic  [             PTR_W-1:0] free_start_q;
  logic                           free_wr_big_q;
  logic                           free_start_big_q;
  room_t                          space_wr;
  room_t                          space_start;

  function automatic room_t room(logic [COUNT_W-1:0] free_low, logic big);
    return '{big: big, low: free_low};
  endfunction

  assign read_advance = read_col[PTR_W-1:COL_IDX_BITS] != read_word_q;
  assign space_wr     = room(free_wr_q[COUNT_W-1:0], free_wr_big_q);
  assign space_start  = room(free_start_q[COUNT_W-1:0], free_start_big_q);

  // ---------------------------------------------------------------------------
  // Verdicts and keep decisions
  // ---------------------------------------------------------------------------
  logic                 old_close;
  verdict_e             old_kind;
  logic                 new_close;
  verdict_e             new_kind;
  logic                 old_keep_try;
  logic                 old_fit;
  logic                 old_overflow;
  logic                 drop_bad;
  logic                 old_bad;
  logic                 keep_old;
  logic                 old_mark_want;
  logic                 new_keep_try;

  // Decisions with the old record dropped in place (0) or kept (1)
  logic     [      1:0] w_clear_fit;
  logic     [      1:0] w_clear;
  logic     [      1:0] w_new_fit;
  logic     [      1:0] w_new_overflow;
  logic     [      1:0] w_new_mark_want;
  logic     [      1:0] w_mark_fit;
  logic     [      1:0] w_new_mark;
  logic     [      1:0] w_marker_lost;
  count_t   [      1:0] w_old_len;
  count_t   [      1:0] w_new_len;
  count_t   [      1:0] w_list_len;

  // Decisions with the old record taken back to its start
  logic                 s_old_mark_fit;
  logic                 s_old_mark;
  logic                 s_clear_fit;
  logic                 s_clear;
  count_t               s_mid_len;
  logic                 s_new_fit;
  logic                 s_new_overflow;
  logic                 s_new_mark_want;
  logic                 s_mark_fit;
  logic                 s_new_mark;
  count_t               s_new_len;
  count_t               s_list_len;
  logic                 s_marker_lost;

  logic                 old_mark;
  logic     [PTR_W-2:0] base;
  logic                 new_overflow;
  logic                 new_mark;
  count_t               old_len;
  count_t               list_len;
  logic                 fail_marked_next;

  function automatic logic fits(count_t cols, room_t space);
    return space.big || cols <= space.low;
  endfunction

  // Column counts with the markers and reserve ahead of them
  count_t [AHEAD_MAX:0] old_sums;
  count_t [AHEAD_MAX:0] new_sums;
  count_t [AHEAD_MAX:0] both_sums;

  assign old_sums  = {s1_old_ahead, s1_old_count};
  assign new_sums  = {s1_new_ahead, s1_new_count};
  assign both_sums = {s1_both_ahead, s1_both_count};

  // A dropped old record leaves no columns, so each of the two outcomes of the
  // old record has its own space and its own fixed columns ahead of the
  // markers. Both are decided at once from space checks of every column count
  // they can need, and the old record picks one. That keeps the chain of
  // dependent checks out of the write pointer loop.
  always_comb begin
    old_close = s1_old_close;
    old_kind = s1_old_kind;
    new_close = s1_new_close;
    new_kind = s1_new_kind;

    // Old record
    old_keep_try = open_q && !open_fail_q && !(old_close && old_kind != VERDICT_GOOD);
    old_fit = free_wr_big_q || s1_old_fits[free_wr_q[COUNT_W-1:0]];
    keep_old = old_keep_try && old_fit;
    old_overflow = old_keep_try && !old_fit;
    drop_bad = old_close && (old_kind != VERDICT_GOOD || open_fail_q || old_keep_try);
    old_bad = !keep_old && drop_bad;
    old_mark_want = old_kind != VERDICT_DROP && !fail_marked_q;
    new_keep_try = s1_has_first && !(new_close && new_kind != VERDICT_GOOD);

    // Old record kept or dropped in place, no FAIL marker ahead of the CLEAR
    for (int kept = 0; kept < 2; kept++) begin
      w_old_len[kept] = kept != 0 ? s1_old_count : '0;
      w_clear_fit[kept] = kept != 0 ? fits(old_sums[1], space_wr) : fits(count_t'(1), space_wr);
      w_clear[kept] = s1_clear && w_clear_fit[kept];
      if (kept != 0) begin
        w_new_fit[kept] = w_clear[kept] ? fits(both_sums[RESERVE_COLS+1], space_wr) :
            fits(both_sums[RESERVE_COLS], space_wr);
        w_mark_fit[kept] = w_clear[kept] ? fits(old_sums[2], space_wr) :
            fits(old_sums[1], space_wr);
      end else begin
        w_new_fit[kept] = w_clear[kept] ? fits(new_sums[RESERVE_COLS+1], space_wr) :
            fits(new_sums[RESERVE_COLS], space_wr);
        w_mark_fit[kept] = w_clear[kept] ? fits(count_t'(2), space_wr) :
            fits(count_t'(1), space_wr);
      end
      w_new_overflow[kept] = new_keep_try && !w_new_fit[kept];
      w_new_len[kept] = (new_keep_try && w_new_fit[kept]) ? s1_new_count : '0;
      w_new_mark_want[kept] = new_close && (new_kind != VERDICT_GOOD || w_new_overflow[kept]) &&
          new_kind != VERDICT_DROP && (w_clear[kept] || !fail_marked_q);
      w_new_mark[kept] = w_new_mark_want[kept] && w_mark_fit[kept];
      w_list_len[kept] = w_old_len[kept] + count_t'(w_clear[kept]) + w_new_len[kept] +
          count_t'(w_new_mark[kept]);
      w_marker_lost[kept] = (s1_clear && !w_clear_fit[kept]) ||
          (w_new_mark_want[kept] && !w_mark_fit[kept]);
    end

    // Old record taken back, from the space at its start
    s_old_mark_fit = fits(count_t'(1), space_start);
    s_old_mark = old_mark_want && s_old_mark_fit;
    s_clear_fit = old_mark_want ? fits(count_t'(2), space_start) : fits(count_t'(1), space_start);
    s_clear = s1_clear && s_clear_fit;
    s_mid_len = count_t'(s_old_mark) + count_t'(s_clear);
    unique case ({
      s_old_mark, s_clear
    })
      2'b00:   s_new_fit = fits(new_sums[RESERVE_COLS], space_start);
      2'b11:   s_new_fit = fits(new_sums[RESERVE_COLS+2], space_start);
      default: s_new_fit = fits(new_sums[RESERVE_COLS+1], space_start);
    endcase
    s_new_overflow = new_keep_try && !s_new_fit;
    s_new_len = (new_keep_try && s_new_fit) ? s1_new_count : '0;
    s_new_mark_want = new_close && (new_kind != VERDICT_GOOD || s_new_overflow) &&
        new_kind != VERDICT_DROP && (s_clear || !(fail_marked_q || s_old_mark));
    unique case ({
      s_old_mark, s_clear
    })
      2'b00:   s_mark_fit = fits(count_t'(1), space_start);
      2'b11:   s_mark_fit = fits(count_t'(3), space_start);
      default: s_mark_fit = fits(count_t'(2), space_start);
    endcase
    s_new_mark = s_new_mark_want && s_mark_fit;
    s_list_len = s_mid_len + s_new_len + count_t'(s_new_mark);
    s_marker_lost = (old_mark_want && !s_old_mark_fit) || (s1_clear && !s_clear_fit) ||
        (s_new_mark_want && !s_mark_fit);

    base = old_bad ? open_start_q[PTR_W-2:0] : wr_q[PTR_W-2:0];
  end

  // ---------------------------------------------------------------------------
  // Word positions
  // ---------------------------------------------------------------------------
  // The column counts of a cycle come late, so they are added to the low bits
  // alone and pick one of two upper parts formed ahead from the registers. Both
  // outcomes of the old record are added up, and the old record picks one.
  localparam int unsigned UPPER_W = PTR_W - COUNT_W;

  typedef logic [UPPER_W-1:0] upper_t;

  function automatic logic [PTR_W-1:0] add_count(logic [PTR_W-1:0] ptr, upper_t ptr_up,
                                                 count_t count);
    logic [COUNT_W:0] low;
    low = {1'b0, ptr[COUNT_W-1:0]} + {1'b0, count};
    return {low[COUNT_W] ? ptr_up : ptr[PTR_W-1:COUNT_W], low[COUNT_W-1:0]};
  endfunction

  // The free columns move by the reader's step less the columns taken, which
  // changes their upper part by at most one. The three upper parts and their
  // flags are formed from the registers, and the low bits pick one.
  localparam int unsigned STEP_W = COUNT_W + 2;

  typedef struct packed {
    upper_t inc;
    upper_t same;
    upper_t dec;
    logic   inc_big;
    logic   same_big;
    logic   dec_big;
  } uppers_t;

  typedef struct packed {
    logic             big;
    logic [PTR_W-1:0] free;
  } taken_t;

  function automatic uppers_t uppers(upper_t upper);
    uppers_t result;
    result.inc      = upper + 1'b1;
    result.same     = upper;
    result.dec      = upper - 1'b1;
    result.inc_big  = upper != '1;
    result.same_big = upper != '0;
    result.dec_big  = upper != upper_t'(1);
    return result;
  endfunction

  function automatic taken_t settle(logic [STEP_W-1:0] low, uppers_t upper);
    taken_t result;
    if (low[STEP_W-1]) begin
      result.big  = upper.dec_big;
      result.free = {upper.dec, low[COUNT_W-1:0]};
    end else if (low[COUNT_W]) begin
      result.big  = upper.inc_big;
      result.free = {upper.inc, low[COUNT_W-1:0]};
    end else begin
      result.big  = upper.same_big;
      result.free = {upper.same, low[COUNT_W-1:0]};
    end
    return result;
  endfunction

  function automatic taken_t take(logic [COUNT_W-1:0] free_low, uppers_t upper, logic advance,
                                  count_t count);
    return settle(STEP_W'(free_low) + (advance ? STEP_W'(WORD_COLS) : '0) - STEP_W'(count), upper);
  endfunction

  localparam int unsigned END_W = COL_IDX_BITS + 2;

  logic   [COL_IDX_BITS-1:0] base_offset;
  upper_t                    wr_up;
  upper_t                    open_up;
  logic                      low_full;
  logic                      high_full;
  logic   [       PTR_W-1:0] wr_next;
  logic   [       PTR_W-1:0] new_start;
  logic                      new_start_high;

  assign base_offset = base[COL_IDX_BITS-1:0];
  assign wr_up       = wr_q[PTR_W-1:COUNT_W] + 1'b1;
  assign open_up     = open_start_q[PTR_W-1:COUNT_W] + 1'b1;

  // ---------------------------------------------------------------------------
  // Record state and commit point
  // ---------------------------------------------------------------------------
  logic             open_next;
  logic             open_fail_next;
  logic [PTR_W-1:0] open_start_next;

  always_comb begin
    open_next       = open_ahead;
    open_fail_next  = open_fail_q || old_overflow;
    open_start_next = open_start_q;
    if (s1_has_first && !new_close) begin
      open_fail_next  = new_overflow;
      open_start_next = new_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 registers
  // ---------------------------------------------------------------------------
  uppers_t free_wr_uppers;
  uppers_t free_start_uppers;
  taken_t  free_wr_next;
  taken_t  free_start_next;

  assign free_wr_uppers    = uppers(free_wr_q[PTR_W-1:COUNT_W]);
  assign free_start_uppers = uppers(free_start_q[PTR_W-1:COUNT_W]);

  // ---------------------------------------------------------------------------
  // Write pointer and free columns by outcome
  // ---------------------------------------------------------------------------
  // The list length is a sum of late decisions, so the low bits of the write
  // pointer and of the free columns are formed ahead for every length that
  // the registers allow. Each outcome of the old record and of the markers
  // ahead of the new record decides the new record and its marker by its own
  // space check, and picks one of them. The old record then picks one
  // outcome, and the low bits pick the upper part last. Only the low bits are
  // picked, which keeps the load on the late selects small.
  localparam int unsigned MARKS_MAX = 3;

  typedef count_t [MARKS_MAX:0] lens_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [COUNT_W:0] sum_t;

  lens_t [1:0][        1:0]              list_lens;
  step_t [1:0][        1:0][MARKS_MAX:0] kept_free_options;
  sum_t  [1:0][        1:0][MARKS_MAX:0] kept_wr_options;
  step_t [1:0][MARKS_MAX:0]              back_free_options;
  sum_t  [1:0][MARKS_MAX:0]              back_wr_options;
  step_t [1:0][        1:0]              kept_free_picks;
  sum_t  [1:0][        1:0]              kept_wr_picks;
  step_t [1:0][        1:0]              back_free_picks;
  sum_t  [1:0][        1:0]              back_wr_picks;

  function automatic step_t less(step_t free_low, count_t count);
    return free_low - STEP_W'(count);
  endfunction

  function automatic sum_t more(logic [COUNT_W-1:0] ptr_low, count_t count);
    return {1'b0, ptr_low} + {1'b0, count};
  endfunction

  function automatic logic [PTR_W-1:0] place(upper_t ptr_upper, upper_t ptr_up, sum_t low);
    return {low[COUNT_W] ? ptr_up : ptr_upper, low[COUNT_W-1:0]};
  endfunction

  // The reader's step adds a word to the low bits ahead of the options
  step_t free_wr_low;
  step_t free_start_low;

  assign free_wr_low = STEP_W'(free_wr_q[COUNT_W-1:0]) + (read_advance ? STEP_W'(WORD_COLS) : '0);
  assign free_start_low = STEP_W'(free_start_q[COUNT_W-1:0]) +
      (read_advance ? STEP_W'(WORD_COLS) : '0);

  // Lengths by old record kept and new record kept, and markers
  always_comb begin
    for (int marks = 0; marks <= MARKS_MAX; marks++) begin
      list_lens[0][0][marks] = count_t'(marks);
      list_lens[0][1][marks] = new_sums[marks];
      list_lens[1][0][marks] = old_sums[marks];
      list_lens[1][1][marks] = both_sums[marks];
    end
  end

  always_comb begin
    for (int old_kept = 0; old_kept < 2; old_kept++) begin
      for (int new_kept = 0; new_kept < 2; new_kept++) begin
        for (int marks = 0; marks <= MARKS_MAX; marks++) begin
          kept_free_options[old_kept][new_kept][marks] =
              less(free_wr_low, list_lens[old_kept][new_kept][marks]);
          kept_wr_options[old_kept][new_kept][marks] =
              more(wr_q[COUNT_W-1:0], list_lens[old_kept][new_kept][marks]);
        end
      end
    end
    for (int new_kept = 0; new_kept < 2; new_kept++) begin
      for (int marks = 0; marks <= MARKS_MAX; marks++) begin
        back_free_options[new_kept][marks] = less(free_start_low, list_lens[0][new_kept][marks]);
        back_wr_options[new_kept][marks] =
            more(open_start_q[COUNT_W-1:0], list_lens[0][new_kept][marks]);
      end
    end
  end

  // Old record kept, with or without the CLEAR marker
  always_comb begin
    for (int old_kept = 0; old_kept < 2; old_kept++) begin
      for (int clear = 0; clear < 2; clear++) begin
        logic fit;
        logic kept;
        logic mark;
        fit = fits(old_kept != 0 ? both_sums[RESERVE_COLS+clear] : new_sums[RESERVE_COLS+clear],
                   space_wr);
        kept = new_keep_try && fit;
        mark = new_close && (new_kind != VERDICT_GOOD || (new_keep_try && !fit)) &&
            new_kind != VERDICT_DROP && (clear != 0 || !fail_marked_q) &&
            fits(old_kept != 0 ? old_sums[1+clear] : count_t'(1 + clear), space_wr);
        kept_free_picks[old_kept][clear] = kept_free_options[old_kept][kept][clear+32'(mark)];
        kept_wr_picks[old_kept][clear] = kept_wr_options[old_kept][kept][clear+32'(mark)];
      end
    end
  end

  // Old record taken back, with or without its FAIL marker and the CLEAR marker
  always_comb begin
    for (int marked = 0; marked < 2; marked++) begin
      for (int clear = 0; clear < 2; clear++) begin
        logic fit;
        logic kept;
        logic mark;
        fit = fits(new_sums[RESERVE_COLS+marked+clear], space_start);
        kept = new_keep_try && fit;
        mark = new_close && (new_kind != VERDICT_GOOD || (new_keep_try && !fit)) &&
            new_kind != VERDICT_DROP && (clear != 0 || !(fail_marked_q || marked != 0)) &&
            fits(count_t'(1 + marked + clear), space_start);
        back_free_picks[marked][clear] = back_free_options[kept][marked+clear+32'(mark)];
        back_wr_picks[marked][clear] = back_wr_options[kept][marked+clear+32'(mark)];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outcomes of the old record
  // ---------------------------------------------------------------------------
  // The space check of the old record comes last and drives every register of
  // the stage, so the results of a kept, a dropped and a taken-back old record
  // are formed in full, and the check picks one with a single select.
  logic [1:0] overflow_pending_q;

  typedef struct packed {
    logic                    old_mark;
    logic                    new_overflow;
    logic                    new_mark;
    logic                    fail_marked;
    logic                    lost;
    logic                    pulse;
    logic [1:0]              pending;
    count_t                  old_len;
    count_t                  mid_len;
    count_t                  new_len;
    count_t                  list_len;
    count_t                  old_mid_len;
    count_t                  kept_len;
    logic [COL_IDX_BITS-1:0] new_shift;
    logic                    low_full;
    logic                    high_full;
    logic                    new_start_high;
    logic [PTR_W-1:0]        wr_next;
    logic [PTR_W-1:0]        new_start;
    taken_t                  free_wr_next;
    taken_t                  free_start_next;
  } outcome_t;

  function automatic outcome_t finish(outcome_t partial, logic [COL_IDX_BITS-1:0] start_low,
                                      logic old_over, logic lost, count_t old_cols,
                                      logic [1:0] pending_q);
    outcome_t             result;
    logic     [END_W-1:0] cat_end;
    logic     [      1:0] events;
    result                = partial;
    result.old_mid_len    = partial.old_len + partial.mid_len;
    result.kept_len       = partial.old_len + partial.mid_len + partial.new_len;
    result.list_len       = result.kept_len + count_t'(partial.new_mark);
    result.new_shift      = COL_IDX_BITS'(old_cols - partial.old_len - partial.mid_len);
    cat_end               = END_W'(start_low) + END_W'(result.list_len);
    result.low_full       = cat_end >= END_W'(WORD_COLS);
    result.high_full      = cat_end >= END_W'(CAT_COLS);
    result.new_start_high = 32'(start_low) + 32'(result.old_mid_len) >= WORD_COLS;
    events                = 2'(old_over) + 2'(partial.new_overflow) + 2'(lost);
    result.lost           = events != '0;
    result.pulse          = pending_q + events != '0;
    result.pending        = result.pulse ? pending_q + events - 1'b1 : pending_q;
    return result;
  endfunction

  outcome_t [1:0] w_outcomes;
  outcome_t       s_outcome;
  outcome_t       drop_outcome;
  outcome_t       outcome;

  always_comb begin
    for (int kept = 0; kept < 2; kept++) begin
      outcome_t partial;
      partial = '0;
      partial.new_overflow = w_new_overflow[kept];
      partial.new_mark = w_new_mark[kept];
      partial.fail_marked = (w_clear[kept] ? 1'b0 : fail_marked_q) || w_new_mark[kept];
      partial.old_len = w_old_len[kept];
      partial.mid_len = count_t'(w_clear[kept]);
      partial.new_len = w_new_len[kept];
      partial.wr_next = place(wr_q[PTR_W-1:COUNT_W], wr_up, kept_wr_picks[kept][w_clear[kept]]);
      partial.new_start =
          place(wr_q[PTR_W-1:COUNT_W], wr_up, kept_wr_options[kept][0][w_clear[kept]]);
      partial.free_wr_next = settle(kept_free_picks[kept][w_clear[kept]], free_wr_uppers);
      partial.free_start_next = settle(kept_free_options[kept][0][w_clear[kept]], free_wr_uppers);
      w_outcomes[kept] = finish(
        partial,
        wr_q[COL_IDX_BITS-1:0],
        kept == 0 && old_keep_try,
        w_marker_lost[kept],
        s1_old_count,
        overflow_pending_q
      );
    end
  end

  always_comb begin
    outcome_t partial;
    partial = '0;
    partial.old_mark = s_old_mark;
    partial.new_overflow = s_new_overflow;
    partial.new_mark = s_new_mark;
    partial.fail_marked = (s_clear ? 1'b0 : (fail_marked_q || s_old_mark)) || s_new_mark;
    partial.mid_len = s_mid_len;
    partial.new_len = s_new_len;
    partial.wr_next =
        place(open_start_q[PTR_W-1:COUNT_W], open_up, back_wr_picks[s_old_mark][s_clear]);
    partial.new_start =
        place(open_start_q[PTR_W-1:COUNT_W], open_up, back_wr_options[0][s_mid_len[1:0]]);
    partial.free_wr_next = settle(back_free_picks[s_old_mark][s_clear], free_start_uppers);
    partial.free_start_next = settle(back_free_options[0][s_mid_len[1:0]], free_start_uppers);
    s_outcome = finish(
      partial,
      open_start_q[COL_IDX_BITS-1:0],
      old_keep_try,
      s_marker_lost,
      s1_old_count,
      overflow_pending_q
    );
  end

  assign drop_outcome = drop_bad ? s_outcome : w_outcomes[0];
  assign outcome = keep_old ? w_outcomes[1] : drop_outcome;

  assign old_mark = outcome.old_mark;
  assign new_overflow = outcome.new_overflow;
  assign new_mark = outcome.new_mark;
  assign fail_marked_next = outcome.fail_marked;
  assign old_len = outcome.old_len;
  assign list_len = outcome.list_len;
  assign low_full = outcome.low_full;
  assign high_full = outcome.high_full;
  assign new_start_high = outcome.new_start_high;
  assign wr_next = outcome.wr_next;
  assign new_start = outcome.new_start;
  assign free_wr_next = outcome.free_wr_next;
  assign free_start_next = (s1_has_first && !new_close) ? outcome.free_start_next : settle(
      back_free_options[0][0], free_start_uppers
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_q               <= '0;
      read_word_q        <= '0;
      free_wr_q          <= PTR_W'(BUFFER_COLS);
      free_start_q       <= PTR_W'(BUFFER_COLS);
      free_wr_big_q      <= BUFFER_COLS >= ROOM_MAX;
      free_start_big_q   <= BUFFER_COLS >= ROOM_MAX;
      open_q             <= 1'b0;
      open_fail_q        <= 1'b0;
      fail_marked_q      <= 1'b0;
      open_start_q       <= '0;
      overflow_pending_q <= '0;
      overflow           <= 1'b0;
      record_overflow    <= 1'b0;
    end else begin
      wr_q               <= wr_next;
      read_word_q        <= read_col[PTR_W-1:COL_IDX_BITS];
      free_wr_q          <= free_wr_next.free;
      free_start_q       <= free_start_next.free;
      free_wr_big_q      <= free_wr_next.big;
      free_start_big_q   <= free_start_next.big;
      open_q             <= open_next;
      open_fail_q        <= open_fail_next;
      fail_marked_q      <= fail_marked_next;
      open_start_q       <= open_start_next;

      // Dropped columns, two cycles after their record write
      record_overflow    <= outcome.lost;

      // Overflow pulses, one per failed record
      overflow           <= outcome.pulse;
      overflow_pending_q <= outcome.pending;
    end
  end

  // The column list and word assembly run one cycle behind the record state,
  // which keeps the space checks and the column steering in separate cycles.
  // Both pointers leave with the words that they cover. The list lengths and
  // the shift of the new record's columns are summed here, so the steering
  // starts from registers.
  logic                      s2_old_bad;
  logic                      s2_has_first;
  logic                      s2_old_mark;
  logic                      s2_new_mark;
  logic                      s2_low_full;
  logic                      s2_high_full;
  logic                      s2_new_start_high;
  logic   [COL_IDX_BITS-1:0] s2_base_offset;
  logic   [     WORD_AW-1:0] s2_base_word;
  logic   [COL_IDX_BITS-1:0] s2_new_shift;
  count_t                    s2_old_len;
  count_t                    s2_old_mid_len;
  count_t                    s2_kept_len;
  cols_t                     s2_cols;
  logic   [       PTR_W-1:0] write_col_q;
  logic   [       PTR_W-1:0] commit_col_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s2_old_bad        <= 1'b0;
      s2_has_first      <= 1'b0;
      s2_old_mark       <= 1'b0;
      s2_new_mark       <= 1'b0;
      s2_low_full       <= 1'b0;
      s2_high_full      <= 1'b0;
      s2_new_start_high <= 1'b0;
      s2_base_offset    <= '0;
      s2_base_word      <= '0;
      s2_new_shift      <= '0;
      s2_old_len        <= '0;
      s2_old_mid_len    <= '0;
      s2_kept_len       <= '0;
      s2_cols           <= '0;
      write_col_q       <= '0;
      commit_col_q      <= '0;
    end else begin
      s2_old_bad        <= old_bad;
      s2_has_first      <= s1_has_first;
      s2_old_mark       <= old_mark;
      s2_new_mark       <= new_mark;
      s2_low_full       <= low_full;
      s2_high_full      <= high_full;
      s2_new_start_high <= new_start_high;
      s2_base_offset    <= base_offset;
      s2_base_word      <= base[PTR_W-2:COL_IDX_BITS];
      s2_new_shift      <= outcome.new_shift;
      s2_old_len        <= old_len;
      s2_old_mid_len    <= outcome.old_mid_len;
      s2_kept_len       <= outcome.kept_len;
      s2_cols           <= s1_cols;
      write_col_q       <= wr_q;
      commit_col_q      <= commit_now;
    end
  end

  assign write_col  = write_col_q;
  assign commit_col = commit_col_q;

  // ---------------------------------------------------------------------------
  // Stage 3: column list
  // ---------------------------------------------------------------------------
  logic   [LIST_COLS-1:0][COL_BITS-1:0] list_cols;
  count_t                               old_mid_len;
  count_t                               kept_len;

  assign old_mid_len = s2_old_mid_len;
  assign kept_len    = s2_kept_len;

  always_comb begin
    for (int j = 0; j < LIST_COLS; j++) begin
      logic [COL_IDX_BITS-1:0] new_index;
      new_index    = COL_IDX_BITS'(j) + s2_new_shift;
      list_cols[j] = '0;
      if (count_t'(j) < s2_old_len) begin
        list_cols[j] = s2_cols[j%WORD_COLS];
      end else if (count_t'(j) < old_mid_len) begin
        list_cols[j] = (count_t'(j) == s2_old_len && s2_old_mark) ? FAIL_MARK_COL : CLEAR_MARK_COL;
      end else if (count_t'(j) < kept_len) begin
        list_cols[j] = s2_cols[new_index];
      end else if (s2_new_mark) begin
        list_cols[j] = FAIL_MARK_COL;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Append to the assembly word
  // ---------------------------------------------------------------------------
  cols_t                              assembly_q;
  cols_t                              snapshot_q;
  cols_t                              base_cols;
  logic  [CAT_COLS-1:0][COL_BITS-1:0] cat_cols;
  cols_t                              low_word;
  cols_t                              high_word;

  assign base_cols = s2_old_bad ? snapshot_q : assembly_q;

  always_comb begin
    cat_cols = '0;
    for (int offset = 0; offset < WORD_COLS; offset++) begin
      if (s2_base_offset == COL_IDX_BITS'(offset)) begin
        for (int p = 0; p < CAT_COLS; p++) begin
          if (p < offset) begin
            cat_cols[p] = base_cols[p%WORD_COLS];
          end else if (p - offset < LIST_COLS) begin
            cat_cols[p] = list_cols[p-offset];
          end
        end
      end
    end
  end

  assign low_word  = cat_cols[WORD_COLS-1:0];
  assign high_word = cat_cols[CAT_COLS-1:WORD_COLS];

  // The word that holds a committed tail is written at once, so the reader can
  // reach it, and written again when the next record fills it. The pointers of
  // stage 2 are read from their registers here, which keeps the compare out of
  // the pointer loop.
  logic partial_write;

  assign partial_write = commit_now != commit_col_q &&
      commit_now[COL_IDX_BITS-1:0] != '0 &&
      commit_now[PTR_W-1:COL_IDX_BITS] == wr_q[PTR_W-1:COL_IDX_BITS];

  // ---------------------------------------------------------------------------
  // Stage 3 registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      assembly_q   <= '0;
      snapshot_q   <= '0;
      ram_wr_valid <= '0;
      ram_wr_word  <= '0;
      ram_wr_data  <= '0;
    end else begin
      assembly_q <= s2_low_full ? high_word : low_word;
      if (s2_has_first) begin
        snapshot_q <= s2_new_start_high ? high_word : low_word;
      end

      // Word writes
      ram_wr_valid[0] <= s2_low_full || partial_write;
      ram_wr_valid[1] <= s2_high_full || (partial_write && s2_low_full);
      ram_wr_word[0]  <= s2_base_word;
      ram_wr_word[1]  <= s2_base_word + 1'b1;
      ram_wr_data[0]  <= low_word;
      ram_wr_data[1]  <= high_word;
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

  // At most one S column per word, and it is a valid column
  assert property (rec_wr_valid |-> $onehot0(rec_wr.col_first));
  assert property (rec_wr_valid |-> (rec_wr.col_first & ~rec_wr.col_valid) == '0);
  // A verdict always has an open record to go to
  assert property (s1_verdict.valid[1] |-> s1_verdict.valid[0]);
  assert property (s1_verdict.valid[0] |-> open_q || s1_has_first);
  assert property (s1_verdict.valid[1] |-> open_q && s1_has_first);
  // A CLEAR ends the open record first
  assert property (s1_clear && open_q |-> old_close && old_kind == VERDICT_DROP);
  // No more than two words are touched in a cycle
  assert property (32'(base_offset) + 32'(list_len) <= CAT_COLS);
  // The kept free columns match the limit of the reader
  logic [PTR_W-1:0] limit_col;

  assign limit_col = {read_word_q, COL_IDX_BITS'(0)} + PTR_W'(BUFFER_COLS);

  assert property (read_col[PTR_W-1:COL_IDX_BITS] == read_word_q ||
      read_col[PTR_W-1:COL_IDX_BITS] == read_word_q + 1'b1);
  assert property (free_wr_q == PTR_W'(limit_col - wr_q));
  assert property (free_start_q == PTR_W'(limit_col - open_start_q));
  assert property (free_wr_big_q == (free_wr_q[PTR_W-1:COUNT_W] != '0));
  assert property (free_start_big_q == (free_start_q[PTR_W-1:COUNT_W] != '0));
  // The outcomes formed ahead match the list lengths
  assert property (s_mid_len <= count_t'(2));
  assert property (new_start == (old_bad ? add_count(
      open_start_q, open_up, s_mid_len
  ) : add_count(
      wr_q, wr_up, w_old_len[keep_old] + count_t'(w_clear[keep_old])
  )));
  assert property (free_start_next == ((s1_has_first && !new_close) ? (old_bad ? take(
      free_start_q[COUNT_W-1:0], free_start_uppers, read_advance, s_mid_len
  ) : take(
      free_wr_q[COUNT_W-1:0],
      free_wr_uppers,
      read_advance,
      w_old_len[keep_old] + count_t'(w_clear[keep_old])
  )) : take(
      free_start_q[COUNT_W-1:0], free_start_uppers, read_advance, '0
  )));
  assert property (wr_next == (old_bad ? add_count(
      open_start_q, open_up, s_list_len
  ) : add_count(
      wr_q, wr_up, w_list_len[keep_old]
  )));
  assert property (free_wr_next == (old_bad ? take(
      free_start_q[COUNT_W-1:0], free_start_uppers, read_advance, s_list_len
  ) : take(
      free_wr_q[COUNT_W-1:0], free_wr_uppers, read_advance, w_list_len[keep_old]
  )));
  // The old record's outcome picked by its space check
  assert property (old_overflow == (old_keep_try && s1_old_count != '0 && !fits(
      old_sums[RESERVE_COLS], space_wr
  )));
  assert property (keep_old == (old_keep_try && !old_overflow));
  assert property (s1_old_fits[free_wr_q[COUNT_W-1:0]] ==
      (s1_old_count == '0 || old_sums[RESERVE_COLS] <= free_wr_q[COUNT_W-1:0]));
  assert property (old_bad ==
      (old_close && (old_kind != VERDICT_GOOD || open_fail_q || old_overflow)));
  assert property (!keep_old |-> drop_bad == old_bad);
  assert property (list_len == (old_bad ? s_list_len : w_list_len[keep_old]));
  assert property (outcome.old_mid_len == old_len + outcome.mid_len);
  assert property (outcome.kept_len == outcome.old_mid_len + outcome.new_len);
  assert property (outcome.list_len == outcome.kept_len + count_t'(new_mark));
  // The verdicts sorted ahead match the open state they meet
  assert property (s1_old_close == (open_q && s1_verdict.valid[0]));
  assert property (s1_new_close ==
      (s1_has_first && (open_q ? s1_verdict.valid[1] : s1_verdict.valid[0])));
  assert property (s1_new_kind == (open_q ? s1_verdict.kind[1] : s1_verdict.kind[0]));
  // The writer never passes the oldest unread column
  assert property (PTR_W'(wr_q - read_col) <= PTR_W'(BUFFER_COLS));
  assert property (PTR_W'(commit_now - read_col) <= PTR_W'(wr_q - read_col));
  assert property (overflow_pending_q != 2'b11);
  // A new record starts only once the open one has its verdict
  assert property (s1_has_first && open_q |-> old_close);
  // A failed record was never committed
  assert property (old_bad |-> PTR_W'(commit_col_q - read_col) <= PTR_W'(open_start_q - read_col));
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
