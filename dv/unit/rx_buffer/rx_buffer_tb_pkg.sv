// =============================================================================
// rx_buffer_tb_pkg.sv : RX buffer stimulus, link model and scoreboard
// =============================================================================
package rx_buffer_tb_pkg;
  import ppr_pkg::*;

  localparam int unsigned START_SPACING = 8;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef logic [COL_BITS-1:0] col_q_t[$];

  function automatic logic [31:0] s_col(logic [7:0] code, logic [7:0] byte2, logic [7:0] byte3);
    return {byte3, byte2, code, CHAR_SOP};
  endfunction

  function automatic logic [31:0] be32(logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // One-column command
  function automatic col_q_t make_short(logic [7:0] code);
    col_q_t cols;
    cols.push_back(s_col(code, 8'($urandom), 8'($urandom)));
    return cols;
  endfunction

  // CH-SELECT with N entries, padded to whole columns
  function automatic col_q_t make_chselect(int unsigned entries);
    col_q_t cols;
    cols.push_back(s_col(CMD_CHSELECT, 8'h00, 8'(1 + $urandom_range(0, 31))));
    cols.push_back({16'($urandom), entries[7:0], entries[15:8]});
    for (int unsigned c = 0; c < entries / 2; c++) begin
      cols.push_back($urandom);
    end
    return cols;
  endfunction

  // SCAN with the given number of payload frames
  function automatic col_q_t make_scan(int unsigned frames);
    col_q_t cols;
    cols.push_back(s_col(CMD_SCAN, 8'($urandom_range(1, 32)), 8'h02));
    cols.push_back(be32(frames));
    cols.push_back(be32(32'($urandom_range(1, 4096))));
    for (int unsigned c = 0; c < frames; c++) begin
      cols.push_back($urandom);
    end
    return cols;
  endfunction

  function automatic col_q_t make_random(int unsigned max_frames);
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return make_short(CMD_CONFIG + 8'($urandom_range(0, 2)));
      3, 4:    return make_chselect($urandom_range(1, 32));
      default: return make_scan($urandom_range(0, max_frames));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Expected output
  // ---------------------------------------------------------------------------
  typedef struct {
    rec_kind_e            kind;
    bit                   first;
    bit                   last;
    int unsigned          cols;
    logic [WORD_BITS-1:0] data;
    int unsigned          entry;
  } exp_beat_t;

  // One record or marker, as it should leave the buffer
  typedef struct {
    rec_kind_e   kind;
    int unsigned buffer_cols;
    longint      link_start;
  } exp_entry_t;

  // ---------------------------------------------------------------------------
  // Link model
  // ---------------------------------------------------------------------------
  // Builds the ingress output word by word: record columns of acted-on
  // packets, verdicts in the word of their T column, and CLEAR marks.
  typedef struct {
    logic     valid;
    rec_wr_t  wr;
    verdict_t verdict;
    int       pending_delta;
    bit       opens;
    bit       closes;
  } word_stim_t;

  class rxb_link;
    word_stim_t  words       [$];
    exp_beat_t   beats       [$];
    exp_entry_t  entries     [$];
    longint      pos;
    longint      last_start;
    word_stim_t  cur;
    int unsigned cur_cols;
    int unsigned entry_count;
    int unsigned two_ends;
    int unsigned open_cols;
    bit          fail_marked;

    function new();
      pos         = 0;
      last_start  = -1000;
      entry_count = 0;
      two_ends    = 0;
      open_cols   = 0;
      fail_marked = 0;
      clear_word();
    endfunction

    function void clear_word();
      cur      = '{valid: 1'b0, wr: '0, verdict: '0, pending_delta: 0, opens: 1'b0, closes: 1'b0};
      cur_cols = 0;
    endfunction

    function void flush_word();
      cur.valid = cur.wr.col_valid != '0 || cur.wr.clear_mark;
      if (cur.verdict.valid[1]) two_ends++;
      words.push_back(cur);
      clear_word();
    endfunction

    // One link column; a word leaves when it holds eight
    function void put_col(logic [31:0] data, bit record, bit first);
      int unsigned c = cur_cols;
      cur.wr.data[c*COL_BITS+:COL_BITS] = data;
      if (record) begin
        cur.wr.col_valid[c] = 1'b1;
        cur.pending_delta++;
        open_cols++;
      end
      if (first) begin
        cur.wr.col_first[c] = 1'b1;
        cur.opens           = 1'b1;
      end
      cur_cols++;
      pos++;
      if (cur_cols == WORD_COLS) flush_word();
    endfunction

    function void put_fill(int unsigned count);
      for (int unsigned i = 0; i < count; i++) put_col(COL_DATA_P, 1'b0, 1'b0);
    endfunction

    function void add_verdict(verdict_e kind);
      int unsigned slot = cur.verdict.valid[0] ? 1 : 0;
      cur.verdict.valid[slot] = 1'b1;
      cur.verdict.kind[slot]  = kind;
      cur.closes              = 1'b1;
      if (kind == VERDICT_FAIL) cur.pending_delta += (fail_marked ? 0 : 1) - int'(open_cols);
      if (kind == VERDICT_DROP) cur.pending_delta -= int'(open_cols);
      open_cols = 0;
    endfunction

    // Every recorded packet and marker takes an entry, also those that leave
    // nothing at the output, so the level check sees their space
    function void add_entry(rec_kind_e kind, int unsigned buffer_cols, longint link_start);
      entries.push_back('{kind: kind, buffer_cols: buffer_cols, link_start: link_start});
      entry_count = entries.size() - 1;
    endfunction

    function void add_marker_beat(rec_kind_e kind);
      beats.push_back('{kind: kind, first: 1, last: 1, cols: 0, data: '0, entry: entry_count
                      });
    endfunction

    function void add_record_beats(col_q_t cols);
      int unsigned count = cols.size();
      for (int unsigned b = 0; b * WORD_COLS < count; b++) begin
        exp_beat_t beat;
        beat.kind  = REC_PACKET;
        beat.first = (b == 0);
        beat.last  = (b + 1) * WORD_COLS >= count;
        beat.cols  = beat.last ? count - b * WORD_COLS : WORD_COLS;
        beat.data  = '0;
        beat.entry = entry_count;
        for (int unsigned c = 0; c < beat.cols; c++) begin
          beat.data[c*COL_BITS+:COL_BITS] = cols[b*WORD_COLS+c];
        end
        beats.push_back(beat);
      end
    endfunction

    // A whole packet; the record holds its columns up to the last payload one
    function void add_packet(col_q_t cols, bit record, verdict_e verdict, int unsigned gap = 0);
      longint start;
      if (pos - last_start < START_SPACING) put_fill(int'(START_SPACING - (pos - last_start)));
      put_fill(gap);
      start      = pos;
      last_start = pos;
      foreach (cols[i]) put_col(cols[i], record, record && i == 0);
      put_col($urandom, 1'b0, 1'b0);
      if (record) add_verdict(verdict);
      put_col(COL_DATA_T, 1'b0, 1'b0);
      if (!record) return;
      if (verdict == VERDICT_GOOD) begin
        add_entry(REC_PACKET, cols.size(), start);
        add_record_beats(cols);
      end else if (verdict == VERDICT_FAIL && !fail_marked) begin
        add_entry(REC_FAIL, 1, start);
        add_marker_beat(REC_FAIL);
        fail_marked = 1;
      end else begin
        // A FAIL marker is left out while the last marker is a FAIL
        add_entry(REC_FAIL, 0, start);
      end
    endfunction

    // CLEAR between words; a recorded packet cut by it is dropped
    function void add_clear(bit cut, col_q_t cols);
      if (cut) begin
        if (pos - last_start < START_SPACING) put_fill(int'(START_SPACING - (pos - last_start)));
        last_start = pos;
        add_entry(REC_PACKET, 0, pos);
        put_col(cols[0], 1'b1, 1'b1);
        for (int unsigned i = 1; cur_cols != 0; i++) begin
          put_col(cols[i%cols.size()], 1'b1, 1'b0);
        end
      end else if (cur_cols != 0) begin
        put_fill(WORD_COLS - cur_cols);
      end
      // A second CLEAR in a row has a cycle of its own
      if (cur.wr.clear_mark) flush_word();
      cur.wr.clear_mark = 1'b1;
      cur.pending_delta++;
      if (cut) add_verdict(VERDICT_DROP);
      add_entry(REC_CLEAR, 1, pos);
      add_marker_beat(REC_CLEAR);
      fail_marked = 0;
    endfunction

    // Close the stream at a word boundary
    function void finish();
      if (cur_cols != 0 || cur.wr.clear_mark || cur.verdict.valid != '0) begin
        put_fill(WORD_COLS - cur_cols);
      end
    endfunction
  endclass

endpackage
