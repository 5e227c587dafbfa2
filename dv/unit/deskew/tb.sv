// =============================================================================
// tb.sv : deskew in x1 against the reference model
// =============================================================================
module tb;
  import ppr_pkg::*;
  import deskew_tb_pkg::*;

  localparam int unsigned RANDOM_ITEMS = 4000;
  localparam int unsigned LATENCY = 2;
  localparam int unsigned MIN_CHECKS = 10000;
  localparam int unsigned MAX_CYCLES = 500_000;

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

    check(next_token == model.tokens.size(), $sformatf(
          "%0d items seen, %0d expected", next_token, model.tokens.size()));
    check(lost_pulses == model.losses, $sformatf(
          "%0d align_lost pulses, %0d expected", lost_pulses, model.losses));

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

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  end

endmodule
