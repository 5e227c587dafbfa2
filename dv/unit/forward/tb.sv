// =============================================================================
// tb.sv : forwarder against the stream model, default and lean builds
// =============================================================================
`timescale 1ns / 1ps

module tb;
  import ppr_pkg::*;
  import fwd_stream_pkg::*;

  localparam int unsigned PASS_LATENCY = 1;
  localparam int unsigned FIFO_WORDS = CFG_DEFAULT.fwd_fifo_words;
  localparam int unsigned MIN_CHECKS = 40000;
  localparam longint MAX_CYCLES = 400_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and forwarders
  // ---------------------------------------------------------------------------
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  fwd_word_t       fwd_in = '0;

  logic            out_valid;
  fwd_out_t        out;
  logic            out_ready = 1'b1;
  logic      [8:0] fifo_free;
  logic            discard;
  logic      [1:0] slot_close;
  logic            slot_close_ok = 1'b0;

  logic            lean_valid;
  fwd_out_t        lean_out;
  logic            lean_ready = 1'b1;
  logic      [8:0] lean_free;
  logic            lean_discard;

  always #1.28 clk = ~clk;
  initial #0.5 rst_n = 1'b0;

  ppr_forward #(
      .CFG(CFG_DEFAULT)
  ) dut (
      .core_clk     (clk),
      .core_rst_n   (rst_n),
      .fwd_in       (fwd_in),
      .out_valid    (out_valid),
      .out          (out),
      .out_ready    (out_ready),
      .fifo_free    (fifo_free),
      .slot_close   (slot_close),
      .slot_close_ok(slot_close_ok),
      .discard      (discard)
  );

  ppr_forward #(
      .CFG(CFG_LEAN)
  ) lean (
      .core_clk  (clk),
      .core_rst_n(rst_n),
      .fwd_in    (fwd_in),
      .out_valid (lean_valid),
      .out       (lean_out),
      .out_ready (lean_ready),
      .fifo_free (lean_free),
      .discard   (lean_discard)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // The cycle count moves just after each edge, so an output taken at the edge
  // after the one that took its input shows a latency of one.
  fwd_source   src;
  link_e       lean_expected         [$];
  int unsigned errors = 0;
  longint      checks = 0;
  longint      cycle = 0;
  bit          check_latency = 0;
  int unsigned latency_min = '1;
  int unsigned latency_max = 0;
  longint      latency_words = 0;
  int unsigned out_words = 0;
  int unsigned close_words = 0;
  int unsigned discards = 0;
  int unsigned lean_events = 0;
  int unsigned min_free = FIFO_WORDS;
  int unsigned fwd_starts = 0;
  longint      out_col = 0;
  longint      last_start = -8;
  bit          out_open = 0;
  bit          directed_mode = 0;
  bit          slot_word = 0;
  int unsigned slot_age = 0;
  int unsigned slot_blocks = 1;
  int unsigned slot_closes = 0;
  exp_item_t   dir_got               [$];
  int unsigned start_checks = 0;
  bit          spacer_in_open = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void compare_out();
    exp_item_t exp;
    if (src.expected.size() == 0) begin
      check(0, $sformatf(
            "unexpected output: valid %b evt %s %s", out.valid, out.evt.name(), word_text(out.word)
            ));
      return;
    end
    exp = src.expected.pop_front();
    check(out.valid == exp.valid && out.evt == exp.evt && out.open == exp.open, $sformatf(
          "item %0d: valid %b evt %s open %b, expected %b %s %b",
          out_words,
          out.valid,
          out.evt.name(),
          out.open,
          exp.valid,
          exp.evt.name(),
          exp.open
          ));
    if (exp.valid) begin
      check(out.word == exp.word, $sformatf(
            "item %0d: word\n  got      %s\n  expected %s",
            out_words,
            word_text(
                out.word
            ),
            word_text(
                exp.word
            )
            ));
    end
    if (check_latency) begin
      int unsigned latency = int'(cycle - exp.in_cycle);
      check(latency == PASS_LATENCY, $sformatf("item %0d: latency %0d", out_words, latency));
      latency_words++;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
    if (exp.close) close_words++;
    out_words++;

    // Packet starts at least eight columns apart in the words sent
    check_clear_place();
    check_spacing(out.valid, out.word);
  endfunction

  // A CLEAR set passes right behind the packet it ends, so that every receiver
  // downstream drops that packet there. A fill word that spaces the S behind
  // the CLEAR goes out after it.
  function automatic void check_clear_place();
    bit fill = out.valid && int'(dut.head.close) != 0;
    foreach (out.word[c]) fill &= out.word[c].kind == COL_P;
    if (out.evt == LINK_CLEAR) begin
      check(!spacer_in_open, $sformatf(
            "item %0d: CLEAR behind a fill word inside a packet open downstream", out_words - 1));
      out_open = 0;
    end
    spacer_in_open = fill && out_open;
  endfunction

  // An S outside a packet must come eight columns after the last start. One
  // inside a packet is taken as a start when it comes that far, and rejected
  // as one of the packet's columns otherwise.
  function automatic void check_spacing(bit valid, word_t word);
    if (!valid) return;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      if (word[c].kind == COL_S && (!out_open || out_col - last_start >= 8)) begin
        start_checks++;
        check(out_col - last_start >= 8, $sformatf(
              "item %0d: S %0d columns after the previous one", out_words - 1, out_col - last_start
              ));
        last_start = out_col;
        out_open   = 1;
      end else if (word[c].kind == COL_T) begin
        out_open = 0;
      end
      out_col++;
    end
  endfunction

  // Items inside the forwarder, for the FIFO level check
  function automatic void check_level();
    int unsigned held = 0;
    int unsigned closes = 0;
    int unsigned used = FIFO_WORDS - fifo_free;
    foreach (src.expected[i]) begin
      if (src.expected[i].in_cycle < cycle) begin
        held++;
        if (src.expected[i].close) closes++;
      end
    end
    check(used <= held && used + closes + 3 >= held, $sformatf(
          "FIFO holds %0d, with %0d items (%0d closes) inside", used, held, closes));
    if (fifo_free < min_free) min_free = fifo_free;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Transmitter slot: a word taken stays there for the blocks of the lane
      // mode and takes a close until its last block
      if (slot_close != '0) begin
        int last = dir_got.size() - 1;
        check(directed_mode && slot_close_ok && last >= 0 && dir_got[last].valid,
              "close for a slot that cannot take it");
        if (last >= 0) begin
          if (slot_close == 2'd1) dir_got[last].word[WORD_COLS-2] = make_col(COL_E, COL_DATA_E);
          dir_got[last].word[WORD_COLS-1] = slot_close == 2'd1 ? make_col(COL_T, COL_DATA_T) :
              make_col(COL_E, COL_DATA_E);
          slot_closes++;
        end
      end
      if (out_valid && out_ready) begin
        slot_word = out.valid && out.evt == LINK_NONE;
        slot_age  = 0;
      end else begin
        slot_age++;
      end
      slot_close_ok <= directed_mode && slot_word && slot_age + 1 < slot_blocks;
      if (out_valid && out_ready && directed_mode) dir_record();
      else if (out_valid && out_ready) compare_out();
      else if (out_valid && src.expected.size() != 0 && !src.expected[0].close)
        src.expected[0].waited = 1;
      if (lean_valid && lean_ready) begin
        lean_events++;
        check(!lean_out.valid, "lean build forwarded a word");
        if (lean_expected.size() == 0)
          check(0, $sformatf("lean: unexpected %s", lean_out.evt.name()));
        else
          check(lean_out.evt == lean_expected.pop_front(), $sformatf(
                "lean: event %s", lean_out.evt.name()));
      end
      if (discard) check(0, "default build discarded a packet");
      if (lean_discard) discards++;
      if (!directed_mode) check_level();
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Drives the next input; events go to the lean model and forwarded starts
  // to the expected discard count
  task automatic drive();
    int unsigned first_new = src.expected.size();
    fwd_in = src.next_cycle();
    for (int unsigned i = first_new; i < src.expected.size(); i++) begin
      if (src.expected[i].evt != LINK_NONE) lean_expected.push_back(src.expected[i].evt);
    end
    if (fwd_in.frm.valid) begin
      for (int unsigned c = 0; c < WORD_COLS; c++) begin
        if (fwd_in.fwd[c] && fwd_in.frm.word[c].kind == COL_S && fwd_in.frm.sop
            && fwd_in.frm.sop_col == COL_IDX_BITS'(c)) begin
          fwd_starts++;
        end
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    #0.1;
    cycle++;
    drive();
  endtask

  task automatic run(int unsigned cycles, int unsigned ready_permille);
    repeat (cycles) begin
      step();
      out_ready  = $urandom_range(999) < ready_permille;
      lean_ready = ready_permille == 1000 || $urandom_range(1);
    end
  endtask

  // Completes the packet in progress, then waits for everything to come out
  task automatic drain();
    int unsigned guard = 0;
    bit          events = src.events_on;
    int unsigned gaps = src.gap_permille;
    src.events_on    = 0;
    src.gap_permille = 0;
    while (!src.at_boundary()) begin
      step();
      out_ready  = 1'b1;
      lean_ready = 1'b1;
    end
    src.events_on    = events;
    src.gap_permille = gaps;
    while ((src.expected.size() != 0 || lean_expected.size() != 0) && guard < 5000) begin
      @(posedge clk);
      #0.1;
      cycle++;
      fwd_in = '0;
      src.cycle++;
      out_ready  = 1'b1;
      lean_ready = 1'b1;
      guard++;
    end
    repeat (4) begin
      @(posedge clk);
      #0.1;
      cycle++;
      src.cycle++;
    end
    check(src.expected.size() == 0, $sformatf("%0d items never came out", src.expected.size()));
    check(lean_expected.size() == 0, $sformatf(
          "lean: %0d events never came out", lean_expected.size()));
  endtask

  // Reset in mid-traffic, then a forwarded packet starts in the first cycle
  task automatic reset_in_traffic();
    bit          events = src.events_on;
    int unsigned gaps = src.gap_permille;
    int unsigned share = src.fwd_permille;
    @(posedge clk);
    #0.1;
    cycle++;
    src.cycle++;
    rst_n  = 1'b0;
    fwd_in = '0;
    src.reset();
    lean_expected.delete();
    repeat (3) begin
      @(posedge clk);
      #0.1;
      cycle++;
      src.cycle++;
    end
    rst_n            = 1'b1;
    out_ready        = 1'b1;
    lean_ready       = 1'b1;
    last_start       = out_col - 8;
    discards         = 0;
    fwd_starts       = 0;
    src.events_on    = 0;
    src.gap_permille = 0;
    src.fwd_permille = 1000;
    src.fill_max     = 0;
    drive();
    check(src.expected.size() != 0 && src.expected[0].word[0].kind == COL_S,
          "no forwarded start in the first cycle after reset");
    check_latency = 1;
    step();
    check_latency    = 0;
    src.events_on    = events;
    src.gap_permille = gaps;
    src.fwd_permille = share;
    src.fill_max     = 12;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // A column-stream model of the rule: forwarded columns and ERROR words pass
  // in their slots, and the close of a cut packet takes its last two columns
  // ahead of the cut, in the word ahead when the cut leaves none in its own.
  bit          dir_open = 0;
  bit          dir_sop_tail = 0;
  int unsigned dir_errors_at_start = 0;
  col_t        dir_cols_in             [$];
  int          dir_cut_col = -1;

  function automatic col_t dir_col(col_kind_e kind, logic [31:0] data = 32'h0);
    if (kind == COL_P) return fill_col();
    if (kind == COL_T) return make_col(COL_T, COL_DATA_T);
    if (kind == COL_E) return make_col(COL_E, COL_DATA_E);
    return make_col(kind, data);
  endfunction

  function automatic void dir_close_ahead(int unsigned columns);
    int last = src.expected.size() - 1;
    if (last < 0 || !src.expected[last].valid) begin
      check(0, "directed model: no word ahead of the cut");
      return;
    end
    if (columns == 2) src.expected[last].word[WORD_COLS-2] = dir_col(COL_E);
    src.expected[last].word[WORD_COLS-1] = dir_col(columns == 2 ? COL_T : COL_E);
  endfunction

  // Drives one input word after the blocks of the lane mode and models it
  task automatic dir_word(fwd_word_t in, int unsigned blocks);
    exp_item_t   it;
    bit          error_word = in.frm.pkt == '0;
    bit          any = 0;
    int unsigned cut = 0;
    bit          in_packet = dir_open && !in.frm.abort && in.frm.evt != LINK_CLEAR;
    repeat (blocks - 1) begin
      @(posedge clk);
      #0.1;
      cycle++;
      src.cycle++;
      fwd_in = '0;
    end
    @(posedge clk);
    #0.1;
    cycle++;
    src.cycle++;
    in.frm.valid = 1'b1;
    fwd_in = in;
    foreach (in.frm.word[c]) error_word &= in.frm.word[c].kind == COL_E;
    if (dir_open && in.frm.abort && in.frm.sop) cut = in.frm.sop_col;
    for (int c = 0; c < WORD_COLS; c++) begin
      it.word[c] = fill_col();
      if (error_word || in.fwd[c]) it.word[c] = in.frm.word[c];
      if (in.fwd[c] && in.frm.sop && in.frm.sop_col == c) dir_open = 1;
      else if (in.fwd[c] && in.frm.word[c].kind == COL_T) dir_open = 0;
    end
    if (in.frm.abort && in.frm.sop) begin
      if (cut >= 2) begin
        it.word[cut-2] = dir_col(COL_E);
        it.word[cut-1] = dir_col(COL_T);
      end else if (cut == 1) begin
        dir_close_ahead(1);
        it.word[0] = dir_col(COL_T);
      end else begin
        dir_close_ahead(2);
      end
    end
    foreach (it.word[c]) any |= it.word[c].kind != COL_P;
    any |= dir_sop_tail || in_packet;
    if (any) begin
      dir_sop_tail = 0;
      for (int c = 1; c < WORD_COLS; c++) if (it.word[c].kind == COL_S) dir_sop_tail = 1;
      it.valid    = 1;
      it.evt      = LINK_NONE;
      it.open     = dir_open;
      it.close    = 0;
      it.waited   = 0;
      it.in_cycle = src.cycle;
      src.expected.push_back(it);
    end
  endtask

  task automatic dir_clear();
    exp_item_t it;
    @(posedge clk);
    #0.1;
    cycle++;
    src.cycle++;
    fwd_in = '0;
    fwd_in.frm.evt = LINK_CLEAR;
    if (dir_open) dir_close_ahead(2);
    dir_open = 0;
    lean_expected.push_back(LINK_CLEAR);
    it.valid = 0;
    foreach (it.word[c]) it.word[c] = fill_col();
    it.evt      = LINK_CLEAR;
    it.open     = 0;
    it.close    = 0;
    it.waited   = 0;
    it.in_cycle = src.cycle;
    src.expected.push_back(it);
  endtask

  // Input word from a text of column kinds, with the packet, forward and start
  // marks the framer and the ingress give it
  function automatic fwd_word_t dir_make(string kinds, logic [7:0] code, int sop_col = -1,
                                         bit abort = 0, string in_pkt = "11111111");
    fwd_word_t in = '0;
    for (int c = 0; c < WORD_COLS; c++) begin
      col_kind_e kind;
      case (kinds[c])
        "S": kind = COL_S;
        "D": kind = COL_D;
        "T": kind = COL_T;
        "E": kind = COL_E;
        default: kind = COL_P;
      endcase
      in.frm.word[c] = dir_col(
          kind, kind == COL_S ? {16'h04A3 ^ 16'(c), code, CHAR_SOP} : 32'(c * 32'h01010101 + code));
      in.frm.pkt[c] = in_pkt[c] == "1";
      in.fwd[c] = in.frm.pkt[c];
    end
    if (sop_col >= 0) begin
      in.frm.sop     = 1'b1;
      in.frm.sop_col = COL_IDX_BITS'(sop_col);
    end
    in.frm.abort = abort;
    return in;
  endfunction

  function automatic void dir_record();
    exp_item_t got;
    got.valid    = out.valid;
    got.word     = out.word;
    got.evt      = out.evt;
    got.open     = out.open;
    got.close    = 0;
    got.waited   = 0;
    got.in_cycle = cycle;
    dir_got.push_back(got);
    check_clear_place();
    check_spacing(out.valid, out.word);
    out_words++;
  endfunction

  // Column stream of a case against its input columns, without the item
  // model. Only the two columns ahead of the cut may change, to E and T.
  function automatic void dir_check_columns(string name);
    col_t sent[$];
    foreach (dir_got[i]) begin
      if (dir_got[i].valid) for (int c = 0; c < WORD_COLS; c++) sent.push_back(dir_got[i].word[c]);
    end
    check(sent.size() == dir_cols_in.size(), $sformatf(
          "%s: %0d columns sent, %0d received", name, sent.size(), dir_cols_in.size()));
    foreach (dir_cols_in[j]) begin
      bit closed;
      if (j >= sent.size()) break;
      closed = dir_cut_col >= 2 && sent[dir_cut_col-2].kind == COL_E
          && sent[dir_cut_col-1].kind == COL_T;
      if (closed && (j == dir_cut_col - 2 || j == dir_cut_col - 1)) continue;
      check(sent[j] == dir_cols_in[j], $sformatf(
            "%s: column %0d sent as %s, received as %s",
            name,
            j,
            sent[j].kind.name(),
            dir_cols_in[j].kind.name()
            ));
    end
    dir_cols_in.delete();
    dir_cut_col = -1;
  endfunction

  task automatic dir_settle(string name, int unsigned blocks);
    int unsigned guard = 0;
    bit          behind_added = 0;
    dir_word(dir_make("PPPPPPPP", 8'h00, -1, 0, "00000000"), blocks);
    repeat (3) begin
      @(posedge clk);
      #0.1;
      cycle++;
      src.cycle++;
      fwd_in = '0;
    end
    while (guard < 20) begin
      @(posedge clk);
      #0.1;
      cycle++;
      src.cycle++;
      guard++;
    end
    check(dir_got.size() == src.expected.size(), $sformatf(
          "%s: %0d items out, %0d expected", name, dir_got.size(), src.expected.size()));
    foreach (src.expected[i]) begin
      exp_item_t exp = src.expected[i];
      if (i >= dir_got.size()) break;
      check(
          dir_got[i].valid == exp.valid && dir_got[i].evt == exp.evt
            && dir_got[i].open == exp.open && (!exp.valid || dir_got[i].word == exp.word),
          $sformatf(
          "%s item %0d:\n  got      %b %s %b %s\n  expected %b %s %b %s",
          name,
          i,
          dir_got[i].valid,
          dir_got[i].evt.name(),
          dir_got[i].open,
          word_text(
              dir_got[i].word
          ),
          exp.valid,
          exp.evt.name(),
          exp.open,
          word_text(
              exp.word
          )
          ));
      // Words behind an added word leave later until a gap gives the slot back
      behind_added |= i > 0 && src.expected[i-1].close;
      if (!behind_added) begin
        check(dir_got[i].in_cycle - exp.in_cycle == PASS_LATENCY, $sformatf(
              "%s item %0d: latency %0d", name, i, dir_got[i].in_cycle - exp.in_cycle));
      end
    end
    if (dir_cols_in.size() != 0) dir_check_columns(name);
    dir_got.delete();
    $display("directed %-28s %s", name, errors == dir_errors_at_start ? "pass" : "FAIL");
    dir_errors_at_start = errors;
    src.expected.delete();
    lean_expected.delete();
  endtask

  task automatic directed_cases();
    dir_errors_at_start = errors;
    directed_mode = 1;
    check_latency = 1;
    for (int unsigned blocks = 1; blocks <= 4; blocks *= 2) begin
      string mode = blocks == 1 ? "x4" : blocks == 2 ? "x2" : "x1";
      slot_blocks = blocks;

      // An S rejected inside a forwarded packet passes as one of its columns
      dir_word(dir_make("PPPPPSDD", 8'h81, 5, 0, "00000111"), blocks);
      dir_word(dir_make("ESDDDDDD", 8'h4C), blocks);
      dir_word(dir_make("DDTPPPPP", 8'h00, -1, 0, "11100000"), blocks);
      dir_word(dir_make("SDTPPPPP", 8'h81, 0, 0, "11100000"), blocks);
      dir_settle({"rejected S ", mode}, blocks);

      // A CLEAR that comes with the next word ends a packet whose word has no
      // room for the close, and lets the S of that word come early
      dir_word(dir_make("PPPPPPSD", 8'h81, 6, 0, "00000011"), blocks);
      begin
        fwd_word_t in = dir_make("PPSDTPPP", 8'h81, 2, 0, "00111000");
        exp_item_t fill;
        in.frm.evt = LINK_CLEAR;
        lean_expected.push_back(LINK_CLEAR);
        dir_open = 0;
        dir_word(in, blocks);
        fill       = src.expected[$];
        fill.evt   = LINK_CLEAR;
        fill.open  = 0;
        fill.close = 1;
        foreach (fill.word[c]) fill.word[c] = fill_col();
        src.expected.insert(src.expected.size() - 1, fill);
      end
      dir_settle({"CLEAR ahead of spacing ", mode}, blocks);

      // Cuts in a row, each S accepted eight columns after the last
      dir_word(dir_make("PPSDDDDD", 8'h83, 2, 0, "00111111"), blocks);
      repeat (4) dir_word(dir_make("DDSDDDDD", 8'h83, 2, 1), blocks);
      dir_word(dir_make("DDSDTPPP", 8'h83, 2, 1, "11111000"), blocks);
      dir_settle({"cuts at column 2 ", mode}, blocks);

      dir_word(dir_make("SDDDDDDD", 8'h83, 0), blocks);
      repeat (3) dir_word(dir_make("SDDDDDDD", 8'h83, 0, 1), blocks);
      dir_word(dir_make("TSDDDDDD", 8'h83, 1, 1), blocks);
      dir_word(dir_make("DSDTPPPP", 8'h83, 1, 1, "11110000"), blocks);
      dir_settle({"cuts at columns 0 and 1 ", mode}, blocks);

      // CLEAR after a forwarded packet of one word
      dir_word(dir_make("SDDDDDDD", 8'h81, 0), blocks);
      dir_clear();
      dir_word(dir_make("SDTPPPPP", 8'h81, 0, 0, "11100000"), blocks);
      dir_settle({"CLEAR close ", mode}, blocks);

      // A packet without a T and its forwarded fill up to an accepted S in
      // column 0 of a later word, with 1 to 14 D columns
      for (int unsigned data = 1; data <= 14; data++) begin
        string       kinds = "SDDDDDDDDDDDDDDDPPPPPPPPPPPPPPPPPPPPPPPP";
        int unsigned words = data < 8 ? 2 : 3;
        fwd_word_t   in;
        for (int unsigned j = 1 + data; j < 16; j++) kinds[j] = "P";
        for (int unsigned w = 0; w < words; w++) begin
          in = dir_make(kinds.substr(8 * w, 8 * w + 7), 8'h83, w == 0 ? 0 : -1);
          for (int c = 0; c < WORD_COLS; c++) dir_cols_in.push_back(in.frm.word[c]);
          dir_word(in, blocks);
        end
        dir_cut_col = dir_cols_in.size();
        in = dir_make("SDDTPPPP", 8'h84, 0, 1, "11110000");
        for (int c = 0; c < WORD_COLS; c++) dir_cols_in.push_back(in.frm.word[c]);
        dir_word(in, blocks);
        dir_settle($sformatf("fill in a cut packet, %0d D %s", data, mode), blocks);
      end

      // An upstream ERROR word between packets
      dir_word(dir_make("SDTPPPPP", 8'h81, 0, 0, "11100000"), blocks);
      dir_word(dir_make("EEEEEEEE", 8'h00, -1, 0, "00000000"), blocks);
      dir_word(dir_make("SDTPPPPP", 8'h81, 0, 0, "11100000"), blocks);
      dir_settle({"ERROR word ", mode}, blocks);
    end
    check_latency = 0;
    directed_mode = 0;
    check(slot_closes >= 3, $sformatf("%0d closes placed in the transmitter slot", slot_closes));
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    src = new();
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;

    $display("phase: directed");
    directed_cases();

    // Pass-through in x4, x2 and x1 timing, latency checked on every item
    $display("phase: pass-through");
    src.cut_permille  = 100;
    src.bond_permille = 5;
    check_latency     = 1;
    for (int unsigned mode = 0; mode < 3; mode++) begin
      src.cycles_per_word = 1 << mode;
      run(mode == 0 ? 30000 : 12000, 1000);
    end
    src.cycles_per_word = 1;
    drain();
    check_latency = 0;

    // Merging with backpressure, CLEAR and restarts in forwarded packets
    $display("phase: backpressure");
    src.gap_permille    = 350;
    src.clear_permille  = 15;
    src.break_permille  = 5;
    src.attach_permille  = 300;
    src.squeeze_permille = 600;
    run(40000, 750);
    reset_in_traffic();
    run(20000, 700);
    drain();

    // A long stall fills the FIFO, then it drains through gaps. Only the
    // default build stalls. The lean ready is set here because a drain that
    // finds nothing to wait for leaves it at its last random value, and the
    // eight-word lean FIFO would overflow with link events.
    $display("phase: stall");
    src.gap_permille = 20;
    out_ready        = 1'b0;
    lean_ready       = 1'b1;
    while (src.expected.size() < FIFO_WORDS - 8) begin
      step();
      out_ready = 1'b0;
    end
    src.gap_permille = 500;
    run(3000, 1000);
    drain();

    // Report
    $display(
        "forwarder: %0d items out, %0d close words (%0d T only), %0d cuts, %0d CLEARs and %0d restarts",
        out_words, close_words, src.cut_t_only, src.cuts, src.clears_open, src.breaks_open);
    $display("forwarder: %0d closes placed in the tail of the word ahead, %0d in the slot",
             src.tail_closes, slot_closes);
    $display("forwarder: pass-through latency %0d..%0d cycles over %0d items", latency_min,
             latency_max, latency_words);
    $display("forwarder: %0d starts checked for spacing, %0d fill words kept", start_checks,
             src.kept_fill);
    $display("forwarder: %0d fills lost at link words, %0d spacing words inserted", src.squeezed,
             src.spacing_fill);
    $display("forwarder: lowest FIFO free %0d of %0d, lean events %0d, discards %0d", min_free,
             FIFO_WORDS, lean_events, discards);
    check(discards == fwd_starts, $sformatf(
          "lean discards %0d, forwarded starts %0d since reset", discards, fwd_starts));
    check(min_free < 16, $sformatf("FIFO never filled, lowest free %0d", min_free));
    check(close_words >= 20 && src.cut_t_only >= 1, "too few CLEAR or restart closes");
    check(latency_words > 20000, "too few latency samples");
    check(src.tail_closes >= 20, "too few closes placed in the word ahead");
    check(src.kept_fill >= 20, "too few fill words kept for spacing");
    check(src.spacing_fill >= 5, "too few spacing words inserted after link words");
    if (errors == 0 && checks > MIN_CHECKS) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #(MAX_CYCLES * 2.56);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

endmodule
