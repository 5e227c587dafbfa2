// =============================================================================
// ppr_tb_link_rx.svh : block lock, descrambler, decoder and framer
// =============================================================================

typedef enum {
  RX_PKT,
  RX_CLEAR,
  RX_FLOW,
  RX_BOND,
  RX_STRAY,
  RX_BREAK
} rx_kind_e;

// -----------------------------------------------------------------------------
// One received packet or link event
// -----------------------------------------------------------------------------
class ppr_rx_item;
  rx_kind_e        kind;
  col_t            cols         [$];
  bit              good;
  bit              crc_ok;
  bit              has_e;
  bit              framing_fail;
  bit              over_length;
  bit              cut;
  bit              broken;
  string           reason;
  link_e           flow;
  realtime         t_start;
  realtime         t_end;

  // Per column, the core edge of arrival at the receiver and of launch by the
  // transmitter, and the serial number of the block that carried it
  longint unsigned arrive       [$];
  longint unsigned depart       [$];
  longint unsigned serial       [$];

  function new(rx_kind_e kind = RX_PKT);
    this.kind = kind;
  endfunction

  function bit [7:0] code();
    return cols.size() > 0 ? cols[0].data[15:8] : 8'h00;
  endfunction

  // Record columns: S to the last payload column
  function void record(ref bit [31:0] data[$]);
    data.delete();
    for (int i = 0; i + 1 < cols.size(); i++) data.push_back(cols[i].data);
  endfunction

  function bit same_cols(ppr_rx_item other);
    if (other.cols.size() != cols.size()) return 1'b0;
    foreach (cols[i]) if (cols[i] != other.cols[i]) return 1'b0;
    return 1'b1;
  endfunction

  function string sprint();
    string text;
    case (kind)
      RX_CLEAR: return "CLEAR";
      RX_FLOW:  return flow == LINK_XOFF ? "XOFF" : "XON";
      RX_BOND:  text = "BOND";
      RX_STRAY: return {"stray columns: ", reason};
      RX_BREAK: return {"break of the word stream: ", reason};
      default:  text = "packet";
    endcase
    text = {text, $sformatf(" code %02h, %0d columns", code(), cols.size())};
    if (!good) text = {text, $sformatf(" (failed: %s)", reason)};
    for (int i = 0; i < cols.size() && i < 4; i++)
    text = {text, $sformatf(" %s:%08h", kind_name(cols[i].kind), cols[i].data)};
    return text;
  endfunction
endclass

class ppr_item_sink;
  virtual function void put(int link, ppr_rx_item item);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Receiver: also serves as the monitor of every link
// -----------------------------------------------------------------------------
typedef class ppr_latency_meter;

typedef struct {
  block_t          blk;
  longint unsigned arrive;
  longint unsigned depart;
  longint unsigned serial;
} rx_block_t;

