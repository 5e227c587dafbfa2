// =============================================================================
// lane_rx_tb_pkg.sv : lane transmit model and scoreboard
// =============================================================================
package lane_rx_tb_pkg;
  import ppr_pkg::*;

  // ---------------------------------------------------------------------------
  // Counters shared by every checker
  // ---------------------------------------------------------------------------
  class tb_stats;
    static int unsigned errors = 0;
    static longint unsigned checks = 0;

    static function void fail(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    static function void check(bit ok, string msg);
      checks++;
      if (!ok) fail(msg);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One block as sent, with the decode the receiver must produce
  // ---------------------------------------------------------------------------
  class tx_block;
    logic    [1:0] sync;
    logic    [7:0] bytes                              [8];
    block_t        expected;
    bit            is_idle;
    string         kind;
    bit            bad_header;
    bit            barrier;  // alignment changed here
    longint        last_bit;
    realtime       sent_at;

    function logic [63:0] payload();
      logic [63:0] p;
      for (int k = 0; k < 8; k++) p[8*k+:8] = bytes[k];
      return p;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Block source
  // ---------------------------------------------------------------------------
  // Builds blocks from the columns it wants to send, so the expected decode is
  // the encoder's own input.
  class block_source;
    int unsigned control_permille     = 300;
    int unsigned idle_permille        = 20;
    int unsigned max_idle_gap         = 1024;
    int unsigned idle_burst_max       = 1;
    int unsigned bad_permille         = 0;
    int unsigned bad_limit            = 8;
    int unsigned good_run             = 0;  // when non-zero, runs of this many good headers

    bit          force_bad       [$];
    int unsigned since_idle           = 0;
    int unsigned idle_left            = 0;
    int unsigned run_position         = 0;
    bit          bad_window      [$];
    int unsigned bad_in_window        = 0;

    static function col_t column(col_kind_e kind, logic [31:0] data);
      col_t c;
      c.kind = kind;
      c.data = data;
      return c;
    endfunction

    static function block_t empty_block();
      block_t b;
      b.link      = LINK_NONE;
      b.code_err  = 1'b0;
      b.eb_insert = 1'b0;
      b.eb_delete = 1'b0;
      b.col[0]    = column(COL_E, COL_DATA_E);
      b.col[1]    = column(COL_E, COL_DATA_E);
      return b;
    endfunction

    static function block_t strip_marks(block_t b);
      b.eb_insert = 1'b0;
      b.eb_delete = 1'b0;
      return b;
    endfunction

    static function block_t idle_expected();
      block_t b = empty_block();
      b.link   = LINK_IDLE;
      b.col[0] = column(COL_P, COL_DATA_P);
      b.col[1] = column(COL_P, COL_DATA_P);
      return b;
    endfunction

    static function void random_bytes(tx_block t);
      for (int k = 0; k < 8; k++) t.bytes[k] = 8'($urandom);
    endfunction

    // A column character (T, P, E or an unknown code) and its decode
    static function col_t pick_char(output logic [7:0] code, inout logic err);
      case ($urandom_range(
          0, 3
      ))
        0: begin
          code = CHAR_EOP;
          return column(COL_T, COL_DATA_T);
        end
        1: begin
          code = CHAR_IDLE;
          return column(COL_P, COL_DATA_P);
        end
        2: begin
          code = CHAR_ERROR;
          return column(COL_E, COL_DATA_E);
        end
        default: begin
          do code = 8'($urandom); while (code inside {CHAR_EOP, CHAR_IDLE, CHAR_ERROR});
          err = 1'b1;
          return column(COL_E, COL_DATA_E);
        end
      endcase
    endfunction

    static function tx_block make_data();
      tx_block t = new();
      random_bytes(t);
      t.kind            = "data";
      t.sync            = SYNC_DATA;
      t.expected        = empty_block();
      t.expected.col[0] = column(COL_D, {t.bytes[3], t.bytes[2], t.bytes[1], t.bytes[0]});
      t.expected.col[1] = column(COL_D, {t.bytes[7], t.bytes[6], t.bytes[5], t.bytes[4]});
      return t;
    endfunction

    // Start in column 0, data in column 1
    static function tx_block make_start_data();
      tx_block t = new();
      random_bytes(t);
      t.sync            = SYNC_CTRL;
      t.kind            = "start and data";
      t.bytes[0]        = BT_S_D;
      t.expected        = empty_block();
      t.expected.col[0] = column(COL_S, {t.bytes[3], t.bytes[2], t.bytes[1], CHAR_SOP});
      t.expected.col[1] = column(COL_D, {t.bytes[7], t.bytes[6], t.bytes[5], t.bytes[4]});
      return t;
    endfunction

    // Character in column 0, start in column 1
    static function tx_block make_char_start();
      tx_block t = new();
      logic err = 1'b0;
      random_bytes(t);
      t.sync              = SYNC_CTRL;
      t.bytes[0]          = BT_C_S;
      t.expected          = empty_block();
      t.expected.col[0]   = pick_char(t.bytes[1], err);
      t.expected.col[1]   = column(COL_S, {t.bytes[7], t.bytes[6], t.bytes[5], CHAR_SOP});
      t.expected.code_err = err;
      t.kind              = err ? "character and start, unknown character" : "character and start";
      return t;
    endfunction

    // Data in column 0, character in column 1
    static function tx_block make_data_char();
      tx_block t = new();
      logic err = 1'b0;
      random_bytes(t);
      t.sync              = SYNC_CTRL;
      t.bytes[0]          = BT_D_C;
      t.expected          = empty_block();
      t.expected.col[0]   = column(COL_D, {t.bytes[4], t.bytes[3], t.bytes[2], t.bytes[1]});
      t.expected.col[1]   = pick_char(t.bytes[5], err);
      t.expected.code_err = err;
      t.kind              = err ? "data and character, unknown character" : "data and character";
      return t;
    endfunction

    static function tx_block make_char_char();
      tx_block t = new();
      logic err = 1'b0;
      random_bytes(t);
      t.sync              = SYNC_CTRL;
      t.bytes[0]          = BT_C_C;
      t.expected          = empty_block();
      t.expected.col[0]   = pick_char(t.bytes[1], err);
      t.expected.col[1]   = pick_char(t.bytes[5], err);
      t.expected.code_err = err;
      t.kind              = err ? "two characters, unknown character" : "two characters";
      return t;
    endfunction

    // Link word, normally the character in every byte
    static function tx_block make_link(link_e link);
      tx_block t = new();
      logic [7:0] code;
      case (link)
        LINK_IDLE: code = CHAR_IDLE;
        LINK_XOFF: code = CHAR_XOFF;
        LINK_XON:  code = CHAR_XON;
        default:   code = CHAR_CLEAR;
      endcase
      if ($urandom_range(0, 3) == 0) random_bytes(t);
      else foreach (t.bytes[k]) t.bytes[k] = code;
      t.bytes[0]      = code;
      t.sync          = SYNC_CTRL;
      t.is_idle       = (link == LINK_IDLE);
      t.expected      = idle_expected();
      t.expected.link = link;
      t.kind          = link.name();
      return t;
    endfunction

    static function tx_block make_bad_header();
      tx_block t = new();
      random_bytes(t);
      t.sync              = $urandom_range(0, 1) ? 2'b00 : 2'b11;
      t.bad_header        = 1;
      t.expected          = empty_block();
      t.expected.code_err = 1'b1;
      t.kind              = "bad header";
      return t;
    endfunction

    static function tx_block make_bad_type();
      tx_block t = new();
      random_bytes(t);
      t.sync = SYNC_CTRL;
      while (t.bytes[0] inside {BT_S_D, BT_C_S, BT_D_C, BT_C_C, CHAR_IDLE, CHAR_XOFF, CHAR_XON,
                                CHAR_CLEAR}) begin
        t.bytes[0] = 8'($urandom);
      end
      t.expected = empty_block();
      t.expected.code_err = 1'b1;
      t.kind = "unknown type";
      return t;
    endfunction

    function tx_block make_random();
      int unsigned pick = $urandom_range(0, 999);
      if (pick < bad_permille) begin
        return $urandom_range(0, 1) ? make_bad_header() : make_bad_type();
      end
      pick = $urandom_range(0, 999);
      if (pick < idle_permille) return make_link(LINK_IDLE);
      if (pick >= control_permille) return make_data();
      case ($urandom_range(
          0, 7
      ))
        0, 1:    return make_start_data();
        2:       return make_char_start();
        3, 4:    return make_data_char();
        5:       return make_char_char();
        6:       return make_link(link_e'($urandom_range(int'(LINK_XOFF), int'(LINK_CLEAR))));
        default: return make_link(LINK_IDLE);
      endcase
    endfunction

    function tx_block next_block();
      tx_block t;
      if (force_bad.size() != 0) begin
        t = force_bad.pop_front() ? make_bad_header() : make_data();
      end else if (good_run != 0) begin
        t = (run_position == good_run) ? make_bad_header() : make_data();
        run_position = (run_position == good_run) ? 0 : run_position + 1;
      end else if (idle_left != 0 || since_idle + 1 >= max_idle_gap) begin
        t = make_link(LINK_IDLE);
        if (idle_left != 0) idle_left--;
        else idle_left = $urandom_range(0, idle_burst_max - 1);
      end else begin
        t = make_random();
        // Keep random bad headers well under the loss threshold
        if (t.bad_header && bad_in_window >= bad_limit) t = make_data();
        if (t.is_idle) idle_left = $urandom_range(0, idle_burst_max - 1);
      end

      since_idle = t.is_idle ? 0 : since_idle + 1;
      bad_window.push_back(t.bad_header);
      bad_in_window += t.bad_header;
      if (bad_window.size() > 64) bad_in_window -= bad_window.pop_front();
      return t;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  typedef enum {
    SB_TRACK,
    SB_SEARCH,
    SB_IGNORE
  } sb_mode_e;

  class lane_scoreboard;
    string       name;
    tx_block     expected_q          [$];
    sb_mode_e    mode                     = SB_SEARCH;
    realtime     resync_after             = 0;
    realtime     disrupt_at               = -1;
    int unsigned search_misses            = 0;

    // Last restart: the block it resumed at and the newest block skipped
    tx_block     resync_block;
    realtime     search_skipped_sent      = -1;

    // Stream counters, cleared by clear_counts
    longint      matched                  = 0;
    longint      deleted_min              = 0;
    longint      inserted_min             = 0;
    int unsigned gap_idle_out             = 0;
    int unsigned gap_idle_expected        = 0;
    int unsigned gap_inserted             = 0;
    int unsigned gap_deleted              = 0;
    longint      inserted_marks           = 0;
    longint      deleted_marks            = 0;
    int unsigned kind_count[string];
    real         latency_min              = 1.0e9;
    real         latency_max              = 0.0;
    int unsigned resyncs                  = 0;

    // IDLE count change between the first and last block matched in a window
    bit          window_start_pending     = 0;
    longint      window_net               = 0;
    realtime     window_first_sent        = 0;
    realtime     window_last_sent         = 0;

    function new(string name);
      this.name = name;
    endfunction

    function void clear_counts();
      matched              = 0;
      inserted_marks       = 0;
      deleted_marks        = 0;
      deleted_min          = 0;
      inserted_min         = 0;
      latency_min          = 1.0e9;
      latency_max          = 0.0;
      window_start_pending = 1;
    endfunction

    function void add(tx_block t);
      expected_q.push_back(t);
      // Bound the history kept for a search
      while (mode != SB_TRACK && expected_q.size() > 4096) void'(expected_q.pop_front());
    endfunction

    // Outputs registered after time t may have lost blocks sent before it
    function void disrupt(realtime t);
      disrupt_at = t;
    endfunction

    function void enter_search(realtime t);
      mode                = SB_SEARCH;
      resync_after        = t;
      disrupt_at          = -1;
      resync_block        = null;
      search_skipped_sent = -1;
    endfunction

    // Called at each matched block, with the IDLE seen since the last one
    // The marks must account for every IDLE the buffer added or removed: the
    // unmarked IDLE out plus the deletion marks equal the IDLE sent
    function void close_gap(tx_block t);
      tb_stats::check(gap_idle_out - gap_inserted + gap_deleted == gap_idle_expected, $sformatf(
                      "%s: %0d IDLE out, %0d marked inserted, %0d deletion marks, %0d IDLE sent",
                      name,
                      gap_idle_out,
                      gap_inserted,
                      gap_deleted,
                      gap_idle_expected
                      ));
      inserted_marks += gap_inserted;
      deleted_marks += gap_deleted;
      gap_inserted = 0;
      gap_deleted  = 0;
      if (gap_idle_expected > gap_idle_out) deleted_min += gap_idle_expected - gap_idle_out;
      else inserted_min += gap_idle_out - gap_idle_expected;
      if (window_start_pending) begin
        window_start_pending = 0;
        window_net           = 0;
        window_first_sent    = t.sent_at;
      end else begin
        window_net += longint'(gap_idle_out) - longint'(gap_idle_expected);
      end
      window_last_sent  = t.sent_at;
      gap_idle_out      = 0;
      gap_idle_expected = 0;
    endfunction

    function void note_latency(tx_block t, realtime registered_at, real rx_period,
                               real core_period);
      real cycles = ((registered_at - t.sent_at - rx_period) / core_period);
      if (cycles < latency_min) latency_min = cycles;
      if (cycles > latency_max) latency_max = cycles;
    endfunction

    function void sample (bit valid, block_t blk, bit code_err, bit lock_lost, realtime now,
                          real rx_period, real core_period);
      realtime registered_at = now - core_period;
      tx_block t;

      // A reset clears the outputs at once or lets the last block out
      if (disrupt_at >= 0 && (registered_at > disrupt_at || (!valid && now > disrupt_at))) begin
        enter_search(disrupt_at);
      end
      if (lock_lost && mode != SB_SEARCH) enter_search(now);

      if (!valid) begin
        tb_stats::check(!code_err, $sformatf("%s: code_err without a block", name));
        if (mode == SB_TRACK) tb_stats::fail($sformatf("%s: gap in the block stream", name));
        return;
      end

      // An inserted IDLE never carries a deletion mark
      tb_stats::check(!(blk.eb_insert && (blk.eb_delete || blk.link != LINK_IDLE)), $sformatf(
                      "%s: insertion mark on %p", name, blk));

      // IDLE, sent or inserted
      if (blk.link == LINK_IDLE) begin
        tb_stats::check(block_source::strip_marks(blk
                        ) == block_source::idle_expected() && !code_err, $sformatf(
                        "%s: malformed IDLE %p", name, blk));
        gap_idle_out++;
        gap_inserted += blk.eb_insert;
        gap_deleted += blk.eb_delete;
        return;
      end
      gap_deleted += blk.eb_delete;

      case (mode)
        SB_IGNORE: return;

        SB_SEARCH: begin
          if (blk.col[0].kind != COL_D && blk.col[1].kind != COL_D) begin
            search_misses++;
            tb_stats::check(search_misses < 64, $sformatf(
                            "%s: no data block to resynchronize on", name));
            return;
          end
          while (expected_q.size() != 0) begin
            t = expected_q.pop_front();
            if (!t.barrier && t.sent_at >= resync_after && t.expected == block_source::strip_marks(
                    blk
                )) begin
              break;
            end
            if (!t.barrier && !t.is_idle) search_skipped_sent = t.sent_at;
            t = null;
          end
          tb_stats::check(t != null, $sformatf(
                          "%s: block %p after a restart was never sent", name, blk));
          if (t == null) return;
          mode              = SB_TRACK;
          resync_block      = t;
          search_misses     = 0;
          gap_idle_out      = 0;
          gap_idle_expected = 0;
          gap_inserted      = 0;
          gap_deleted       = 0;
          resyncs++;
          matched++;
          tb_stats::check(code_err == t.expected.code_err, $sformatf(
                          "%s: code_err %0b, expected %0b", name, code_err, t.expected.code_err));
        end

        default: begin
          t = null;
          while (expected_q.size() != 0) begin
            if (expected_q[0].barrier) begin
              mode = SB_IGNORE;
              return;
            end
            t = expected_q.pop_front();
            if (!t.is_idle) break;
            gap_idle_expected++;
            t = null;
          end
          if (t == null) begin
            tb_stats::fail($sformatf("%s: block %p received but not sent", name, blk));
            return;
          end
          close_gap(t);
          matched++;
          kind_count[t.kind]++;
          tb_stats::check(t.expected == block_source::strip_marks(blk), $sformatf(
                          "%s: block mismatch, got %p expected %p", name, blk, t.expected));
          tb_stats::check(code_err == t.expected.code_err, $sformatf(
                          "%s: code_err %0b, expected %0b", name, code_err, t.expected.code_err));
          note_latency(t, registered_at, rx_period, core_period);
        end
      endcase
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Transmitter: scrambler, serializer and bit alignment
  // ---------------------------------------------------------------------------
  class lane_tx;
    block_source           source;
    lane_scoreboard        scoreboard;
    bit             [57:0] scrambler       = '1;
    bit                    bits       [$];
    tx_block               in_flight  [$];
    longint                bits_pushed     = 0;
    longint                bits_sent       = 0;
    longint                blocks_sent     = 0;

    function new(lane_scoreboard scoreboard);
      this.scoreboard = scoreboard;
      source = new();
    endfunction

    // x^58 + x^39 + 1, fed back from the scrambled output
    function void push_block(tx_block t);
      logic [63:0] plain = t.payload();
      bits.push_back(t.sync[0]);
      bits.push_back(t.sync[1]);
      for (int i = 0; i < 64; i++) begin
        bit out = plain[i] ^ scrambler[38] ^ scrambler[57];
        scrambler = {scrambler[56:0], out};
        bits.push_back(out);
      end
      bits_pushed += 66;
      t.last_bit = bits_pushed - 1;
      in_flight.push_back(t);
    endfunction

    // Shift the block alignment by extra bits
    function void slip(int unsigned extra);
      tx_block marker = new();
      marker.barrier  = 1;
      marker.last_bit = bits_pushed - 1;
      in_flight.push_back(marker);
      repeat (extra) bits.push_back(1'($urandom));
      bits_pushed += extra;
    endfunction

    function logic [BLOCK_BITS-1:0] next_word(realtime now);
      logic [BLOCK_BITS-1:0] word;
      while (bits.size() < BLOCK_BITS) push_block(source.next_block());
      for (int i = 0; i < BLOCK_BITS; i++) word[i] = bits.pop_front();
      bits_sent += BLOCK_BITS;
      while (in_flight.size() != 0 && in_flight[0].last_bit < bits_sent) begin
        tx_block t = in_flight.pop_front();
        t.sent_at = now;
        if (!t.barrier) blocks_sent++;
        scoreboard.add(t);
      end
      return word;
    endfunction
  endclass

endpackage
