// =============================================================================
// deskew_tb_pkg.sv : x1 block stimulus and reference model
// =============================================================================
package deskew_tb_pkg;
  import ppr_pkg::*;

  import "DPI-C" function int unsigned ppr_crc32_col(
    input int unsigned crc,
    input int unsigned col,
    input int n
  );

  localparam int unsigned WORD_BLOCKS = WORD_COLS / BLOCK_COLS;
  localparam int unsigned DRAIN = 4;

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

endpackage
