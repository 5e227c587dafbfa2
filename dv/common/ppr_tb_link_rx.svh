// =============================================================================
// ppr_tb_link_rx.svh : block lock, descrambler, decoder and framer
// =============================================================================

typedef enum {
  RX_PKT,
  RX_CLEAR,
  RX_FLOW,
  RX_BOND
} rx_kind_e;

// -----------------------------------------------------------------------------
// One received packet or link event
// -----------------------------------------------------------------------------
class ppr_rx_item;
  rx_kind_e kind;
  col_t     cols         [$];
  bit       good;
  bit       crc_ok;
  bit       has_e;
  bit       framing_fail;
  bit       cut;
  string    reason;
  link_e    flow;
  realtime  t_start;
  realtime  t_end;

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
class ppr_link_rx;
  string                  name;
  int                     link;
  ppr_item_sink           sink;

  // Block lock
  bit              [65:0] prev;
  bit                     have_prev;
  int unsigned            offset;
  bit                     locked;
  bit                     hold_lock;
  int unsigned            good_headers;
  int unsigned            window_count;
  int unsigned            window_bad;
  ppr_scrambler           descrambler;

  // Framer
  bit                     in_pkt;
  bit                     dropping;
  ppr_rx_item             cur;
  longint unsigned        col_index;
  longint unsigned        last_sop;
  bit                     any_sop;
  ppr_rx_item             bond;
  int unsigned            bond_cols;
  int unsigned            e_run;

  // Statistics
  int unsigned            code_errors;
  int unsigned            locks;
  int unsigned            lock_losses;
  int unsigned            idles;
  int unsigned            clears;
  int unsigned            error_words;
  int unsigned            stray_cols;
  int unsigned            packets;
  int unsigned            failed_packets;
  longint unsigned        blocks_since_idle;
  longint unsigned        max_idle_gap;
  bit                     gap_armed;
  longint unsigned        record_cols;
  link_e                  flow_state;

  function new(string name, int link);
    this.name   = name;
    this.link   = link;
    descrambler = new();
    flow_state  = LINK_XON;
  endfunction

  // Statistics that describe one phase of a test restart here
  function void clear_stats();
    code_errors       = 0;
    error_words       = 0;
    stray_cols        = 0;
    max_idle_gap      = 0;
    gap_armed         = 0;
    blocks_since_idle = 0;
  endfunction

  function void emit(ppr_rx_item item);
    if (item.kind == RX_PKT) begin
      packets++;
      if (!item.good) failed_packets++;
    end
    ppr_log::debug(2, $sformatf("%s: %s", name, item.sprint()));
    if (sink != null) sink.put(link, item);
  endfunction

  // ---------------------------------------------------------------------------
  // One 66-bit word from the lane, not block aligned
  // ---------------------------------------------------------------------------
  function void push_word(bit [65:0] word_in);
    bit [131:0] pair = {word_in, prev};
    bit [131:0] shifted;
    bit [ 65:0] line;
    bit         header_ok;

    shifted = pair >> offset;
    line    = shifted[65:0];
    prev    = word_in;
    if (!have_prev) begin
      have_prev = 1'b1;
      return;
    end

    header_ok = line[1:0] == SYNC_DATA || line[1:0] == SYNC_CTRL;
    line      = descrambler.descramble(line);

    if (!locked) begin
      if (header_ok) begin
        good_headers++;
        if (good_headers >= LOCK_HEADERS) begin
          locked       = 1'b1;
          window_count = 0;
          window_bad   = 0;
          locks++;
          ppr_log::debug(1, $sformatf("%s: block lock at offset %0d", name, offset));
        end
      end else begin
        good_headers = 0;
        offset       = (offset + 1) % BLOCK_BITS;
      end
      return;
    end

    // Alignment kept across a known reset of the transmitter
    if (hold_lock) begin
      if (header_ok) block_in(block_decode(line));
      return;
    end

    window_count++;
    if (!header_ok) window_bad++;
    if (window_bad >= 16) begin
      lose_lock();
      return;
    end
    if (window_count == 64) begin
      window_count = 0;
      window_bad   = 0;
    end
    block_in(block_decode(line));
  endfunction

  function void lose_lock();
    locked       = 1'b0;
    good_headers = 0;
    lock_losses++;
    ppr_log::debug(1, $sformatf("%s: block lock lost", name));
    if (in_pkt) cut_packet("lock lost");
    dropping  = 1'b0;
    bond_cols = 0;
    e_run     = 0;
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

  // ---------------------------------------------------------------------------
  // Decoded blocks
  // ---------------------------------------------------------------------------
  function void block_in(block_t blk);
    ppr_rx_item item;

    if (blk.code_err && !hold_lock) code_errors++;
    if (blk.link == LINK_NONE) begin
      blocks_since_idle++;
      col_in(blk.col[0]);
      col_in(blk.col[1]);
      return;
    end

    close_error_run();
    case (blk.link)
      LINK_IDLE: begin
        idles++;
        if (gap_armed && blocks_since_idle > max_idle_gap) max_idle_gap = blocks_since_idle;
        gap_armed         = 1'b1;
        blocks_since_idle = 0;
      end
      LINK_XOFF, LINK_XON: begin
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
        if (in_pkt) cut_packet("cut by CLEAR");
        dropping     = 1'b0;
        item         = new(RX_CLEAR);
        item.t_start = $realtime;
        item.t_end   = $realtime;
        emit(item);
      end
    endcase
  endfunction

  function void close_error_run();
    if (e_run >= WORD_COLS) ppr_log::debug(1, $sformatf("%s: ERROR word", name));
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

  function void finish_packet();
    int unsigned n = cur.cols.size();
    cur.t_end  = $realtime;
    cur.crc_ok = 1'b0;
    if (n >= 2 && !cur.has_e) begin
      int unsigned value = 0;
      for (int i = 0; i + 1 < n; i++) value = ppr_crc32_col(value, cur.cols[i].data, 4);
      cur.crc_ok = value == cur.cols[n-1].data;
    end
    cur.good = cur.crc_ok && !cur.has_e && !cur.framing_fail;
    if (!cur.good && cur.reason == "") cur.reason = cur.has_e ? "E column" : "CRC";
    if (record_cols > 0) record_cols--;
    in_pkt = 1'b0;
    emit(cur);
  endfunction

  function void col_in(col_t col);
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

    if (col.kind == COL_E && !in_pkt && !dropping) e_run++;
    else close_error_run();

    case (col.kind)
      COL_S: begin
        if (any_sop && col_index - last_sop < MIN_SOP_SPACING) begin
          // Rejected: it fails an open packet, or is dropped up to its T
          stray_cols++;
          if (in_pkt) begin
            cur.cols.push_back(col);
            cur.framing_fail = 1'b1;
            cur.reason       = "S too close";
          end else begin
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
          in_pkt   = 1'b1;
          dropping = 1'b0;
          any_sop  = 1'b1;
          last_sop = col_index;
          record_cols++;
        end
      end
      COL_T: begin
        if (in_pkt && cur.cols.size() + 1 > MAX_PACKET_COLS) begin
          cur.framing_fail = 1'b1;
          cut_packet("too long");
        end else if (in_pkt) finish_packet();
        else if (dropping) dropping = 1'b0;
        else stray_cols++;
      end
      default: begin
        if (in_pkt && cur.cols.size() + 1 > MAX_PACKET_COLS) begin
          cur.framing_fail = 1'b1;
          cut_packet("too long");
          dropping = 1'b1;
        end else if (in_pkt) begin
          cur.cols.push_back(col);
          if (col.kind == COL_E) cur.has_e = 1'b1;
          else if (col.kind == COL_P) begin
            cur.framing_fail = 1'b1;
            cur.reason       = "P inside packet";
          end else begin
            record_cols++;
          end
        end else if (!dropping && col.kind == COL_D) begin
          stray_cols++;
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
