// =============================================================================
// tb.sv : deskew in x1, x2 and x4 against the reference models
// =============================================================================
module tb;
  import ppr_pkg::*;
  import deskew_tb_pkg::*;

  localparam int unsigned RANDOM_ITEMS = 4000;
  localparam int unsigned LATENCY = 2;
  localparam int unsigned MIN_CHECKS = 10000;
  localparam int unsigned MAX_CYCLES = 1_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and deskew
  // ---------------------------------------------------------------------------
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic     [NUM_LANES-1:0] blk_valid;
  block_t   [NUM_LANES-1:0] blk;
  logic     [NUM_LANES-1:0] locked;
  lanes_e                   lanes;
  wstream_t                 ws;
  logic                     ws_break;
  logic                     aligned;
  logic                     align_lost;

  always #1.28 clk = ~clk;

  ppr_deskew dut (
      .core_clk  (clk),
      .core_rst_n(rst_n),
      .blk_valid (blk_valid),
      .blk       (blk),
      .locked    (locked),
      .lanes     (lanes),
      .hold      (1'b0),
      .ws        (ws),
      .ws_break  (ws_break),
      .aligned   (aligned),
      .align_lost(align_lost)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  deskew_stim  stim;
  deskew_model model;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned next_token = 0;
  int unsigned lost_pulses = 0;
  int unsigned late_words = 0;
  int unsigned stable_x1 = 0;
  bit          running = 0;

  // Bonded links
  bond_stim    bstim;
  bit          bonded_running = 0;
  int unsigned bcycle = 0;
  int unsigned next_btoken = 0;
  int unsigned blost_pulses = 0;
  int unsigned late_btokens = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic void expect_token(token_kind_e kind, link_e evt, word_t word);
    token_t exp;
    if (next_token >= model.tokens.size()) begin
      check(0, $sformatf(
            "cycle %0d: %s beyond the %0d expected items", cycle, kind.name(), model.tokens.size()
            ));
      return;
    end
    exp = model.tokens[next_token];
    check(
        kind == exp.kind && (kind != TOKEN_EVENT || evt == exp.evt)
          && (kind != TOKEN_WORD || word == exp.word),
        $sformatf(
        "cycle %0d item %0d: %s %s, expected %s %s",
        cycle,
        next_token,
        kind.name(),
        evt.name(),
        exp.kind.name(),
        exp.evt.name()
        ));
    if (kind == TOKEN_WORD && exp.kind == TOKEN_WORD) begin
      if (exp.lagging) begin
        check(cycle - exp.cycle inside {LATENCY, LATENCY + 1}, $sformatf(
              "item %0d: word latency %0d after an unfinished BOND", next_token, cycle - exp.cycle
              ));
        if (cycle - exp.cycle != LATENCY) late_words++;
      end else begin
        check(cycle - exp.cycle == LATENCY, $sformatf(
              "item %0d: word latency %0d", next_token, cycle - exp.cycle));
      end
    end
    next_token++;
  endfunction

  function automatic void check_cover(int unsigned count, int unsigned minimum, string what);
    $display("  %s: %0d", what, count);
    check(count >= minimum, $sformatf(
          "coverage: %s seen %0d times, at least %0d needed", what, count, minimum));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and run
  // ---------------------------------------------------------------------------
  initial begin
    stim  = new();
    model = new();

    // Directed start: first block in the first cycle after reset
    stim.add_word();
    stim.add_bond(0);
    stim.add_word();
    stim.add_link();
    stim.add_bond(1);
    stim.add_bond(3);
    stim.add_split();
    stim.flush_pending();

    stim.add_random(RANDOM_ITEMS / 4);
    stim.set_locked(0, 20);
    stim.set_locked(1, 0);
    stim.add_random(RANDOM_ITEMS / 4);
    stim.set_locked(0, 5);
    stim.set_locked(1, 0);
    stim.set_lanes(LANES_X4, 30);
    stim.set_lanes(lanes_e'(2'd3), 0);
    stim.add_random(RANDOM_ITEMS / 8);
    stim.set_lanes(LANES_X1, 0);
    stim.add_random(RANDOM_ITEMS / 8);
    stim.core_reset(3);
    stim.add_random(RANDOM_ITEMS / 4);
    // Back to back blocks, no gaps or IDLE
    stim.gap_pct  = 0;
    stim.idle_pct = 0;
    stim.add_random(RANDOM_ITEMS / 8);
    for (int unsigned i = 0; i < 3; i++) begin
      repeat ($urandom_range(
          WORD_BLOCKS - 1, 1
      ))
      stim.push_block(column_block(random_col(), random_col()));
      stim.set_locked(0, 3);
      stim.set_locked(1, 0);
      stim.add_random(20);
    end
    stim.idle(DRAIN);
    foreach (stim.cycles[i]) model.step(stim.cycles[i], i);

    blk_valid = '0;
    blk       = '0;
    locked    = '0;
    lanes     = LANES_X1;
    repeat (3) @(negedge clk);
    running = 1'b1;
    while (cycle < stim.cycles.size() + 10) @(posedge clk);
    running = 1'b0;

    check(next_token == model.tokens.size(), $sformatf(
          "%0d items seen, %0d expected", next_token, model.tokens.size()));
    check(lost_pulses == model.losses, $sformatf(
          "%0d align_lost pulses, %0d expected", lost_pulses, model.losses));

    run_bonded();

    $display("deskew: %0d cycles, %0d items", stim.cycles.size(), next_token);
    check_cover(model.words, 2000, "words");
    check_cover(model.events, 300, "events");
    check_cover(model.bond_events, 50, "good BOND packets");
    check_cover(stim.bonds_bad, 30, "BOND packets with bad CRC or LANE");
    check_cover(stim.bonds_malformed, 20, "unfinished BOND packets");
    check_cover(late_words, 1, "words late behind an unfinished BOND");
    check_cover(stim.splits, 30, "split sets");
    check_cover(model.breaks, 40, "breaks");
    check_cover(model.losses, 5, "lock losses");

    $display("bonded: %0d cycles, %0d of %0d items", bstim.cycles.size(), next_btoken,
             bstim.tokens.size());
    check_cover(bstim.words, 4000, "bonded words");
    check_cover(bstim.bonds_aligned, 20, "good BOND sets");
    check_cover(bstim.bonds_rejected, 4, "rejected BOND sets");
    check_cover(bstim.max_skew_aligned, 64, "largest skew aligned, blocks");
    check_cover(bstim.inserted, 50, "IDLE insertions");
    check_cover(bstim.deleted, 50, "IDLE deletions");
    check_cover(bstim.damaged, 10, "damaged IDLE blocks");
    check_cover(bstim.splits, 2, "split link-word sets");
    check_cover(bstim.partial_bonds, 2, "BOND sets missing a lane");
    check_cover(bstim.lock_events, 3, "lock losses on one lane");
    check_cover(bstim.stalls, 1, "lane stalls to overflow");
    check_cover(bstim.slips, 6, "lane slips while aligned");
    check_cover(bstim.slip_losses, 6, "losses after a slip");
    check_cover(bstim.losses, 8, "bonded losses of alignment");
    check_cover(late_btokens, 0, "inexact items");

    if (errors == 0 && checks >= MIN_CHECKS) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  // One process checks the outputs and then drives the next stimulus entry, so
  // a block driven at count n is seen at the output at count n + 2.
  always @(negedge clk) begin
    if (running) begin
      if (rst_n) begin
        if (ws_break) expect_token(TOKEN_BREAK, LINK_NONE, '0);
        if (ws.evt != LINK_NONE) expect_token(TOKEN_EVENT, ws.evt, '0);
        if (ws.valid) expect_token(TOKEN_WORD, LINK_NONE, ws.word);
        lost_pulses += 32'(align_lost);

        // Aligned follows lock in x1
        if (lanes inside {LANES_X1, lanes_e'(2'd3)} && locked[0]) begin
          stable_x1++;
        end else begin
          stable_x1 = 0;
        end
        if (stable_x1 >= 3) check(aligned, $sformatf("cycle %0d: not aligned", cycle));
        if (!locked[0]) check(!aligned, $sformatf("cycle %0d: aligned without lock", cycle));
      end

      if (cycle < stim.cycles.size()) begin
        rst_n     = !stim.cycles[cycle].rst;
        blk_valid = stim.cycles[cycle].valid;
        blk       = stim.cycles[cycle].blk;
        locked    = stim.cycles[cycle].locked;
        lanes     = stim.cycles[cycle].lanes;
      end else begin
        blk_valid = '0;
      end
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Bonded links
  // ---------------------------------------------------------------------------
  function automatic void expect_btoken(token_kind_e kind, link_e evt, word_t word);
    btoken_t exp;
    if (next_btoken >= bstim.tokens.size()) begin
      check(0, $sformatf(
            "bonded cycle %0d: %s %s beyond the %0d expected items",
            bcycle,
            kind.name(),
            evt.name(),
            bstim.tokens.size()
            ));
      return;
    end
    exp = bstim.tokens[next_btoken];
    check(
        kind == exp.kind && (kind != TOKEN_EVENT || evt == exp.evt)
          && (kind != TOKEN_WORD || word == exp.word),
        $sformatf(
        "bonded cycle %0d item %0d: %s %s, expected %s %s at cycle %0d",
        bcycle,
        next_btoken,
        kind.name(),
        evt.name(),
        exp.kind.name(),
        exp.evt.name(),
        exp.cycle
        ));
    if (exp.exact) begin
      check(longint'(bcycle) == exp.cycle, $sformatf(
            "bonded item %0d (%s %s): at cycle %0d, expected %0d",
            next_btoken,
            exp.kind.name(),
            exp.evt.name(),
            bcycle,
            exp.cycle
            ));
    end else begin
      late_btokens++;
    end
    next_btoken++;
  endfunction

  function automatic void bonded_scenarios();
    lanes_e mode;

    // x4 from core reset: full skew, IDLE changes both ways, damaged IDLE,
    // split set, lock loss on one lane, repeated LANE while aligned
    bstim.link_change(LANES_X4, 1);
    bstim.start_phase(LANES_X4, 64);
    bstim.ins_permille = 20;
    bstim.del_permille = 300;
    bstim.add_random(20);
    bstim.add_bond();
    bstim.add_random(400, 10);
    repeat (6) begin
      bstim.add_idle($urandom_range(3));
      bstim.add_random(20);
    end
    bstim.add_split();
    bstim.add_random(20);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.lane_event(LANE_UNLOCK, bstim.logical_of(3), 12);
    bstim.add_random(60);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.add_bond_repeated();
    bstim.add_random(30);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.add_bond_bad_crc();
    bstim.add_random(30);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.add_bond_partial();
    bstim.add_random(250);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.finish_phase();

    // LINK change to x2: repeated LANE rejected before alignment, one lane
    // reset alone, damaged IDLE
    bstim.link_change(LANES_X2, 0);
    bstim.start_phase(LANES_X2, 64);
    bstim.ins_permille = 20;
    bstim.del_permille = 300;
    bstim.add_random(10);
    bstim.add_bond_repeated();
    bstim.add_random(30);
    bstim.add_bond_partial();
    bstim.add_random(150);
    bstim.add_bond();
    bstim.add_random(400, 10);
    repeat (4) begin
      bstim.add_idle($urandom_range(1));
      bstim.add_random(20);
    end
    bstim.lane_event(LANE_UNLOCK, $urandom_range(1), 40);
    bstim.add_random(80);
    bstim.add_bond();
    bstim.add_random(200);
    bstim.add_split();
    bstim.add_random(20);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.finish_phase();

    // LINK change back to x4, then the latest lane stalls until a FIFO overflows
    bstim.link_change(LANES_X4, 0);
    bstim.start_phase(LANES_X4, $urandom_range(64, 20));
    bstim.ins_permille = 0;
    bstim.del_permille = 0;
    bstim.add_bond();
    bstim.add_random(200);
    bstim.lane_event(LANE_STALL, bstim.latest_logical(), 150);
    bstim.add_random(200);
    bstim.finish_phase();

    // A BOND set skewed past what the FIFOs hold never aligns. A second set
    // would be matched against the first one of the late lane.
    bstim.link_change(LANES_X4, 1);
    bstim.start_phase(LANES_X4, 120);
    bstim.add_bond();
    bstim.add_random(300);
    bstim.finish_phase(0);

    // Lock loss on lane 3 in the middle of the stream
    bstim.link_change(LANES_X4, 1);
    bstim.start_phase(LANES_X4, $urandom_range(64));
    bstim.ins_permille = 10;
    bstim.del_permille = 200;
    bstim.add_bond();
    bstim.add_random(150, 10);
    bstim.lane_event(LANE_UNLOCK, bstim.logical_of(3), $urandom_range(30, 4));
    bstim.add_random(60);
    bstim.add_bond();
    bstim.add_random(150, 10);
    bstim.finish_phase();

    // One lane slips by whole IDLE blocks while aligned. The next BOND set or
    // link-word set meets IDLE on that lane, a loss, and BOND realigns.
    bstim.link_change(LANES_X4, 1);
    bstim.start_phase(LANES_X4, 40);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.add_slip(LANE_REPEAT, $urandom_range(3), 20);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.add_slip(LANE_SKIP, $urandom_range(3), 20);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.add_slip(LANE_SKIP, $urandom_range(3), 6);
    bstim.add_link();
    bstim.add_random(20);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.add_slip(LANE_REPEAT, $urandom_range(3), 6);
    bstim.add_link();
    bstim.add_random(20);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.finish_phase();

    bstim.link_change(LANES_X2, 0);
    bstim.start_phase(LANES_X2, 30);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.add_slip(LANE_SKIP, $urandom_range(1), 12);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.add_slip(LANE_REPEAT, $urandom_range(1), 3);
    bstim.add_link();
    bstim.add_random(20);
    bstim.add_bond();
    bstim.add_random(100);
    bstim.finish_phase();

    // Random skews and lane orders
    for (int unsigned i = 0; i < 8; i++) begin
      mode = (i % 2) ? LANES_X2 : LANES_X4;
      bstim.link_change(mode, i % 3 == 0);
      bstim.start_phase(mode, $urandom_range(64), $urandom_range(1));
      bstim.ins_permille = $urandom_range(30);
      bstim.del_permille = $urandom_range(400);
      bstim.add_random($urandom_range(10));
      bstim.add_bond();
      bstim.add_random(300, $urandom_range(20, 2), $urandom_range(10));
      if ($urandom_range(1)) begin
        bstim.add_idle($urandom_range(bstim.n - 1));
        bstim.add_bond();
      end
      bstim.add_random(100);
      bstim.finish_phase();
    end
    bstim.link_change(LANES_X4, 0);
  endfunction

  task automatic run_bonded();
    bstim = new();
    bonded_scenarios();
    @(negedge clk);
    bonded_running = 1'b1;
    while (bcycle < bstim.cycles.size() + 10) @(posedge clk);
    bonded_running = 1'b0;
    check(next_btoken == bstim.tokens.size(), $sformatf(
          "bonded: %0d items seen, %0d expected", next_btoken, bstim.tokens.size()));
    check(blost_pulses == bstim.losses, $sformatf(
          "bonded: %0d align_lost pulses, %0d expected", blost_pulses, bstim.losses));
  endtask

  always @(negedge clk) begin
    if (bonded_running) begin
      if (rst_n) begin
        if (ws_break) expect_btoken(TOKEN_BREAK, LINK_NONE, '0);
        if (ws.evt != LINK_NONE) expect_btoken(TOKEN_EVENT, ws.evt, '0);
        if (ws.valid) expect_btoken(TOKEN_WORD, LINK_NONE, ws.word);
        blost_pulses += 32'(align_lost);
      end
      if (bcycle < bstim.cycles.size()) begin
        rst_n     = !bstim.cycles[bcycle].rst;
        blk_valid = bstim.cycles[bcycle].valid;
        blk       = bstim.cycles[bcycle].blk;
        locked    = bstim.cycles[bcycle].locked;
        lanes     = bstim.cycles[bcycle].lanes;
      end else begin
        blk_valid = '0;
      end
      bcycle++;
    end
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  end

endmodule
