// =============================================================================
// ppr_tb_ate.svh : ATE packet transmitter with flow control
// =============================================================================

typedef enum {
  TX_PACKET,
  TX_LINK,
  TX_BOND,
  TX_ERROR_WORD,
  TX_RAW
} tx_kind_e;

// -----------------------------------------------------------------------------
// One transmit request and its error injection
// -----------------------------------------------------------------------------
class ppr_tx_item;
  tx_kind_e           kind;
  ppr_pkt             pkt;
  link_e              link;
  bit          [31:0] crc_xor;
  int                 e_col            = -1;
  int                 start_col        = -1;
  int                 min_gap;
  int                 flip_col         = -1;
  bit          [31:0] flip_mask;
  col_t               raw         [$];
  int unsigned        bond_numbers[$];
  int unsigned        raw_words;

  // Sync header of the block that carries S, 00 or 11 to damage it
  bit          [ 1:0] sop_sync         = SYNC_CTRL;

  function new(tx_kind_e kind = TX_PACKET);
    this.kind = kind;
  endfunction
endclass

class ppr_ate_tx;
  int unsigned            lanes                                = 1;
  int unsigned            lane_of             [NUM_LANES]      = '{0, 1, 2, 3};
  ppr_scrambler           scrambler           [NUM_LANES];
  ppr_tx_item             queue               [        $];
  link_e                  urgent              [        $];
  bit              [65:0] lane_q              [NUM_LANES] [$];
  int unsigned            drift_max;

  // The next IDLE set damages the block of one logical lane
  int                     damage_idle_lane                     = -1;

  // Damaged sync headers: the S block of a packet, or every block of a
  // physical lane while its bit is set
  int                     sop_column                           = -1;
  bit              [ 1:0] sop_sync;
  bit                     bad_sync_lanes      [NUM_LANES];
  int unsigned            damaged_blocks;

  // RAW pattern, and every block other than IDLE sent while recording
  bit                     raw_record;
  bit              [65:0] raw_sent            [NUM_LANES] [$];
  int unsigned            raw_bad_gap         [NUM_LANES];
  int unsigned            raw_idle_chance                      = 40;

  // Packet in flight
  col_t                   cur                 [        $];
  bit                     in_packet;
  longint unsigned        col_index;
  longint unsigned        last_sop;
  bit                     any_sop;
  longint unsigned        cols_since_end;
  int unsigned            blocks_since_idle;
  int unsigned            idle_period                          = ATE_IDLE_BLOCKS;

  // With nothing to send, words of P columns in place of IDLE sets, so that
  // IDLE comes only at the IDLE rate and where a test asks for it
  bit                     fill_words;

  // Flow control
  bit                     obey_xoff                            = 1'b1;
  int unsigned            reaction_cycles                      = ATE_REACTION_CYCLES;
  int unsigned            xon_reaction_cycles;
  int unsigned            xon_wait;
  link_e                  rx_flow                              = LINK_XON;
  realtime                t_flow;
  bit                     stopped;
  bit                     paused;
  int unsigned            xoff_wait;
  realtime                reactions           [        $];
  realtime                t_stops             [        $];

  // Statistics
  longint unsigned        ticks;
  longint unsigned        words_sent;
  longint unsigned        packets_sent;
  longint unsigned        idles_sent;
  longint unsigned        max_idle_gap;

  function new();
    foreach (scrambler[l]) scrambler[l] = new({$urandom(), $urandom()});
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  function void send(ppr_pkt pkt, bit [31:0] crc_xor = 0, int e_col = -1, int start_col = -1);
    ppr_tx_item item = new(TX_PACKET);
    item.pkt       = pkt;
    item.crc_xor   = crc_xor;
    item.e_col     = e_col;
    item.start_col = start_col;
    if (e_col >= 0 && e_col < 2) ppr_log::error("an E column needs index 2 or more");
    queue.push_back(item);
  endfunction

  function void send_item(ppr_tx_item item, bit first = 1'b0);
    if (first) queue.push_front(item);
    else queue.push_back(item);
  endfunction

  function void send_link(link_e link);
    ppr_tx_item item = new(TX_LINK);
    item.link = link;
    queue.push_back(item);
  endfunction

  function void send_bond(int unsigned numbers[$] = {});
    ppr_tx_item item = new(TX_BOND);
    item.bond_numbers = numbers;
    queue.push_back(item);
  endfunction

  // Words of random blocks on every active lane, for a device in RAW mode
  function void send_raw(int unsigned words);
    ppr_tx_item item = new(TX_RAW);
    item.raw_words = words;
    queue.push_back(item);
  endfunction

  function void raw_start();
    foreach (raw_sent[l]) raw_sent[l].delete();
    raw_record = 1'b1;
  endfunction

  // Width change between words, lanes 1 to 3 starting empty
  function void set_lanes(int unsigned count);
    lanes = count;
    for (int l = 1; l < NUM_LANES; l++) lane_q[l].delete();
  endfunction

  // Link word at the next word boundary, inside a packet too
  function void inject_link(link_e link);
    urgent.push_back(link);
  endfunction

  function void flush();
    queue.delete();
  endfunction

  // The rest of the packet in flight is never sent
  function void abort_packet();
    cur.delete();
    in_packet      = 1'b0;
    cols_since_end = 0;
  endfunction

  function bit busy();
    return queue.size() > 0 || in_packet || urgent.size() > 0;
  endfunction

  function void flow_seen(link_e state);
    if (state != rx_flow) t_flow = $realtime;
    rx_flow = state;
  endfunction

  // ---------------------------------------------------------------------------
  // One ATE clock of the word source and physical lane 0
  // ---------------------------------------------------------------------------
  function bit [65:0] tick();
    ticks++;
    if (rx_flow == LINK_XOFF && obey_xoff) begin
      if (!stopped) begin
        xoff_wait++;
        if (xoff_wait >= reaction_cycles) begin
          stopped = 1'b1;
          reactions.push_back($realtime - t_flow);
          t_stops.push_back($realtime);
        end
      end
    end else if (stopped && xon_wait < xon_reaction_cycles) begin
      xon_wait++;
    end else begin
      stopped   = 1'b0;
      xoff_wait = 0;
      xon_wait  = 0;
    end

    return pop_lane(0);
  endfunction

  // Lanes 1 to 3 run on clocks of their own. Every lane carries every block,
  // so the word source keeps up with the fastest lane and a slower lane falls
  // behind, its skew growing by the difference of the clocks (200 ppm at most).
  function bit [65:0] lane_tick(int lane);
    if (lane >= lanes) return scrambler[lane].scramble(block_encode(link_block(LINK_IDLE)));
    return pop_lane(lane);
  endfunction

  function bit [65:0] pop_lane(int lane);
    int unsigned longest = 0;
    int unsigned shortest = '1;
    if (lane_q[lane].size() == 0) build_unit();
    for (int l = 0; l < lanes; l++) begin
      if (lane_q[l].size() > longest) longest = lane_q[l].size();
      if (lane_q[l].size() < shortest) shortest = lane_q[l].size();
    end
    if (longest - shortest > drift_max) drift_max = longest - shortest;
    if (bad_sync_lanes[lane]) begin
      bit [65:0] raw = lane_q[lane].pop_front();
      raw[1:0] = damaged_blocks % 2 ? 2'b11 : 2'b00;
      damaged_blocks++;
      return scrambler[lane].scramble(raw);
    end
    return scrambler[lane].scramble(lane_q[lane].pop_front());
  endfunction

  // Blocks go out on logical lanes, lane_of giving the physical lane once bonded
  function int unsigned physical(int lane);
    return lanes > 1 ? lane_of[lane] : lane;
  endfunction

  function void push_block(int lane, block_t blk);
    put_block(physical(lane), block_encode(blk));
  endfunction

  function void put_block(int lane, bit [65:0] raw);
    bit idle = raw[1:0] == SYNC_CTRL && raw[9:2] == BT_IDLE;
    lane_q[lane].push_back(raw);
    if (raw_record && !idle) raw_sent[lane].push_back(raw);
  endfunction

  // A data block, a control block that no receiver takes for IDLE, a link
  // word or a packet start, or now and then a 00 or 11 header. Bad headers
  // stay 16 blocks apart so that neither end loses block lock.
  function bit [65:0] raw_block(int lane);
    bit          [65:0] raw;
    int unsigned        pick = $urandom_range(99);
    raw[65:2] = {$urandom(), $urandom()};
    raw_bad_gap[lane]++;
    if (pick < 3 && raw_bad_gap[lane] >= 16) begin
      raw[1:0]          = $urandom_range(1) ? 2'b00 : 2'b11;
      raw_bad_gap[lane] = 0;
    end else if (pick < 55) begin
      raw[1:0] = SYNC_DATA;
    end else begin
      raw[1:0] = SYNC_CTRL;
      while (raw[9:2] inside {BT_IDLE, BT_XOFF, BT_XON, BT_CLEAR, BT_S_D, BT_C_S})
      raw[9:2] = $urandom();
    end
    return raw;
  endfunction

  // One word of the pattern, or an IDLE set in its place now and then
  function void emit_raw_word();
    int per_lane = WORD_COLS / BLOCK_COLS / lanes;
    if (raw_idle_chance > 0 && $urandom_range(raw_idle_chance - 1) == 0) begin
      emit_link(LINK_IDLE);
      return;
    end
    queue[0].raw_words--;
    if (queue[0].raw_words == 0) void'(queue.pop_front());
    for (int l = 0; l < lanes; l++)
    for (int b = 0; b < per_lane; b++) put_block(physical(l), raw_block(physical(l)));
    blocks_since_idle += per_lane;
    words_sent++;
  endfunction

  function void emit_link(link_e link);
    for (int l = 0; l < lanes; l++) begin
      if (link == LINK_IDLE && l == damage_idle_lane) begin
        bit [65:0] raw = block_encode(link_block(LINK_IDLE));
        raw[9:2] = 8'hB5;
        put_block(physical(l), raw);
        continue;
      end
      push_block(l, link_block(link));
    end
    if (link == LINK_IDLE) begin
      damage_idle_lane = -1;
      idles_sent++;
      if (blocks_since_idle > max_idle_gap) max_idle_gap = blocks_since_idle;
      blocks_since_idle = 0;
    end else begin
      blocks_since_idle++;
    end
  endfunction

  // A BOND set sits between words and never reaches the framer
  function void emit_bond(int unsigned numbers[$]);
    for (int l = 0; l < lanes; l++) begin
      int unsigned number = numbers.size() > physical(l) ? numbers[physical(l)] : l;
      ppr_pkt_bond bond = new(CMD_BOND, number[7:0]);
      col_t        cols                                                             [$];
      bond.link_columns(cols);
      push_block(l, column_block(cols[0], cols[1]));
      push_block(l, column_block(cols[2], make_col(COL_P, COL_DATA_P)));
    end
    blocks_since_idle += 2;
  endfunction

  function void build_unit();
    ppr_tx_item item;

    // The IDLE rate comes first, so that link words cannot stretch the gap
    if (blocks_since_idle + WORD_COLS / BLOCK_COLS / lanes >= idle_period) begin
      emit_link(LINK_IDLE);
      return;
    end

    if (urgent.size() > 0) begin
      emit_link(urgent.pop_front());
      return;
    end
    if (!in_packet && queue.size() > 0 && queue[0].kind == TX_LINK) begin
      item = queue.pop_front();
      emit_link(item.link);
      return;
    end
    if (!in_packet && queue.size() > 0 && queue[0].kind == TX_BOND) begin
      item = queue.pop_front();
      emit_bond(item.bond_numbers);
      return;
    end
    if (!in_packet && queue.size() > 0 && queue[0].kind == TX_RAW) begin
      emit_raw_word();
      return;
    end
    if (!in_packet && queue.size() > 0 && queue[0].kind == TX_ERROR_WORD) begin
      void'(queue.pop_front());
      for (int b = 0; b < WORD_COLS / BLOCK_COLS; b++)
      push_block(b % lanes, column_block(make_col(COL_E, COL_DATA_E), make_col(COL_E, COL_DATA_E)));
      blocks_since_idle += WORD_COLS / BLOCK_COLS / lanes;
      return;
    end
    if (stopped || paused || (!in_packet && (queue.size() == 0 || queue[0].kind != TX_PACKET))) begin
      if (fill_words && !stopped && !paused) build_word();
      else emit_link(LINK_IDLE);
      return;
    end
    build_word();
  endfunction

  function bit can_start(ppr_tx_item item, int position);
    if (any_sop && col_index - last_sop < MIN_SOP_SPACING) return 1'b0;
    if (cols_since_end < item.min_gap) return 1'b0;
    if (item.start_col >= 0 && item.start_col != position) return 1'b0;
    return 1'b1;
  endfunction

  function col_t next_col(int position);
    col_t       col;
    ppr_tx_item item;
    int         crc_index;

    if (!in_packet && queue.size() > 0 && queue[0].kind == TX_PACKET && can_start(
            queue[0], position
        )) begin
      item = queue.pop_front();
      if (item.raw.size() > 0) begin
        cur = item.raw;
        cur.push_back(make_col(COL_T, COL_DATA_T));
      end else begin
        item.pkt.link_columns(cur);
      end
      crc_index = cur.size() - 2;
      cur[crc_index].data ^= item.crc_xor;
      if (item.flip_col >= 0) cur[item.flip_col].data ^= item.flip_mask;
      if (item.e_col >= 0 && item.e_col < cur.size() - 1)
        cur[item.e_col] = make_col(COL_E, COL_DATA_E);
      in_packet = 1'b1;
      any_sop   = 1'b1;
      last_sop  = col_index;
      packets_sent++;
      if (item.sop_sync != SYNC_CTRL) begin
        sop_column = position;
        sop_sync   = item.sop_sync;
      end
    end

    col_index++;
    if (!in_packet) begin
      cols_since_end++;
      return make_col(COL_P, COL_DATA_P);
    end
    col = cur.pop_front();
    if (col.kind == COL_T) begin
      in_packet      = 1'b0;
      cols_since_end = 0;
    end
    return col;
  endfunction

  function void build_word();
    col_t word[WORD_COLS];
    int per_lane = WORD_COLS / BLOCK_COLS / lanes;

    for (int c = 0; c < WORD_COLS; c++) word[c] = next_col(c);

    // An injected E ahead of a data column takes the pair with it
    for (int b = 0; b < WORD_COLS / BLOCK_COLS; b++) begin
      if (!block_encodable(word[2*b], word[2*b+1]) && word[2*b].kind == COL_E)
        word[2*b+1] = make_col(COL_E, COL_DATA_E);
    end

    for (int b = 0; b < WORD_COLS / BLOCK_COLS; b++) begin
      bit [65:0] raw = block_encode(column_block(word[2*b], word[2*b+1]));
      if (sop_column >= 0 && b == sop_column / BLOCK_COLS) begin
        raw[1:0] = sop_sync;
        damaged_blocks++;
        sop_column = -1;
      end
      put_block(physical(b % lanes), raw);
    end
    blocks_since_idle += per_lane;
    words_sent++;
  endfunction
endclass
