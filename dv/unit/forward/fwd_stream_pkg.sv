// =============================================================================
// fwd_stream_pkg.sv : forwarded stream source and its expected items
// =============================================================================
package fwd_stream_pkg;
  import ppr_pkg::*;

  // ---------------------------------------------------------------------------
  // Expected forwarder output
  // ---------------------------------------------------------------------------
  // One item as the forwarder must hand it on: a word of forwarded columns
  // with everything else P, an event ahead of it, or both.
  typedef struct {
    bit     valid;
    word_t  word;
    link_e  evt;
    bit     open;
    bit     close;     // the E and T word inserted ahead of a CLEAR or restart
    bit     waited;    // shown at the output and not taken
    longint in_cycle;  // cycle of the input that produced it
  } exp_item_t;

  // One input column with what the forwarder must make of it
  typedef struct {
    col_t col;
    bit   fwd;
    col_t exp;
    int   pkt;      // packet number, -1 outside packets
    int   pos;      // column within the packet
    bit   fwd_pkt;  // the packet was forwarded from its S
    bit   cut;      // first column lost by a forwarded packet
  } stream_col_t;

  function automatic col_t make_col(col_kind_e kind, logic [31:0] data);
    col_t c;
    c.kind = kind;
    c.data = data;
    return c;
  endfunction

  function automatic col_t fill_col();
    return make_col(COL_P, COL_DATA_P);
  endfunction

  function automatic string word_text(word_t w);
    string s = "";
    for (int c = 0; c < WORD_COLS; c++) begin
      case (w[c].kind)
        COL_D:   s = {s, $sformatf("D%08h ", w[c].data)};
        COL_S:   s = {s, $sformatf("S%08h ", w[c].data)};
        COL_T:   s = {s, "T "};
        COL_P:   s = {s, "P "};
        default: s = {s, "E "};
      endcase
    end
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Source
  // ---------------------------------------------------------------------------
  // Builds the column stream packet by packet, then words, link events and
  // gaps with the timing a receiver in x1, x2 or x4 gives them: a word after
  // its 4, 2 or 1 cycles of blocks, a link event in its own cycle, a BOND
  // token in the first of its two cycles, a removed IDLE as an empty cycle.
  class fwd_source;
    // Mix, in parts per thousand
    int unsigned fwd_permille         = 600;
    int unsigned gap_permille         = 30;
    int unsigned flow_permille        = 10;
    int unsigned clear_permille       = 0;
    int unsigned bond_permille        = 0;
    int unsigned break_permille       = 0;
    int unsigned cut_permille         = 0;
    int unsigned attach_permille      = 0;
    int unsigned squeeze_permille     = 0;
    int unsigned long_permille        = 50;
    int unsigned fill_max             = 12;
    int unsigned cycles_per_word      = 1;
    int unsigned gap_max              = 0;
    bit          events_on            = 1;

    // Expected output and counters
    exp_item_t   expected        [$];
    longint      cycle                = 0;
    int unsigned packets              = 0;
    int unsigned fwd_packets          = 0;
    int unsigned fwd_starts           = 0;
    int unsigned clears_open          = 0;
    int unsigned breaks_open          = 0;
    int unsigned cuts                 = 0;
    int unsigned cut_t_only           = 0;
    int unsigned tail_closes          = 0;
    int unsigned events               = 0;
    int unsigned attached             = 0;
    int unsigned words                = 0;
    link_e       event_log       [$];
    link_e       inject          [$];

    stream_col_t cols            [$];
    int          next_pkt             = 0;
    int unsigned since_start          = 8;
    bit          exp_open             = 0;
    bit          exp_sop_tail         = 0;
    int          exp_sop_col          = 0;
    int unsigned kept_fill            = 0;
    int unsigned spacing_fill         = 0;
    int unsigned squeezed             = 0;
    int unsigned busy                 = 0;
    fwd_word_t   pending;
    bit          pending_valid        = 0;
    bit          flow_state           = 0;
    longint      last_gap             = 0;

    function new();
      pending = '0;
    endfunction

    // Packet columns with their expected output
    function void add_packet();
      int unsigned len;
      int unsigned fill;
      bit          fwd = $urandom_range(999) < fwd_permille;
      int unsigned cut = 0;
      bit          cut_new_packet = 0;
      int          pkt = next_pkt++;

      if ($urandom_range(999) < long_permille) len = $urandom_range(300, 40);
      else len = $urandom_range(12, 3);

      // P fill keeps packet starts at least eight columns apart
      fill = $urandom_range(fill_max);
      if (since_start + fill < 8) fill = 8 - since_start;
      for (int unsigned i = 0; i < fill; i++) begin
        stream_col_t f;
        f.col     = fill_col();
        f.fwd     = 0;
        f.exp     = fill_col();
        f.pkt     = -1;
        f.pos     = 0;
        f.fwd_pkt = 0;
        f.cut     = 0;
        cols.push_back(f);
      end

      // A forwarded packet can lose its tail to an oversize cut or to an S
      // that starts a packet this device keeps
      if (fwd && len >= 6 && $urandom_range(999) < cut_permille) begin
        cut            = $urandom_range(len - 3, 1);
        cut_new_packet = $urandom_range(1);
        cuts++;
      end

      for (int unsigned i = 0; i < len; i++) begin
        stream_col_t c;
        c.pkt     = pkt;
        c.pos     = i;
        c.fwd_pkt = fwd;
        if (i == 0)
          c.col = make_col(
              COL_S, {8'($urandom), 8'($urandom), 8'h80 | 8'($urandom_range(7)), CHAR_SOP}
          );
        else if (i == len - 1) c.col = make_col(COL_T, COL_DATA_T);
        else c.col = make_col(COL_D, $urandom);
        if (cut != 0 && i == cut && cut_new_packet)
          c.col = make_col(COL_S, {16'($urandom), 16'h04FB});
        c.fwd = fwd && (cut == 0 || i < cut);
        c.exp = c.fwd ? c.col : fill_col();
        c.cut = cut != 0 && i == cut;
        if (c.cut) c.exp = make_col(COL_E, COL_DATA_E);
        if (cut != 0 && i == cut + 1) c.exp = make_col(COL_T, COL_DATA_T);
        cols.push_back(c);
      end
      since_start = len;
      packets++;
      if (fwd) fwd_packets++;
    endfunction

    // The rest of the packet in progress is dropped upstream
    function void drop_open_packet();
      int pkt;
      if (cols.size() == 0 || cols[0].pkt < 0 || cols[0].pos == 0) return;
      pkt = cols[0].pkt;
      foreach (cols[i]) begin
        if (cols[i].pkt != pkt) break;
        cols[i].col = fill_col();
        cols[i].fwd = 0;
        cols[i].exp = fill_col();
        cols[i].pkt = -1;
      end
    endfunction

    // The fill ahead of the next packet is lost with a partial word at the
    // link word, so its S may follow the last one by fewer than eight columns
    function void squeeze_fill();
      if ($urandom_range(999) >= squeeze_permille) return;
      if (cols.size() == 0 || cols[0].pkt >= 0) return;
      while (cols.size() != 0 && cols[0].pkt < 0) void'(cols.pop_front());
      squeezed++;
    endfunction

    // Close word needed ahead of a restart: E and T, or T after a cut's E
    function bit close_needed(output bit t_only);
      t_only = 0;
      if (!exp_open) return 0;
      t_only = cols.size() != 0 && cols[0].exp.kind == COL_T && cols[0].pkt >= 0 && !cols[0].fwd;
      return 1;
    endfunction

    // A close goes into the last two columns of the word ahead while that word
    // is still held in the forwarder, is the last item and has not waited at
    // the output, and when an item follows to carry it
    function bit place_in_tail(bit t_only, bit carrier);
      int last = expected.size() - 1;
      if (t_only || !carrier || last < 0) return 0;
      if (!expected[last].valid || !expected[last].open || expected[last].waited) return 0;
      if (expected[last].word[WORD_COLS-1].kind == COL_S) return 0;
      if (expected[last].word[WORD_COLS-2].kind == COL_S) return 0;
      expected[last].word[WORD_COLS-2] = make_col(COL_E, COL_DATA_E);
      expected[last].word[WORD_COLS-1] = make_col(COL_T, COL_DATA_T);
      exp_open = 0;
      tail_closes++;
      return 1;
    endfunction

    // Whether the next word gives an item of its own
    function bit next_word_shows();
      while (cols.size() < WORD_COLS) add_packet();
      if (exp_sop_tail) return 1;
      for (int c = 0; c < WORD_COLS; c++) if (cols[c].exp.kind != COL_P) return 1;
      return 0;
    endfunction

    // A forwarded S in the next word, with column 0 forwarded, ends the open
    // packet downstream too
    function bit next_word_cuts();
      bit cuts = 0;
      while (cols.size() < WORD_COLS) add_packet();
      for (int c = 0; c < WORD_COLS; c++) begin
        if (cols[c].pkt >= 0 && cols[c].pos == 0) cuts = cols[c].fwd;
      end
      return cuts && cols[0].fwd;
    endfunction

    function void push_close(bit t_only, longint at);
      exp_item_t it;
      it.valid = 1;
      foreach (it.word[c]) it.word[c] = fill_col();
      if (t_only) begin
        it.word[0] = make_col(COL_T, COL_DATA_T);
        cut_t_only++;
      end else begin
        it.word[0] = make_col(COL_E, COL_DATA_E);
        it.word[1] = make_col(COL_T, COL_DATA_T);
      end
      it.evt      = LINK_NONE;
      it.open     = 0;
      it.close    = 1;
      it.waited   = 0;
      it.in_cycle = at;
      expected.push_back(it);
      exp_open     = 0;
      exp_sop_tail = 0;
    endfunction

    // Next word from the column stream, filling fwd_word_t and the expectation
    function void take_word(ref fwd_word_t in, output exp_item_t it, output bit any);
      bit [WORD_COLS-1:0] starts = '0;
      any = 0;
      while (cols.size() < WORD_COLS) add_packet();
      in.frm.valid = 1;
      it.valid     = 0;
      for (int c = 0; c < WORD_COLS; c++) begin
        stream_col_t sc = cols.pop_front();
        in.frm.word[c] = sc.col;
        in.fwd[c]      = sc.fwd;
        in.frm.pkt[c]  = sc.pkt >= 0;
        if (sc.pkt >= 0 && sc.pos == 0) begin
          in.frm.sop     = 1'b1;
          in.frm.sop_col = COL_IDX_BITS'(c);
        end
        it.word[c] = sc.exp;
        // A block cannot carry S and E, so a cut right after an S in the
        // first column of a block gives S, one data column, then E and T
        if (sc.cut && c % 2 == 1 && it.word[c-1].kind == COL_S) begin
          it.word[c]  = make_col(COL_D, '0);
          cols[0].exp = make_col(COL_E, COL_DATA_E);
          cols[1].exp = make_col(COL_T, COL_DATA_T);
        end
        if (sc.fwd && sc.pos == 0) fwd_starts++;
        starts[c] = sc.fwd && sc.pkt >= 0 && sc.pos == 0 && sc.exp.kind == COL_S;
        if (sc.exp.kind != COL_P) begin
          any = 1;
          if (sc.exp.kind == COL_S) exp_open = 1;
          if (sc.exp.kind == COL_T) exp_open = 0;
        end
      end
      // A word with nothing forwarded still goes out as fill when the word
      // before it has an S after column 0, so that starts stay eight apart
      if (!any && exp_sop_tail) begin
        any = 1;
        kept_fill++;
      end
      // An S less than eight columns after the last one sent gets a fill word
      // ahead of its item
      if (any && exp_sop_tail) begin
        bit early = 0;
        for (int c = 0; c < exp_sop_col; c++) if (starts[c]) early = 1;
        if (early) begin
          exp_item_t f;
          f.valid = 1;
          foreach (f.word[c]) f.word[c] = fill_col();
          f.evt      = LINK_NONE;
          f.open     = 0;
          f.close    = 1;
          f.waited   = 0;
          f.in_cycle = cycle + cycles_per_word - 1;
          expected.push_back(f);
          spacing_fill++;
        end
      end
      if (any) begin
        exp_sop_tail = 0;
        exp_sop_col  = 0;
        for (int c = 1; c < WORD_COLS; c++) begin
          if (starts[c]) begin
            exp_sop_tail = 1;
            exp_sop_col  = c;
          end
        end
      end
      it.valid = any;
      words++;
    endfunction

    function link_e pick_event();
      int unsigned r = $urandom_range(999);
      int unsigned total = flow_permille + clear_permille + bond_permille + break_permille;
      bit          t_only;
      if (inject.size() != 0) return inject.pop_front();
      if (!events_on) return LINK_NONE;
      // A cut whose T waits for the next word is a rare place for a restart
      if (clear_permille != 0 && close_needed(t_only) && t_only && $urandom_range(3) == 0) begin
        return $urandom_range(1) ? LINK_CLEAR : LINK_IDLE;
      end
      if (r >= total) return LINK_NONE;
      if (r < flow_permille) begin
        flow_state = !flow_state;
        return flow_state ? LINK_XOFF : LINK_XON;
      end
      if (r < flow_permille + clear_permille) return LINK_CLEAR;
      if (r < flow_permille + clear_permille + bond_permille) return LINK_BOND;
      return LINK_IDLE;  // stands for a break
    endfunction

    // One cycle of input
    function fwd_word_t next_cycle();
      fwd_word_t in = '0;
      cycle++;
      if (busy != 0) begin
        busy--;
        if (busy == 0 && pending_valid) begin
          pending_valid = 0;
          return pending;
        end
        return in;
      end

      // Removed IDLE, at least at the ATE's minimum rate when one is set
      if (inject.size() == 0 && ($urandom_range(
              999
          ) < gap_permille || (gap_max != 0 && cycle - last_gap >= gap_max))) begin
        last_gap = cycle;
        return in;
      end

      begin
        link_e     evt = pick_event();
        exp_item_t it;
        bit        any;
        bit        t_only;

        if (evt == LINK_IDLE) begin
          // Restart, which closes a forwarded packet in progress ahead of
          // the word that may come with it
          bit attach = $urandom_range(999) < attach_permille;
          in.frm.abort = exp_open || (cols.size() != 0 && cols[0].pkt >= 0 && cols[0].pos != 0);
          if (close_needed(t_only)) begin
            breaks_open++;
            drop_open_packet();
            squeeze_fill();
            if (!place_in_tail(t_only, attach && next_word_shows())) begin
              if (attach && next_word_cuts()) exp_open = 0;
              else push_close(t_only, cycle + (attach ? cycles_per_word - 1 : 0));
            end
          end else begin
            drop_open_packet();
            squeeze_fill();
          end
          if (attach && in.frm.abort) begin
            attached++;
            take_word(in, it, any);
            if (any) begin
              it.evt      = LINK_NONE;
              it.open     = exp_open;
              it.close    = 0;
              it.waited   = 0;
              it.in_cycle = cycle + cycles_per_word - 1;
              expected.push_back(it);
            end
            return delay(in, cycles_per_word);
          end
          return in;
        end

        if (evt != LINK_NONE) begin
          bit attach = $urandom_range(999) < attach_permille;
          events++;
          event_log.push_back(evt);
          if (evt == LINK_CLEAR) begin
            // Every receiver downstream drops the packet at the CLEAR
            if (close_needed(t_only)) begin
              clears_open++;
              void'(place_in_tail(t_only, 1));
              exp_open = 0;
            end
            drop_open_packet();
            squeeze_fill();
          end
          in.frm.evt = evt;
          if (attach) begin
            int unsigned fills = spacing_fill;
            attached++;
            take_word(in, it, any);
            it.evt = evt;
            // A fill word that spaces the start goes out with the event
            if (spacing_fill != fills) begin
              expected[$].evt = evt;
              it.evt          = LINK_NONE;
            end
            it.open     = exp_open;
            it.close    = 0;
            it.waited   = 0;
            it.in_cycle = cycle + cycles_per_word - 1;
            expected.push_back(it);
            return delay(in, cycles_per_word);
          end
          it.valid = 0;
          foreach (it.word[c]) it.word[c] = fill_col();
          it.evt      = evt;
          it.open     = exp_open;
          it.close    = 0;
          it.waited   = 0;
          it.in_cycle = cycle;
          expected.push_back(it);
          if (evt == LINK_BOND) busy = 1;
          return in;
        end

        take_word(in, it, any);
        if (any) begin
          it.evt      = LINK_NONE;
          it.open     = exp_open;
          it.close    = 0;
          it.waited   = 0;
          it.in_cycle = cycle + cycles_per_word - 1;
          expected.push_back(it);
        end
        return delay(in, cycles_per_word);
      end
    endfunction

    // The input appears in the last cycle of its blocks
    function fwd_word_t delay(fwd_word_t in, int unsigned blocks);
      if (blocks <= 1) return in;
      pending       = in;
      pending_valid = 1;
      busy          = blocks - 1;
      return fwd_word_t'('0);
    endfunction

    // True when no packet is in progress, so the input may pause for good
    function bit at_boundary();
      return busy == 0 && !exp_open && (cols.size() == 0 || cols[0].pkt < 0 || cols[0].pos == 0);
    endfunction

    // Forgets everything after a reset of the device
    function void reset();
      cols.delete();
      expected.delete();
      exp_open      = 0;
      exp_sop_tail  = 0;
      exp_sop_col   = 0;
      busy          = 0;
      pending_valid = 0;
      since_start   = 8;
    endfunction
  endclass

endpackage