class ppr_link_rx;
  string                   name;
  int                      link;
  ppr_item_sink            sink;

  // Active lanes and the clocks that stamp each block
  int unsigned             lanes                              = 1;
  ppr_lane                 channel           [NUM_LANES];
  ppr_latency_meter        rx_clock;
  ppr_latency_meter        tx_clock;
  longint unsigned         block_serial;

  // Block lock of each lane
  bit               [65:0] prev              [NUM_LANES];
  bit                      have_prev         [NUM_LANES];
  int unsigned             offset            [NUM_LANES];
  bit                      lane_locked       [NUM_LANES];
  bit                      locked;
  bit                      hold_lock;
  int unsigned             good_headers      [NUM_LANES];
  int unsigned             window_count      [NUM_LANES];
  int unsigned             window_bad        [NUM_LANES];
  ppr_scrambler            descrambler       [NUM_LANES];

  // Deskew of two or four lanes, queues in physical lane order
  rx_block_t               lane_q            [NUM_LANES] [$];
  bit                      aligned;
  int unsigned             lane_map          [NUM_LANES];
  int unsigned             bond_sets;
  int unsigned             bond_items;
  int unsigned             align_losses;
  int unsigned             bond_errors;
  int unsigned             broken_idle_sets;

  // Words of x1, held until complete
  rx_block_t               x1_pending        [        $];
  int unsigned             x1_blocks;
  bit                      x1_bond;
  int unsigned             x1_dropped;

  // Framer
  bit                      in_pkt;
  bit                      dropping;
  ppr_rx_item              cur;
  longint unsigned         col_index;
  longint unsigned         last_sop;
  bit                      any_sop;
  ppr_rx_item              bond;
  int unsigned             bond_cols;
  int unsigned             e_run;
  bit                      idle_in_word;
  // Stamps of the last block of each ERROR word, for the latency of one
  longint unsigned         error_arrive;
  longint unsigned         error_depart;
  longint unsigned         error_word_arrive [        $];
  longint unsigned         error_word_depart [        $];

  // Statistics
  int unsigned             code_errors;
  int unsigned             locks;
  int unsigned             lock_losses;
  int unsigned             idles;
  int unsigned             clears;
  int unsigned             error_words;
  int unsigned             stray_cols;
  int unsigned             framing_runs;
  int unsigned             breaks;
  int unsigned             packets;
  int unsigned             failed_packets;
  longint unsigned         blocks_since_idle;
  longint unsigned         max_idle_gap;
  bit                      gap_armed;

  // Gap between IDLE sets when a re-sent XOFF or XON counts as one, which
  // section 3.3 allows. A flow word that changes the state does not count.
  longint unsigned         max_rate_gap;
  longint unsigned         rate_mark;
  longint unsigned         record_cols;
  link_e                   flow_state;

  // Framed columns and their places in the word
  bit                      log_cols;
  col_t                    col_log           [        $];
  int unsigned             col_slot          [        $];
  int unsigned             word_cols;

  // Blocks other than IDLE of each lane, descrambled, while a device loops.
  // A looped random pattern is not decoded.
  bit                      raw_capture;
  bit                      raw_no_decode;
  int unsigned             raw_limit;
  bit                      raw_until_clear;
  bit                      raw_done          [NUM_LANES];
  bit               [65:0] raw_blocks        [NUM_LANES] [$];
  bit               [65:0] raw_extra         [NUM_LANES] [$];

  // The link into an x1 device that loops: its framer starts afresh after
  // the block that ends the loop
  bit                      frame_after_loop;
  bit                      loop_over;

  function new(string name, int link);
    this.name = name;
    this.link = link;
    foreach (descrambler[l]) descrambler[l] = new();
    flow_state = LINK_XON;
  endfunction

  // Statistics that describe one phase of a test restart here
  function void clear_stats();
    code_errors       = 0;
    error_words       = 0;
    stray_cols        = 0;
    max_idle_gap      = 0;
    max_rate_gap      = 0;
    rate_mark         = 0;
    gap_armed         = 0;
    blocks_since_idle = 0;
  endfunction

  // A new width waits for the next BOND set, and x1 counts as aligned at once
  function void set_lanes(int unsigned count);
    if (count == lanes) return;
    x1_flush(1'b1);
    lanes = count;
    foreach (lane_q[l]) lane_q[l].delete();
    aligned = 1'b0;
    if (in_pkt) cut_packet("width changed");
    dropping = 1'b0;
    ppr_log::debug(1, $sformatf("%s: x%0d", name, count));
  endfunction

  function void emit(ppr_rx_item item);
    if (item.kind == RX_BOND && item.good) bond_items++;
    if (item.kind == RX_PKT) begin
      packets++;
      if (!item.good) failed_packets++;
    end
    ppr_log::debug(2, $sformatf("%s: %s", name, item.sprint()));
    if (sink != null) sink.put(link, item);
  endfunction

  // ---------------------------------------------------------------------------
  // One 66-bit word from a lane, not block aligned
  // ---------------------------------------------------------------------------
  function void push_word(bit [65:0] word_in, int lane = 0);
    bit        [131:0] pair = {word_in, prev[lane]};
    bit        [131:0] shifted;
    bit        [ 65:0] line;
    bit                header_ok;
    rx_block_t         entry;

    shifted    = pair >> offset[lane];
    line       = shifted[65:0];
    prev[lane] = word_in;
    if (!have_prev[lane]) begin
      have_prev[lane] = 1'b1;
      return;
    end

    header_ok = line[1:0] == SYNC_DATA || line[1:0] == SYNC_CTRL;
    line      = descrambler[lane].descramble(line);

    if (!lane_locked[lane]) begin
      if (header_ok) begin
        good_headers[lane]++;
        if (good_headers[lane] >= LOCK_HEADERS) begin
          lane_locked[lane]  = 1'b1;
          window_count[lane] = 0;
          window_bad[lane]   = 0;
          if (lane == 0) locked = 1'b1;
          locks++;
          ppr_log::debug(1, $sformatf(
                         "%s: lane %0d block lock at offset %0d", name, lane, offset[lane]));
        end
      end else begin
        good_headers[lane] = 0;
        offset[lane]       = (offset[lane] + 1) % BLOCK_BITS;
      end
      return;
    end

    if (raw_capture) begin
      if (line[1:0] != SYNC_CTRL || line[9:2] != BT_IDLE) begin
        if (raw_done[lane]) begin
          raw_extra[lane].push_back(line);
        end else begin
          raw_blocks[lane].push_back(line);
          if ((raw_limit > 0 && raw_blocks[lane].size() >= raw_limit)
              || (raw_until_clear && line[1:0] == SYNC_CTRL && line[9:2] == BT_CLEAR))
            raw_done[lane] = 1'b1;
          if (frame_after_loop && !loop_over && raw_all_done()) begin
            finish_loop();
            return;
          end
        end
      end
      if (raw_no_decode) begin
        window_count[lane]++;
        if (!header_ok) window_bad[lane]++;
        if (window_bad[lane] >= 16) lose_lock(lane);
        if (window_count[lane] == 64) begin
          window_count[lane] = 0;
          window_bad[lane]   = 0;
        end
        if (raw_all_done()) raw_decode();
        return;
      end
    end

    // Alignment kept across a known reset of the transmitter
    if (hold_lock) begin
      if (x1_pending.size() > 0) x1_flush(1'b1);
      if (header_ok && lane == 0 && lanes == 1) block_in(stamp(block_decode(line), lane));
      return;
    end

    window_count[lane]++;
    if (!header_ok) window_bad[lane]++;
    if (window_bad[lane] >= 16) begin
      lose_lock(lane);
      return;
    end
    if (window_count[lane] == 64) begin
      window_count[lane] = 0;
      window_bad[lane]   = 0;
    end

    entry = stamp(block_decode(line), lane);
    if (lanes == 1) begin
      if (lane == 0) x1_frame(entry);
      return;
    end
    if (lane >= lanes) return;
    if (entry.blk.code_err) begin
      code_errors++;
      ppr_log::debug(1, $sformatf("%s: code error on lane %0d", name, lane));
    end
    lane_q[lane].push_back(entry);
    deskew();
  endfunction

  // The block decoded now was launched latency_ticks earlier on its lane
  function rx_block_t stamp(block_t blk, int lane);
    rx_block_t entry;
    entry.blk    = blk;
    entry.serial = block_serial++;
    entry.arrive = rx_clock != null ? rx_clock.core_edges : 0;
    entry.depart = 0;
    if (tx_clock != null && channel[lane] != null)
      entry.depart = tx_clock.core_edges - channel[lane].latency_ticks();
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // x1 word framing
  // ---------------------------------------------------------------------------
  // A word is four column blocks of lane 0, and IDLE blocks are removed on
  // their own. A link word or BOND packet inside a word drops the part of the
  // word before it, and the next word starts after it. A damaged IDLE block
  // becomes a column block, so it shifts the framing until the next link word.
  function void x1_frame(rx_block_t entry);
    block_t blk = entry.blk;
    if (x1_bond) begin
      x1_bond = 1'b0;
      block_in(entry);
      return;
    end
    if (blk.link == LINK_IDLE) begin
      if (x1_blocks == 0) block_in(entry);
      else x1_pending.push_back(entry);
      return;
    end
    if (blk.link != LINK_NONE || is_bond_start(blk)) begin
      if (x1_blocks > 0)
        ppr_log::debug(1, $sformatf(
                       "%s: %s inside a word drops %0d blocks",
                       name,
                       blk.link == LINK_NONE ? "BOND" : "link word",
                       x1_blocks
                       ));
      x1_flush(1'b1);
      x1_bond = blk.link == LINK_NONE;
      block_in(entry);
      return;
    end
    x1_pending.push_back(entry);
    x1_blocks++;
    if (x1_blocks == WORD_COLS / BLOCK_COLS) x1_flush(1'b0);
  endfunction

  // Dropped columns still count for the spacing of packet starts
  function void x1_flush(bit drop);
    foreach (x1_pending[i]) begin
      // An IDLE block removed inside a word leaves the word whole, so it ends
      // no run of E columns
      idle_in_word = 1'b0;
      for (int j = i + 1; j < x1_pending.size(); j++)
      if (x1_pending[j].blk.link == LINK_NONE) idle_in_word = 1'b1;
      if (drop && x1_pending[i].blk.link == LINK_NONE) begin
        if (in_pkt) cur.broken = 1'b1;
        if (x1_pending[i].blk.code_err) code_errors++;
        col_index += BLOCK_COLS;
        x1_dropped++;
        continue;
      end
      block_in(x1_pending[i]);
    end
    idle_in_word = 1'b0;
    x1_pending.delete();
    x1_blocks = 0;
    x1_bond   = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Deskew on BOND sets, one word position at a time
  // ---------------------------------------------------------------------------
  function bit is_bond_start(block_t blk);
    return blk.link == LINK_NONE && blk.col[0].kind == COL_S && blk.col[0].data[15:8] == CMD_BOND;
  endfunction

  function bit bond_ok(int lane, output int unsigned number);
    block_t first = lane_q[lane][0].blk;
    block_t second = lane_q[lane][1].blk;
    number = first.col[0].data[31:24];
    return first.col[1].kind == COL_D && second.col[0].kind == COL_T && ppr_crc32_col(
        0, first.col[0].data, 4
    ) == first.col[1].data && first.col[0].data[23:16] == 8'h00;
  endfunction

  function void lose_alignment(string reason);
    if (!aligned) return;
    aligned = 1'b0;
    align_losses++;
    ppr_log::debug(1, $sformatf("%s: alignment lost (%s)", name, reason));
    close_error_run();
    end_packet({"alignment lost: ", reason});
    stream_break({"alignment lost: ", reason});
  endfunction

  // A BOND set at the heads of every lane, or 0 while blocks are missing
  function bit take_bond_set();
    bit                          good = 1'b1;
    bit          [NUM_LANES-1:0] seen = '0;
    int unsigned                 map         [NUM_LANES];
    ppr_rx_item                  item;

    for (int l = 0; l < lanes; l++) if (lane_q[l].size() < 2) return 1'b0;
    for (int l = 0; l < lanes; l++) begin
      int unsigned number;
      if (!bond_ok(l, number) || number >= lanes || seen[number]) good = 1'b0;
      else begin
        seen[number] = 1'b1;
        map[number]  = l;
      end
    end
    item         = new(RX_BOND);
    item.t_start = $realtime;
    item.t_end   = $realtime;
    item.cols.push_back(lane_q[0][0].blk.col[0]);
    item.good = good;
    if (!good) begin
      item.reason = "bad BOND set";
      bond_errors++;
      lose_alignment("bad BOND set");
    end else begin
      aligned  = 1'b1;
      lane_map = map;
      bond_sets++;
    end
    for (int l = 0; l < lanes; l++) begin
      void'(lane_q[l].pop_front());
      void'(lane_q[l].pop_front());
    end
    blocks_since_idle += 2;
    emit(item);
    return 1'b1;
  endfunction

  function void deskew();
    forever begin
      int unsigned idle_heads = 0;
      int unsigned bond_heads = 0;
      int unsigned per_lane = WORD_COLS / BLOCK_COLS / lanes;
      link_e       link_kind;
      int unsigned link_heads = 0;
      int unsigned damaged = 0;

      for (int l = 0; l < lanes; l++) if (lane_q[l].size() == 0) return;

      // Unaligned, every lane waits with a BOND packet at its head
      if (!aligned) begin
        for (int l = 0; l < lanes; l++)
        while (lane_q[l].size() > 0 && !is_bond_start(
            lane_q[l][0].blk
        ))
        void'(lane_q[l].pop_front());
        for (int l = 0; l < lanes; l++) if (lane_q[l].size() == 0) return;
        if (!take_bond_set()) return;
        continue;
      end

      // Heads at a word boundary
      link_kind = lane_q[0][0].blk.link;
      for (int l = 0; l < lanes; l++) begin
        block_t blk = lane_q[l][0].blk;
        if (blk.link == LINK_IDLE) idle_heads++;
        else if (blk.link != LINK_NONE) begin
          link_heads++;
          if (blk.link != link_kind) link_kind = LINK_NONE;
        end else if (is_bond_start(blk)) bond_heads++;
        else if (blk.code_err) damaged++;
      end

      // IDLE beside a BOND packet or another link word is a split set
      if (idle_heads > 0 && link_heads + bond_heads > 0) begin
        lose_alignment("IDLE beside a BOND packet or link word");
        continue;
      end

      // A position with IDLE on any lane is an IDLE set, a damaged block with it
      if (idle_heads > 0) begin
        if (idle_heads + damaged < lanes) broken_idle_sets++;
        for (int l = 0; l < lanes; l++) void'(lane_q[l].pop_front());
        idle_set();
        continue;
      end

      if (link_heads > 0) begin
        if (link_heads == lanes && link_kind != LINK_NONE) begin
          rx_block_t entry = lane_q[0][0];
          for (int l = 0; l < lanes; l++) void'(lane_q[l].pop_front());
          block_in(entry);
        end else begin
          lose_alignment("split link-word set");
          for (int l = 0; l < lanes; l++) void'(lane_q[l].pop_front());
        end
        continue;
      end

      if (bond_heads > 0) begin
        if (bond_heads == lanes) begin
          if (!take_bond_set()) return;
        end else begin
          lose_alignment("BOND set not on every lane");
        end
        continue;
      end

      // One word, block k on logical lane k mod n
      for (int l = 0; l < lanes; l++) if (lane_q[l].size() < per_lane) return;
      begin
        rx_block_t       word       [WORD_COLS/BLOCK_COLS];
        longint unsigned latest = 0;
        for (int k = 0; k < WORD_COLS / BLOCK_COLS; k++) begin
          word[k] = lane_q[lane_map[k%lanes]].pop_front();
          if (word[k].arrive > latest) latest = word[k].arrive;
        end
        blocks_since_idle += per_lane;
        for (int k = 0; k < WORD_COLS / BLOCK_COLS; k++) begin
          word[k].arrive = latest;
          block_in(word[k]);
        end
      end
    end
  endfunction

  function void idle_set();
    // A bonded IDLE set skips block_in, so it ends an E run here
    if (!idle_in_word) close_error_run();
    idles++;
    if (gap_armed && blocks_since_idle > max_idle_gap) max_idle_gap = blocks_since_idle;
    if (gap_armed && blocks_since_idle - rate_mark > max_rate_gap)
      max_rate_gap = blocks_since_idle - rate_mark;
    rate_mark         = 0;
    // A loop keeps the IDLE rate of its input, so its gaps are not measured
    gap_armed         = !raw_capture;
    blocks_since_idle = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // RAW mode
  // ---------------------------------------------------------------------------
  // The receiver of a device that switches to its loop drops the alignment,
  // without a loss of alignment
  function void drop_alignment();
    x1_flush(1'b1);
    if (in_pkt) cut_packet("RAW mode");
    dropping = 1'b0;
    if (lanes == 1) return;
    aligned = 1'b0;
    foreach (lane_q[l]) lane_q[l].delete();
  endfunction

  // The loop ends on each lane after limit blocks, or after a CLEAR block.
  // Blocks after the end are kept apart, and decoding resumes once every
  // lane has ended.
  function void raw_begin(bit decode, int unsigned limit = 0, bit until_clear = 1'b0);
    foreach (raw_blocks[l]) raw_blocks[l].delete();
    foreach (raw_extra[l]) raw_extra[l].delete();
    foreach (raw_done[l]) raw_done[l] = 1'b0;
    raw_limit       = limit;
    raw_until_clear = until_clear;
    raw_capture     = 1'b1;
    loop_over       = 1'b0;
    raw_no_decode   = !decode;
    gap_armed       = 1'b0;
    if (decode) return;
    close_error_run();
    drop_alignment();
  endfunction

  function bit raw_all_done();
    for (int l = 0; l < lanes; l++) if (!raw_done[l]) return 1'b0;
    return 1'b1;
  endfunction

  // A TAP reset ends the loop on every lane at once
  function void raw_end_all();
    foreach (raw_done[l]) raw_done[l] = 1'b1;
    if (raw_no_decode) raw_decode();
    if (frame_after_loop && !loop_over) finish_loop();
  endfunction

  function void finish_loop();
    loop_over = 1'b1;
    ppr_log::debug(1, $sformatf("%s: loop over, framing afresh", name));
    drop_alignment();
  endfunction

  function void raw_stop();
    raw_capture      = 1'b0;
    frame_after_loop = 1'b0;
    loop_over        = 1'b0;
    gap_armed        = 1'b0;
    if (raw_no_decode) raw_decode();
  endfunction

  // Decoding starts afresh, x2 and x4 at the next BOND set
  function void raw_decode();
    raw_no_decode     = 1'b0;
    bond_cols         = 0;
    e_run             = 0;
    blocks_since_idle = 0;
    rate_mark         = 0;
    drop_alignment();
  endfunction

  function void lose_lock(int lane = 0);
    lane_locked[lane]  = 1'b0;
    good_headers[lane] = 0;
    if (lane == 0) locked = 1'b0;
    lock_losses++;
    ppr_log::debug(1, $sformatf("%s: lane %0d block lock lost", name, lane));
    if (lanes > 1) begin
      lane_q[lane].delete();
      if (lane < lanes) lose_alignment("lock lost");
      return;
    end
    if (lane != 0) return;
    // In x1 the lost lock is the loss of alignment, with its own ERROR word
    align_losses++;
    x1_flush(1'b1);
    end_packet("lock lost");
    stream_break("lock lost");
    bond_cols = 0;
    close_error_run();
    gap_armed = 1'b0;
  endfunction

  function void cut_packet(string reason);
    cur.cut    = 1'b1;
    cur.good   = 1'b0;
    cur.reason = reason;
    cur.t_end  = $realtime;
    in_pkt     = 1'b0;
    emit(cur);
  endfunction

  // The framer drops the rest of a packet that it ended, up to its T
  function void end_packet(string reason);
    if (!in_pkt) return;
    cut_packet(reason);
    dropping = 1'b1;
  endfunction

  // A new object would draw a seed from the calling process and change the
  // random sequence of earlier seeds, so the state is kept
  function void emit_event(rx_kind_e kind, string reason);
    string      state = process::self().get_randstate();
    ppr_rx_item item;
    item = new(kind);
    process::self().set_randstate(state);
    item.reason  = reason;
    item.t_start = $realtime;
    item.t_end   = $realtime;
    emit(item);
  endfunction

  // A lost lock or alignment holds a selected device, packet or not
  function void stream_break(string reason);
    breaks++;
    emit_event(RX_BREAK, reason);
  endfunction

  // A D or T column outside a packet opens a run that ends at its T and
  // counts once
  function void stray_run(string reason);
    stray_cols++;
    framing_runs++;
    ppr_log::debug(1, $sformatf("%s: framing error, %s", name, reason));
    emit_event(RX_STRAY, reason);
  endfunction

  // ---------------------------------------------------------------------------
  // Decoded blocks
  // ---------------------------------------------------------------------------
  function void block_in(rx_block_t entry);
    ppr_rx_item item;
    block_t     blk = entry.blk;

    if (blk.code_err && !hold_lock && lanes == 1) code_errors++;
    // Gaps count blocks per lane, so a bonded word counts once in deskew
    if (blk.link == LINK_NONE) begin
      if (lanes == 1) blocks_since_idle++;
      col_in(blk.col[0], entry);
      col_in(blk.col[1], entry);
      return;
    end

    if (!idle_in_word) close_error_run();
    word_cols = 0;
    case (blk.link)
      LINK_IDLE: idle_set();
      LINK_XOFF, LINK_XON: begin
        if (blk.link == flow_state) begin
          if (gap_armed && blocks_since_idle - rate_mark > max_rate_gap)
            max_rate_gap = blocks_since_idle - rate_mark;
          rate_mark = blocks_since_idle + 1;
        end
        blocks_since_idle++;
        flow_state   = blk.link;
        item         = new(RX_FLOW);
        item.flow    = blk.link;
        item.t_start = $realtime;
        item.t_end   = $realtime;
        emit(item);
      end
      default: begin
        blocks_since_idle++;
        clears++;
        close_error_run();
        end_packet("cut by CLEAR");
        item         = new(RX_CLEAR);
        item.t_start = $realtime;
        item.t_end   = $realtime;
        emit(item);
      end
    endcase
  endfunction

  function void close_error_run();
    if (e_run >= WORD_COLS) begin
      ppr_log::debug(1, $sformatf("%s: ERROR word", name));
      error_word_arrive.push_back(error_arrive);
      error_word_depart.push_back(error_depart);
    end
    error_words += e_run / WORD_COLS;
    e_run = 0;
  endfunction

  function void finish_bond();
    bit ok = bond.cols.size() == 4 && bond.cols[1].kind == COL_D && bond.cols[2].kind == COL_T;
    if (ok) bond.crc_ok = ppr_crc32_col(0, bond.cols[0].data, 4) == bond.cols[1].data;
    bond.good  = ok && bond.crc_ok;
    bond.t_end = $realtime;
    if (!bond.good) bond.reason = "bad BOND";
    void'(bond.cols.pop_back());
    void'(bond.cols.pop_back());
    emit(bond);
    bond_cols = 0;
  endfunction

  function void add_stamp(rx_block_t entry);
    cur.arrive.push_back(entry.arrive);
    cur.depart.push_back(entry.depart);
    cur.serial.push_back(entry.serial);
  endfunction

  function void finish_packet();
    int unsigned n = cur.cols.size();
    cur.t_end  = $realtime;
    cur.crc_ok = 1'b0;
    if (n >= 2 && !cur.has_e) begin
      int unsigned value = 0;
      for (int i = 0; i + 1 < n; i++) value = ppr_crc32_col(value, cur.cols[i].data, 4);
      cur.crc_ok = value == cur.cols[n-1].data;
    end
    cur.good = cur.crc_ok && !cur.has_e && !cur.framing_fail && !cur.broken;
    if (!cur.good && cur.reason == "" && cur.broken) cur.reason = "word stream broken";
    if (!cur.good && cur.reason == "") cur.reason = cur.has_e ? "E column" : "CRC";
    if (record_cols > 0 && n <= MAX_PACKET_COLS) record_cols--;
    in_pkt = 1'b0;
    emit(cur);
  endfunction

  // A packet past the limit is kept whole, because only the model knows
  // whether the device forwards it whole or fails it at the 1,033rd column
  function void check_length();
    if (cur.over_length || cur.cols.size() + 1 <= MAX_PACKET_COLS) return;
    cur.over_length = 1'b1;
    if (!cur.framing_fail) cur.reason = "too long";
    cur.framing_fail = 1'b1;
  endfunction

  function void col_in(col_t col, rx_block_t entry);
    // BOND is removed ahead of the framer
    if (bond_cols > 0) begin
      bond.cols.push_back(col);
      bond_cols++;
      if (bond_cols == 4) finish_bond();
      return;
    end
    if (col.kind == COL_S && col.data[15:8] == CMD_BOND && !in_pkt) begin
      bond         = new(RX_BOND);
      bond.t_start = $realtime;
      bond.cols.push_back(col);
      bond_cols = 1;
      return;
    end

    if (log_cols) begin
      col_log.push_back(col);
      col_slot.push_back(word_cols % WORD_COLS);
    end
    word_cols++;

    // A word of E columns outside a packet passes a device as an ERROR word,
    // also inside a dropped run
    if (col.kind == COL_E && !in_pkt) begin
      e_run++;
      error_arrive = entry.arrive;
      error_depart = entry.depart;
    end else close_error_run();

    case (col.kind)
      COL_S: begin
        if (any_sop && col_index - last_sop < MIN_SOP_SPACING) begin
          // Rejected: it fails an open packet, or is dropped up to its T
          stray_cols++;
          ppr_log::debug(
              2, $sformatf(
              "%s: S column %0d columns after the last, rejected", name, col_index - last_sop));
          if (in_pkt) begin
            cur.cols.push_back(col);
            add_stamp(entry);
            cur.framing_fail = 1'b1;
            cur.reason       = "S too close";
          end else begin
            // Outside a packet it is a framing error that holds the device
            framing_runs++;
            emit_event(RX_STRAY, "S rejected outside a packet");
            dropping = 1'b1;
          end
        end else begin
          if (in_pkt) begin
            cur.framing_fail = 1'b1;
            cut_packet("S inside packet");
          end
          cur         = new(RX_PKT);
          cur.t_start = $realtime;
          cur.cols.push_back(col);
          add_stamp(entry);
          in_pkt   = 1'b1;
          dropping = 1'b0;
          any_sop  = 1'b1;
          last_sop = col_index;
          record_cols++;
        end
      end
      COL_T: begin
        if (in_pkt) begin
          check_length();
          add_stamp(entry);
          finish_packet();
        end else if (dropping) dropping = 1'b0;
        else stray_run("T outside a packet");
      end
      default: begin
        if (in_pkt) begin
          check_length();
          cur.cols.push_back(col);
          add_stamp(entry);
          if (col.kind == COL_E) cur.has_e = 1'b1;
          else if (col.kind == COL_P) begin
            cur.framing_fail = 1'b1;
            cur.reason       = "P inside packet";
          end else if (!cur.over_length) begin
            record_cols++;
          end
        end else if (!dropping && col.kind == COL_D) begin
          stray_run("D outside a packet");
          dropping = 1'b1;
        end
      end
    endcase
    col_index++;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Sink that keeps every item, for loopback checks
// -----------------------------------------------------------------------------
class ppr_collect extends ppr_item_sink;
  ppr_rx_item items[$];

  virtual function void put(int link, ppr_rx_item item);
    items.push_back(item);
  endfunction

  function int unsigned good_packets();
    int unsigned count;
    foreach (items[i]) if (items[i].kind == RX_PKT && items[i].good) count++;
    return count;
  endfunction
endclass
