// =============================================================================
// deskew_tb_pkg.sv : block stimulus and reference models, x1 and bonded
// =============================================================================
package deskew_tb_pkg;
  import ppr_pkg::*;

  import "DPI-C" function int unsigned ppr_crc32_col(
    input int unsigned crc,
    input int unsigned col,
    input int          n
  );

  localparam int unsigned WORD_BLOCKS = WORD_COLS / BLOCK_COLS;
  localparam int unsigned DRAIN = 4;
  localparam int unsigned LATENCY_BONDED = 2;

  // Inputs of one cycle
  typedef struct packed {
    logic                   rst;
    lanes_e                 lanes;
    logic [NUM_LANES-1:0]   locked;
    logic [NUM_LANES-1:0]   valid;
    block_t [NUM_LANES-1:0] blk;
    logic                   lagging;
  } cycle_t;

  typedef enum logic [1:0] {
    TOKEN_BREAK,
    TOKEN_EVENT,
    TOKEN_WORD
  } token_kind_e;

  typedef struct packed {
    token_kind_e kind;
    link_e       evt;
    word_t       word;
    int unsigned cycle;
    logic        lagging;
  } token_t;

  function automatic col_t make_col(col_kind_e kind, logic [31:0] data);
    col_t col;
    col.kind = kind;
    col.data = data;
    return col;
  endfunction

  function automatic block_t column_block(col_t first, col_t second);
    block_t b = '0;
    b.link   = LINK_NONE;
    b.col[0] = first;
    b.col[1] = second;
    return b;
  endfunction

  function automatic block_t link_block(link_e link);
    block_t b = '0;
    b.link   = link;
    b.col[0] = make_col(COL_P, COL_DATA_P);
    b.col[1] = make_col(COL_P, COL_DATA_P);
    return b;
  endfunction

  function automatic col_t random_col();
    case ($urandom_range(
        9
    ))
      0: return make_col(COL_S, {8'($urandom()), 8'($urandom()), 8'($urandom()), CHAR_SOP});
      1: return make_col(COL_T, COL_DATA_T);
      2: return make_col(COL_P, COL_DATA_P);
      3: return make_col(COL_E, COL_DATA_E);
      default: return make_col(COL_D, $urandom());
    endcase
  endfunction

  function automatic logic [31:0] bond_crc(logic [7:0] lane);
    return ppr_crc32_col(0, {lane, 8'h00, CMD_BOND, CHAR_SOP}, 4);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Lane 0 carries the x1 stream. The other lanes carry unrelated blocks that
  // x1 must ignore.
  class deskew_stim;
    cycle_t      cycles         [$];
    block_t      pending        [$];
    logic        pending_lag    [$];
    lanes_e      lanes               = LANES_X1;
    logic        locked              = 1'b1;
    int unsigned gap_pct             = 20;
    int unsigned idle_pct            = 10;
    int unsigned bonds_good          = 0;
    int unsigned bonds_bad           = 0;
    int unsigned bonds_malformed     = 0;
    int unsigned splits              = 0;
    int unsigned links               = 0;
    bit          lag                 = 0;

    function void push_block(block_t b, bit lag_after = 0);
      pending.push_back(b);
      pending_lag.push_back(lag_after);
    endfunction

    function void add_word();
      for (int unsigned b = 0; b < WORD_BLOCKS; b++) begin
        push_block(column_block(random_col(), random_col()));
      end
    endfunction

    function void add_link();
      link_e link;
      case ($urandom_range(
          2
      ))
        0: link = LINK_XOFF;
        1: link = LINK_XON;
        default: link = LINK_CLEAR;
      endcase
      push_block(link_block(link));
      links++;
    endfunction

    // kind 0 good, 1 bad CRC, 2 wrong LANE, 3 no tail
    function void add_bond(int unsigned kind);
      logic [ 7:0] lane = kind == 2 ? 8'($urandom_range(255, 1)) : 8'h00;
      logic [31:0] crc = bond_crc(lane);
      if (kind == 1) crc ^= 32'(1) << $urandom_range(31);
      push_block(column_block(
                 make_col(COL_S, {lane, 8'h00, CMD_BOND, 8'($urandom())}), make_col(COL_D, crc)));
      if (kind == 3) begin
        // The block after an unfinished BOND packet leaves one cycle late, and
        // so does every block behind it until the lane has a gap.
        bonds_malformed++;
        push_block(column_block(make_col(COL_D, $urandom()), random_col()), 1);
        repeat (WORD_BLOCKS - 2) push_block(column_block(random_col(), random_col()));
      end else begin
        if (kind == 0) bonds_good++;
        else bonds_bad++;
        if ($urandom_range(3) == 0) push_block(link_block(LINK_IDLE));
        push_block(column_block(make_col(COL_T, COL_DATA_T), make_col(COL_P, COL_DATA_P)));
      end
    endfunction

    // A link word or BOND packet after one to three blocks of a word
    function void add_split();
      repeat ($urandom_range(
          WORD_BLOCKS - 1, 1
      ))
      push_block(column_block(random_col(), random_col()));
      if ($urandom_range(1)) add_link();
      else add_bond($urandom_range(1));
      splits++;
    endfunction

    function cycle_t noise();
      cycle_t c = '0;
      c.rst    = 1'b0;
      c.lanes  = lanes;
      c.locked = {NUM_LANES{1'b0}};
      for (int unsigned l = 1; l < NUM_LANES; l++) begin
        c.locked[l] = $urandom_range(999) != 0;
        c.valid[l] = $urandom_range(1);
        c.blk[l] = $urandom_range(4) == 0 ? link_block(link_e'($urandom_range(4, 1))) :
            column_block(random_col(), random_col());
      end
      c.locked[0] = locked;
      return c;
    endfunction

    // Pending lane-0 blocks to cycles, with gaps and IDLE blocks anywhere
    function void flush_pending();
      while (pending.size() > 0) begin
        cycle_t c = noise();
        if ($urandom_range(99) < gap_pct) begin
          c.valid[0] = 1'b0;
          lag = 0;
        end else if ($urandom_range(99) < idle_pct) begin
          c.valid[0] = 1'b1;
          c.blk[0] = link_block(LINK_IDLE);
          lag = 0;
        end else begin
          c.valid[0] = 1'b1;
          c.blk[0]   = pending.pop_front();
          if (pending_lag.pop_front()) lag = 1;
        end
        c.lagging = lag;
        cycles.push_back(c);
      end
    endfunction

    function void idle(int unsigned count);
      repeat (count) begin
        cycle_t c = noise();
        c.valid[0] = 1'b0;
        cycles.push_back(c);
      end
      lag = 0;
    endfunction

    // Controls change only after the lane has drained
    function void set_locked(bit value, int unsigned hold);
      flush_pending();
      idle(DRAIN);
      locked = value;
      idle(hold);
    endfunction

    function void set_lanes(lanes_e value, int unsigned hold);
      flush_pending();
      idle(DRAIN);
      lanes = value;
      for (int unsigned i = 0; i < hold; i++) begin
        cycle_t c = noise();
        c.valid[0] = 1'b1;
        c.blk[0]   = column_block(random_col(), random_col());
        cycles.push_back(c);
      end
    endfunction

    function void core_reset(int unsigned hold);
      flush_pending();
      idle(DRAIN);
      repeat (hold) begin
        cycle_t c = noise();
        c.rst      = 1'b1;
        c.valid[0] = 1'b1;
        c.blk[0]   = column_block(random_col(), random_col());
        cycles.push_back(c);
      end
    endfunction

    function void add_random(int unsigned items);
      repeat (items) begin
        int unsigned pick = $urandom_range(99);
        if (pick < 70) add_word();
        else if (pick < 82) add_link();
        else if (pick < 88) add_bond(0);
        else if (pick < 91) add_bond(1);
        else if (pick < 93) add_bond(2);
        else if (pick < 95) add_bond(3);
        else add_split();
      end
      flush_pending();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Takes the lane-0 blocks in order. A block that may start a BOND packet is
  // held until the next block shows whether the packet is whole.
  class deskew_model;
    token_t                      tokens     [$];
    int unsigned                 losses          = 0;
    int unsigned                 words           = 0;
    int unsigned                 events          = 0;
    int unsigned                 breaks          = 0;
    int unsigned                 bond_events     = 0;

    bit                          active          = 0;
    bit                          x1_before       = 1;
    bit                          x1_earlier      = 1;
    int unsigned                 blocks          = 0;
    col_t        [WORD_COLS-1:0] partial;
    bit                          held            = 0;
    block_t                      held_block;

    function void emit(token_kind_e kind, link_e evt, word_t word, int unsigned cycle, bit lagging);
      token_t t;
      t.kind    = kind;
      t.evt     = evt;
      t.word    = word;
      t.cycle   = cycle;
      t.lagging = lagging;
      tokens.push_back(t);
      case (kind)
        TOKEN_BREAK: breaks++;
        TOKEN_EVENT: begin
          events++;
          if (evt == LINK_BOND) bond_events++;
        end
        default: words++;
      endcase
    endfunction

    function void restart_word(int unsigned cycle, bit with_break);
      if (with_break) emit(TOKEN_BREAK, LINK_NONE, '0, cycle, 0);
      blocks = 0;
    endfunction

    function bit is_bond_head(block_t b);
      return b.link == LINK_NONE && b.col[0].kind == COL_S && b.col[0].data[15:8] == CMD_BOND
             && b.col[0].data[23:16] == 8'h00 && b.col[1].kind == COL_D;
    endfunction

    function bit is_bond_tail(block_t b);
      return b.link == LINK_NONE && b.col[0].kind == COL_T && b.col[1].kind == COL_P;
    endfunction

    function void column_block_in(block_t b, int unsigned cycle, bit lagging);
      partial[blocks*BLOCK_COLS]   = b.col[0];
      partial[blocks*BLOCK_COLS+1] = b.col[1];
      blocks++;
      if (blocks == WORD_BLOCKS) begin
        emit(TOKEN_WORD, LINK_NONE, partial, cycle, lagging);
        blocks = 0;
      end
    endfunction

    function void block_in(block_t b, int unsigned cycle, bit lagging);
      if (b.link == LINK_IDLE) return;
      if (held) begin
        held = 0;
        if (is_bond_tail(b)) begin
          if (blocks != 0) restart_word(cycle, 1);
          if (held_block.col[1].data == bond_crc(
                  held_block.col[0].data[31:24]
              ) && held_block.col[0].data[31:24] == 8'h00) begin
            emit(TOKEN_EVENT, LINK_BOND, '0, cycle, 0);
          end
          return;
        end
        column_block_in(held_block, cycle, lagging);
      end
      if (b.link != LINK_NONE) begin
        if (blocks != 0) restart_word(cycle, 1);
        emit(TOKEN_EVENT, b.link, '0, cycle, 0);
      end else if (is_bond_head(b)) begin
        held       = 1;
        held_block = b;
      end else begin
        column_block_in(b, cycle, lagging);
      end
    endfunction

    function void step(cycle_t c, int unsigned cycle);
      // A LINK value acts from the next cycle, and the cycle in which it takes
      // effect drops its block.
      bit x1 = c.lanes == LANES_X1 || c.lanes == lanes_e'(2'd3);
      bit now_active = x1_before && x1_earlier && c.locked[0] && !c.rst;
      x1_earlier = x1_before;
      x1_before  = x1;
      if (c.rst) begin
        active     = 0;
        held       = 0;
        blocks     = 0;
        x1_before  = 1;
        x1_earlier = 1;
        return;
      end
      if (active && !now_active) begin
        if (!c.locked[0]) losses++;
        restart_word(cycle, 1);
        held = 0;
      end
      active = now_active;
      if (active && c.valid[0]) block_in(c.blk[0], cycle, c.lagging);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Bonded links
  // ---------------------------------------------------------------------------
  // The ATE stream is a list of sets, one block per logical lane each. Every
  // physical lane then gets its own skew, elastic buffer insertions and
  // deletions, damage and lock events, and the drive cycle of every set on
  // every lane is kept. The model walks the sets in order of the cycle at
  // which their last block has arrived on every lane, and gives each expected
  // item that cycle plus the deskew latency.
  typedef enum {
    SET_WORD,
    SET_IDLE,
    SET_LINK,
    SET_BOND_HEAD,
    SET_BOND_TAIL,
    SET_SPLIT
  } set_kind_e;

  typedef struct {
    set_kind_e   kind;
    block_t      blk[NUM_LANES];
    int unsigned item;
    int unsigned word_part;
  } bset_t;

  typedef enum {
    ITEM_WORD,
    ITEM_IDLE,
    ITEM_LINK,
    ITEM_BOND,
    ITEM_SPLIT
  } item_kind_e;

  typedef struct {
    item_kind_e  kind;
    link_e       link;
    word_t       word;
    bit          good;
    int unsigned odd_lane;
    bit          slipped;
    bit          relaxed;
    int unsigned first_set;
    int unsigned last_set;
  } item_t;

  typedef struct {
    token_kind_e kind;
    link_e       evt;
    word_t       word;
    longint      cycle;
    bit          exact;
  } btoken_t;

  typedef enum {
    LANE_NONE,
    LANE_UNLOCK,
    LANE_STALL,
    LANE_REPEAT,
    LANE_SKIP
  } lane_event_e;

  typedef struct {
    lane_event_e kind;
    int unsigned lane;
    int unsigned before_set;
    int unsigned cycles;
  } lane_event_t;

  function automatic col_t plain_col();
    // Any column but an S column that could read as a BOND packet
    col_t col = random_col();
    if (col.kind == COL_S) col.data[15:8] = CMD_SCAN;
    return col;
  endfunction

  function automatic block_t damaged_block();
    block_t b = column_block(make_col(COL_E, COL_DATA_E), make_col(COL_E, COL_DATA_E));
    b.code_err = 1'b1;
    return b;
  endfunction

  class bond_stim;
    // Output of all phases
    cycle_t      cycles          [        $];
    btoken_t     tokens          [        $];
    int unsigned losses                       = 0;

    // Coverage
    int unsigned words                        = 0;
    int unsigned bonds_aligned                = 0;
    int unsigned bonds_rejected               = 0;
    int unsigned inserted                     = 0;
    int unsigned deleted                      = 0;
    int unsigned damaged                      = 0;
    int unsigned splits                       = 0;
    int unsigned partial_bonds                = 0;
    int unsigned lock_events                  = 0;
    int unsigned stalls                       = 0;
    int unsigned slips                        = 0;
    int unsigned slip_losses                  = 0;
    int unsigned max_skew_aligned             = 0;

    // Phase, following an x1 link
    lanes_e      mode                         = LANES_X1;
    int unsigned n                            = 4;
    int unsigned perm            [NUM_LANES];
    int unsigned skew            [NUM_LANES];
    bset_t       sets            [        $];
    item_t       items           [        $];
    lane_event_t events          [        $];
    int unsigned ins_permille                 = 0;
    int unsigned del_permille                 = 0;
    bit          aligned_at_end               = 0;
    bit          slip_pending                 = 0;
    bit          relax_pending                = 0;

    // Logical lane of every set block goes to physical lane perm[k]
    function void start_phase(lanes_e value, int unsigned max_skew, bit zero_and_max = 1);
      int unsigned order[NUM_LANES];
      mode = value;
      n    = value == LANES_X4 ? 4 : 2;
      sets.delete();
      items.delete();
      events.delete();
      slip_pending  = 0;
      relax_pending = 0;
      for (int unsigned k = 0; k < NUM_LANES; k++) order[k] = k;
      if (n == 4) order.shuffle();
      else if ($urandom_range(1)) begin
        order[0] = 1;
        order[1] = 0;
      end
      for (int unsigned k = 0; k < NUM_LANES; k++) begin
        perm[k] = order[k];
        skew[k] = $urandom_range(max_skew);
      end
      if (zero_and_max) begin
        int unsigned low = $urandom_range(n - 1);
        skew[perm[low]]       = 0;
        skew[perm[(low+1)%n]] = max_skew;
      end
    endfunction

    function void add_set(set_kind_e kind, block_t blk[NUM_LANES], int unsigned part = 0);
      bset_t s;
      s.kind      = kind;
      s.blk       = blk;
      s.item      = items.size();
      s.word_part = part;
      sets.push_back(s);
    endfunction

    function void new_item(item_kind_e kind, link_e link, word_t word, bit good,
                           int unsigned first);
      item_t it;
      it.kind     = kind;
      it.link     = link;
      it.word     = word;
      it.good     = good;
      it.odd_lane = NUM_LANES;
      it.slipped  = 0;
      it.relaxed  = relax_pending;
      // The first BOND or link-word set after a slip finds the lane out of place
      if (kind inside {ITEM_BOND, ITEM_LINK}) begin
        it.slipped   = slip_pending;
        slip_pending = 0;
      end
      it.first_set = first;
      it.last_set  = sets.size() - 1;
      items.push_back(it);
    endfunction

    function void add_word();
      word_t       w;
      block_t      blk                 [NUM_LANES];
      int unsigned first = sets.size();
      for (int unsigned c = 0; c < WORD_COLS; c++) w[c] = plain_col();
      // Block b of the word goes to logical lane b mod n as its block b / n
      for (int unsigned part = 0; part < WORD_BLOCKS / n; part++) begin
        for (int unsigned k = 0; k < n; k++) begin
          int unsigned b = part * n + k;
          blk[k] = column_block(w[2*b], w[2*b+1]);
        end
        add_set(SET_WORD, blk, part);
      end
      new_item(ITEM_WORD, LINK_NONE, w, 1, first);
    endfunction

    // damaged_lane below n puts a damaged block on that logical lane
    function void add_idle(int unsigned damaged_lane = NUM_LANES);
      block_t blk[NUM_LANES];
      for (int unsigned k = 0; k < NUM_LANES; k++) begin
        blk[k] = k == damaged_lane ? damaged_block() : link_block(LINK_IDLE);
      end
      if (damaged_lane < n) damaged++;
      add_set(SET_IDLE, blk);
      new_item(ITEM_IDLE, LINK_NONE, '0, 1, sets.size() - 1);
    endfunction

    function void add_link(link_e link = LINK_NONE);
      block_t blk[NUM_LANES];
      if (link == LINK_NONE) link = link_e'($urandom_range(LINK_CLEAR, LINK_XOFF));
      for (int unsigned k = 0; k < NUM_LANES; k++) blk[k] = link_block(link);
      add_set(SET_LINK, blk);
      new_item(ITEM_LINK, link, '0, 1, sets.size() - 1);
    endfunction

    // A link word on every lane but one, which carries a data block
    function void add_split();
      block_t      blk                                                   [NUM_LANES];
      link_e       link = link_e'($urandom_range(LINK_CLEAR, LINK_XOFF));
      int unsigned odd = $urandom_range(n - 1);
      for (int unsigned k = 0; k < NUM_LANES; k++) begin
        blk[k] = k == odd ? column_block(plain_col(), plain_col()) : link_block(link);
      end
      splits++;
      add_set(SET_SPLIT, blk);
      new_item(ITEM_SPLIT, LINK_NONE, '0, 0, sets.size() - 1);
    endfunction

    // fields[k] is the LANE field sent on logical lane k
    function void add_bond_fields(int unsigned fields[NUM_LANES], bit good,
                                  int unsigned bad_crc_lane = NUM_LANES);
      block_t      head                [NUM_LANES];
      block_t      tail                [NUM_LANES];
      int unsigned first = sets.size();
      for (int unsigned k = 0; k < NUM_LANES; k++) begin
        logic [ 7:0] lane = 8'(fields[k]);
        logic [31:0] crc = bond_crc(lane);
        if (k == bad_crc_lane) crc ^= 32'(1) << $urandom_range(31);
        head[k] =
            column_block(make_col(COL_S, {lane, 8'h00, CMD_BOND, CHAR_SOP}), make_col(COL_D, crc));
        tail[k] = column_block(make_col(COL_T, COL_DATA_T), make_col(COL_P, COL_DATA_P));
      end
      add_set(SET_BOND_HEAD, head);
      add_set(SET_BOND_TAIL, tail);
      new_item(ITEM_BOND, LINK_NONE, '0, good, first);
    endfunction

    function void add_bond();
      int unsigned fields[NUM_LANES];
      for (int unsigned k = 0; k < NUM_LANES; k++) fields[k] = k;
      add_bond_fields(fields, 1);
    endfunction

    // Two lanes carry the same LANE number
    function void add_bond_repeated();
      int unsigned fields[NUM_LANES];
      int unsigned a = $urandom_range(n - 1);
      int unsigned b = (a + 1 + $urandom_range(n - 2)) % n;
      for (int unsigned k = 0; k < NUM_LANES; k++) fields[k] = k;
      fields[a] = b;
      add_bond_fields(fields, 0);
    endfunction

    // One logical lane carries two data blocks instead of its BOND packet
    function void add_bond_partial();
      int unsigned fields[NUM_LANES];
      int unsigned odd = $urandom_range(n - 1);
      for (int unsigned k = 0; k < NUM_LANES; k++) fields[k] = k;
      add_bond_fields(fields, 0);
      sets[sets.size()-2].blk[odd]   = column_block(plain_col(), plain_col());
      sets[sets.size()-1].blk[odd]   = column_block(plain_col(), plain_col());
      items[items.size()-1].odd_lane = odd;
      partial_bonds++;
    endfunction

    function void add_bond_bad_crc();
      int unsigned fields[NUM_LANES];
      for (int unsigned k = 0; k < NUM_LANES; k++) fields[k] = k;
      add_bond_fields(fields, 0, $urandom_range(n - 1));
    endfunction

    function void add_random(int unsigned count, int unsigned idle_pct = 8,
                             int unsigned link_pct = 6);
      repeat (count) begin
        int unsigned pick = $urandom_range(99);
        if (pick < idle_pct) begin
          repeat ($urandom_range(3, 1)) add_idle();
        end else if (pick < idle_pct + link_pct) begin
          add_link();
        end else begin
          add_word();
        end
      end
    endfunction

    function int unsigned latest_logical();
      int unsigned best = 0;
      for (int unsigned k = 1; k < n; k++) if (skew[perm[k]] > skew[perm[best]]) best = k;
      return best;
    endfunction

    function int unsigned logical_of(int unsigned physical);
      for (int unsigned k = 0; k < n; k++) if (perm[k] == physical) return k;
      return 0;
    endfunction

    // physical lane of logical lane k
    function void lane_event(lane_event_e kind, int unsigned logical, int unsigned cycles_held);
      lane_event_t e;
      e.kind       = kind;
      e.lane       = perm[logical];
      e.before_set = sets.size();
      e.cycles     = cycles_held;
      events.push_back(e);
      if (kind == LANE_UNLOCK) lock_events++;
      else if (kind == LANE_STALL) stalls++;
      else begin
        slips++;
        slip_pending  = 1;
        relax_pending = 1;
      end
    endfunction

    // One lane repeats or skips whole IDLE blocks inside a run of IDLE sets,
    // as a lane does whose delay changes by that many blocks. After the loss
    // the lane that is now ahead drops the difference at two blocks a cycle,
    // which can start only when the latest lane reaches the broken set, so
    // items may come late until a run of IDLE sets has drained the excess.
    function void add_slip(lane_event_e kind, int unsigned logical, int unsigned blocks);
      relax_pending = 0;
      repeat (2) add_idle();
      lane_event(kind, logical, blocks);
      repeat (2 * blocks + 4) add_idle();
    endfunction

    // -------------------------------------------------------------------------
    // Schedule of one phase
    // -------------------------------------------------------------------------
    function void finish_phase(bit expect_bonds_feasible = 1);
      int unsigned start = cycles.size();
      longint      drive                 [NUM_LANES] [$];
      cycle_t      lane_cycles           [NUM_LANES] [$];
      bit          lane_locked           [NUM_LANES] [$];
      int          shift                 [NUM_LANES];
      int unsigned holdoff               [NUM_LANES];
      longint      disrupt_at            [        $];
      bit          disrupt_exact         [        $];
      int unsigned total = 0;

      for (int unsigned p = 0; p < NUM_LANES; p++) begin
        shift[p]   = 0;
        holdoff[p] = 0;
      end

      // Per physical lane block sequence
      for (int unsigned k = 0; k < n; k++) begin
        int unsigned p = perm[k];
        bit          mark = 0;
        repeat (skew[p]) begin
          cycle_t c = '0;
          c.valid[p] = 1'b1;
          c.blk[p]   = column_block(plain_col(), plain_col());
          lane_cycles[p].push_back(c);
          lane_locked[p].push_back(1);
        end
        for (int unsigned s = 0; s < sets.size(); s++) begin
          block_t b = sets[s].blk[k];

          // Lane events just ahead of this set
          foreach (events[e]) begin
            if (events[e].lane == p && events[e].before_set == s
                && events[e].kind inside {LANE_REPEAT, LANE_SKIP}) begin
              // Repeated blocks are sent IDLE without a mark, skipped sets are lost
              if (events[e].kind == LANE_REPEAT) begin
                repeat (events[e].cycles) begin
                  cycle_t c = '0;
                  c.valid[p] = 1'b1;
                  c.blk[p]   = link_block(LINK_IDLE);
                  lane_cycles[p].push_back(c);
                  lane_locked[p].push_back(1);
                end
              end else begin
                for (int unsigned j = 0; j < events[e].cycles && s < sets.size(); j++) begin
                  drive[p].push_back(-1);
                  s++;
                end
              end
            end else if (events[e].lane == p && events[e].before_set == s) begin
              int unsigned skip = 0;
              // A stall is felt once the blocks ahead of it are out
              disrupt_at.push_back(
                  start + lane_cycles[p].size()
                                   + (events[e].kind == LANE_STALL ? LATENCY_BONDED : 0));
              disrupt_exact.push_back(events[e].kind == LANE_UNLOCK);
              repeat (events[e].cycles) begin
                cycle_t c = '0;
                lane_cycles[p].push_back(c);
                lane_locked[p].push_back(events[e].kind != LANE_UNLOCK);
                if (events[e].kind == LANE_UNLOCK) skip++;
              end
              // Sets sent while the lane was down are lost to it
              while (skip > 0 && s < sets.size()) begin
                drive[p].push_back(-1);
                s++;
                skip--;
              end
              mark = 0;
            end
          end
          if (s >= sets.size()) break;
          b = sets[s].blk[k];

          // An inserted IDLE ahead of the block, at most two ahead of the others
          if (ins_permille != 0 && $urandom_range(999) < ins_permille) begin
            int min_shift = shift[perm[0]];
            for (int unsigned j = 1; j < n; j++)
            if (shift[perm[j]] < min_shift) min_shift = shift[perm[j]];
            if (shift[p] - min_shift < 2) begin
              cycle_t c = '0;
              c.valid[p]         = 1'b1;
              c.blk[p]           = link_block(LINK_IDLE);
              c.blk[p].eb_insert = 1'b1;
              lane_cycles[p].push_back(c);
              lane_locked[p].push_back(1);
              shift[p]++;
              inserted++;
            end
          end

          // A sent IDLE deleted, its mark on the next block
          if (holdoff[p] != 0) holdoff[p]--;
          if (del_permille != 0 && b.link == LINK_IDLE && holdoff[p] == 0 && $urandom_range(
                  999
              ) < del_permille) begin
            int max_shift = shift[perm[0]];
            for (int unsigned j = 1; j < n; j++)
            if (shift[perm[j]] > max_shift) max_shift = shift[perm[j]];
            if (max_shift - shift[p] < 2) begin
              drive[p].push_back(-1);
              mark = 1;
              holdoff[p] = 16;
              shift[p]--;
              deleted++;
              continue;
            end
          end

          begin
            cycle_t c = '0;
            c.valid[p]         = 1'b1;
            c.blk[p]           = b;
            c.blk[p].eb_delete = mark;
            mark               = 0;
            drive[p].push_back(start + lane_cycles[p].size());
            lane_cycles[p].push_back(c);
            lane_locked[p].push_back(1);
          end
        end
        if (lane_cycles[p].size() > total) total = lane_cycles[p].size();
      end

      // Merge the lanes into cycles
      for (int unsigned t = 0; t < total + 8; t++) begin
        cycle_t c = '0;
        c.lanes = mode;
        for (int unsigned p = 0; p < NUM_LANES; p++) begin
          c.locked[p] = 1'b1;
          if (t < lane_cycles[p].size()) begin
            c.valid[p]  = lane_cycles[p][t].valid[p];
            c.blk[p]    = lane_cycles[p][t].blk[p];
            c.locked[p] = lane_locked[p][t];
          end else begin
            c.blk[p] = link_block(LINK_IDLE);
          end
        end
        cycles.push_back(c);
      end

      model_phase(drive, disrupt_at, disrupt_exact, expect_bonds_feasible);
    endfunction

    // -------------------------------------------------------------------------
    // Model of one phase
    // -------------------------------------------------------------------------
    function void push_token(token_kind_e kind, link_e evt, word_t word, longint cycle, bit exact);
      btoken_t t;
      t.kind  = kind;
      t.evt   = evt;
      t.word  = word;
      t.cycle = cycle;
      t.exact = exact;
      tokens.push_back(t);
    endfunction

    function void model_phase(longint drive[NUM_LANES][$], longint disrupt_at[$],
                              bit disrupt_exact[$], bit feasible);
      // Keys are twice the output cycle; a disruption at cycle c sorts after
      // every item that is out by cycle c and ahead of the rest
      typedef struct {
        longint key;
        int     item;
        int     disrupt;
      } ev_t;
      ev_t    evs         [$];
      bit     aligned = 0;
      longint spread;

      foreach (items[i]) begin
        ev_t    e;
        longint ready = 0;
        bit     lost = 0;
        for (int unsigned s = items[i].first_set; s <= items[i].last_set; s++) begin
          for (int unsigned k = 0; k < n; k++) begin
            longint d = drive[perm[k]][s];
            // The lane without its BOND packet counts with its first block
            if (k == items[i].odd_lane && s == items[i].last_set) continue;
            // IDLE deleted by one lane stays an IDLE set
            if (d < 0 && items[i].kind != ITEM_IDLE) lost = 1;
            if (d > ready) ready = d;
          end
        end
        if (lost) continue;
        e.key     = 2 * (ready + LATENCY_BONDED);
        e.item    = i;
        e.disrupt = -1;
        evs.push_back(e);
      end
      foreach (disrupt_at[d]) begin
        ev_t e;
        e.key     = 2 * disrupt_at[d] + 1;
        e.item    = -1;
        e.disrupt = d;
        evs.push_back(e);
      end
      evs.sort() with (item.key);

      spread = 0;
      for (int unsigned k = 0; k < n; k++) if (skew[perm[k]] > spread) spread = skew[perm[k]];

      foreach (evs[i]) begin
        longint cycle = evs[i].key / 2;
        if (evs[i].item < 0) begin
          if (aligned) begin
            push_token(TOKEN_BREAK, LINK_NONE, '0, (evs[i].key - 1) / 2 + 1,
                       disrupt_exact[evs[i].disrupt]);
            losses++;
            aligned = 0;
          end
          continue;
        end
        case (items[evs[i].item].kind)
          ITEM_WORD: begin
            if (aligned) begin
              push_token(TOKEN_WORD, LINK_NONE, items[evs[i].item].word, cycle,
                         !items[evs[i].item].relaxed);
              words++;
            end
          end
          ITEM_LINK: begin
            if (aligned && items[evs[i].item].slipped) begin
              push_token(TOKEN_BREAK, LINK_NONE, '0, cycle, 0);
              losses++;
              slip_losses++;
              aligned = 0;
            end else if (aligned) begin
              push_token(TOKEN_EVENT, items[evs[i].item].link, '0, cycle,
                         !items[evs[i].item].relaxed);
            end
          end
          ITEM_SPLIT: begin
            if (aligned) begin
              push_token(TOKEN_BREAK, LINK_NONE, '0, cycle, 1);
              losses++;
              aligned = 0;
            end
          end
          ITEM_BOND: begin
            if (aligned && items[evs[i].item].slipped) begin
              push_token(TOKEN_BREAK, LINK_NONE, '0, cycle, 0);
              losses++;
              slip_losses++;
              aligned = 0;
            end
            if (items[evs[i].item].good && feasible) begin
              push_token(TOKEN_EVENT, LINK_BOND, '0, cycle, !items[evs[i].item].relaxed);
              if (!aligned && spread > max_skew_aligned) max_skew_aligned = spread;
              aligned = 1;
              bonds_aligned++;
            end else begin
              bonds_rejected++;
              if (aligned) begin
                push_token(TOKEN_BREAK, LINK_NONE, '0, cycle, 1);
                losses++;
                aligned = 0;
              end
            end
          end
          default: ;
        endcase
      end
      aligned_at_end = aligned;
    endfunction

    // Gap cycles with no blocks, then a LINK value or a core reset
    function void link_change(lanes_e value, bit core_rst);
      repeat (4) begin
        cycle_t c = '0;
        c.lanes  = mode;
        c.locked = '1;
        cycles.push_back(c);
      end
      if (core_rst) begin
        // Lanes stay unlocked until the new LINK value has taken effect, so
        // that x1 does not align in between
        repeat (3) begin
          cycle_t c = '0;
          c.rst   = 1'b1;
          c.lanes = value;
          cycles.push_back(c);
        end
        repeat (3) begin
          cycle_t c = '0;
          c.lanes = value;
          cycles.push_back(c);
        end
      end else if (aligned_at_end) begin
        // The LINK change breaks the stream two cycles after it is driven
        push_token(TOKEN_BREAK, LINK_NONE, '0, cycles.size() + 2, 1);
      end
      aligned_at_end = 0;
      repeat (6) begin
        cycle_t c = '0;
        c.lanes  = value;
        c.locked = '1;
        cycles.push_back(c);
      end
      mode = value;
    endfunction
  endclass

endpackage
