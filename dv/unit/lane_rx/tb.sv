// =============================================================================
// tb.sv : lane receive testbench
// =============================================================================
`timescale 1ns / 1ps

module tb;
  import ppr_pkg::*;
  import lane_rx_tb_pkg::*;

  localparam int unsigned LANES = 2;
  localparam real NOMINAL_PERIOD = 2.56;
  localparam int unsigned FILL_TARGET = 2;
  // Largest write-side fill by the depth reckoning of the specification
  localparam int unsigned WRITE_FILL_LIMIT = 9;
  // Lane receive 3, buffer 4 plus 1, and under one cycle of clock phase
  localparam real LATENCY_LIMIT = 9.0;
  localparam longint MIN_CHECKS = 150000;
  localparam longint WATCHDOG = 400000;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // Periods are fractional. Each edge is placed on the nearest picosecond of
  // the ideal edge, so the mean period is exact.
  real    core_period = NOMINAL_PERIOD;
  real    rx_period   [LANES];
  logic   core_clk = 1'b0;
  logic   core_arst_n = 1'b1;
  logic   core_rst_n;
  longint core_cycles = 0;

  initial begin
    automatic real    ideal_ps = 0.0;
    automatic longint placed_ps = 0;
    automatic longint next_ps;
    // Resets fall after time zero so that every reset flop sees an edge
    #0.05 core_arst_n = 1'b0;
    #0.95;
    forever begin
      ideal_ps += core_period * 500.0;
      next_ps = longint'(ideal_ps);
      #((next_ps - placed_ps) / 1000.0);
      placed_ps = next_ps;
      core_clk  = ~core_clk;
    end
  end

  // Core reset as the core side sees it
  ppr_reset_sync u_core_reset_sync (
      .clk   (core_clk),
      .arst_n(core_arst_n),
      .rst_n (core_rst_n)
  );

  always @(posedge core_clk) begin
    core_cycles++;
    if (core_cycles > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  class lane_agent;
    int unsigned       index;
    virtual lane_rx_if vif;
    lane_scoreboard    scoreboard;
    lane_tx            tx;
    real               rx_period;
    real               core_period;
    longint            rx_cycles       = 0;
    int unsigned       lock_lost_count = 0;
    int unsigned       fill_min        = 99;
    int unsigned       fill_max        = 0;
    int unsigned       write_fill_max  = 0;
    bit                locked_before   = 0;
    bit                rx_rst_n_before = 0;

    function new(int unsigned index, virtual lane_rx_if vif);
      this.index  = index;
      this.vif    = vif;
      scoreboard  = new($sformatf("lane%0d", index));
      tx          = new(scoreboard);
      rx_period   = NOMINAL_PERIOD;
      core_period = NOMINAL_PERIOD;
    endfunction

    task drive();
      forever begin
        @(posedge vif.rx_clk);
        rx_cycles++;
        vif.rx_data <= tx.next_word($realtime);
      end
    endtask

    // Write-side fill, which leads the true fill by the reads still crossing
    task watch_write_fill();
      forever begin
        @(posedge vif.rx_clk);
        if (vif.running && vif.rx_rst_n && scoreboard.mode == SB_TRACK
            && vif.write_fill > write_fill_max) begin
          write_fill_max = vif.write_fill;
        end
      end
    endtask

    task monitor();
      // The first edge only applies a reset that was low from the start
      @(posedge vif.core_clk);
      forever begin
        @(posedge vif.core_clk);
        scoreboard.sample(vif.blk_valid, vif.blk, vif.code_err, vif.lock_lost, $realtime, rx_period,
                          core_period);
        lock_lost_count += vif.lock_lost;

        // Nothing leaves a lane that is unlocked or whose write side is in reset
        if (!vif.locked && !locked_before) begin
          tb_stats::check(!vif.blk_valid, $sformatf("lane%0d: block while unlocked", index));
        end
        if (!vif.rx_rst_n && !rx_rst_n_before) begin
          tb_stats::check(!vif.blk_valid, $sformatf("lane%0d: block during lane reset", index));
        end
        if (!vif.core_rst_n) begin
          tb_stats::check(!vif.blk_valid && !vif.locked && !vif.lock_lost && !vif.code_err,
                          $sformatf("lane%0d: output during core reset", index));
        end

        // Fill within one block of target on a running stream
        if (vif.running && vif.rx_rst_n && scoreboard.mode == SB_TRACK) begin
          tb_stats::check(vif.fill >= FILL_TARGET - 1 && vif.fill <= FILL_TARGET + 1, $sformatf(
                          "lane%0d: fill %0d out of band", index, vif.fill));
          if (vif.fill < fill_min) fill_min = vif.fill;
          if (vif.fill > fill_max) fill_max = vif.fill;
        end

        locked_before   = vif.locked;
        rx_rst_n_before = vif.rx_rst_n;
      end
    endtask
  endclass

  lane_agent         lanes    [LANES];
  virtual lane_rx_if lane_vifs[LANES];

  for (genvar g = 0; g < LANES; g++) begin : g_lane
    lane_rx_if lif ();

    initial begin
      automatic real    ideal_ps = 0.0;
      automatic longint placed_ps = 0;
      automatic longint next_ps;
      lif.rx_clk   = 1'b0;
      lif.rx_data  = '0;
      lif.rx_rst_n = 1'b1;
      #0.05 lif.rx_rst_n = 1'b0;
      #(0.95 + 0.37 * g);
      forever begin
        ideal_ps += rx_period[g] * 500.0;
        next_ps = longint'(ideal_ps);
        #((next_ps - placed_ps) / 1000.0);
        placed_ps  = next_ps;
        lif.rx_clk = ~lif.rx_clk;
      end
    end

    assign lif.core_clk   = core_clk;
    assign lif.core_rst_n = core_rst_n;

    ppr_lane_rx dut (
        .rx_clk     (lif.rx_clk),
        .rx_rst_n   (lif.rx_rst_n),
        .rx_data    (lif.rx_data),
        .core_clk   (core_clk),
        .core_arst_n(core_arst_n),
        .core_rst_n (core_rst_n),
        .blk_valid  (lif.blk_valid),
        .blk        (lif.blk),
        .locked     (lif.locked),
        .code_err   (lif.code_err),
        .lock_lost  (lif.lock_lost)
    );

    assign lif.fill       = dut.rd_level;
    assign lif.write_fill = dut.wr_level;
    assign lif.running    = dut.running_q;

    initial lane_vifs[g] = lif;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void set_periods(real core_ppm, real lane0_ppm, real lane1_ppm);
    core_period  = NOMINAL_PERIOD * (1.0 + core_ppm * 1.0e-6);
    rx_period[0] = NOMINAL_PERIOD * (1.0 + lane0_ppm * 1.0e-6);
    rx_period[1] = NOMINAL_PERIOD * (1.0 + lane1_ppm * 1.0e-6);
    foreach (lanes[l]) begin
      if (lanes[l] == null) continue;
      lanes[l].rx_period   = rx_period[l];
      lanes[l].core_period = core_period;
    end
  endfunction

  task automatic core_wait(int unsigned cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  task automatic rx_wait(int unsigned lane, int unsigned cycles);
    repeat (cycles) @(posedge lanes[lane].vif.rx_clk);
  endtask

  // Wait for the scoreboard to pick the stream up again after a disruption
  task automatic wait_restart(int unsigned lane, int unsigned resyncs_before, int unsigned limit,
                              string what);
    int unsigned waited = 0;
    while (lanes[lane].scoreboard.resyncs == resyncs_before
           || lanes[lane].scoreboard.mode != SB_TRACK) begin
      core_wait(1);
      waited++;
      if (waited > limit) begin
        tb_stats::fail($sformatf("lane%0d: stream not back %0d cycles after %s", lane, limit, what
                       ));
        return;
      end
    end
    core_wait(30);
  endtask

  // Asserted at an arbitrary instant, released on a clock edge as a reset
  // synchronizer would
  task automatic lane_reset(int unsigned lane, int unsigned cycles);
    #($urandom_range(100, 2400) / 1000.0);
    lanes[lane].vif.rx_rst_n = 1'b0;
    lanes[lane].scoreboard.disrupt($realtime);
    rx_wait(lane, cycles);
    lanes[lane].vif.rx_rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Lane 0 starts word aligned, so it locks on its first 64 headers
  task automatic test_lock_count();
    int unsigned cycles = 0;
    rx_wait(0, 8);
    lanes[0].vif.rx_rst_n <= 1'b1;
    while (!lanes[0].vif.locked && cycles < 1000) begin
      rx_wait(0, 1);
      cycles++;
    end
    $display("lock: locked %0d lane cycles after reset", cycles);
    tb_stats::check(cycles >= 64 && cycles <= 72, $sformatf(
                    "lane0: locked %0d cycles after reset, expected 64 to 72", cycles));
    wait_restart(0, 0, 400, "first lock");
  endtask

  // Runs of 63 good headers never lock, at any alignment
  task automatic test_short_runs();
    int unsigned locked_seen = 0;
    int unsigned lost_before = lanes[0].lock_lost_count;
    int unsigned resyncs_before = lanes[0].scoreboard.resyncs;
    lanes[0].tx.source.good_run = 63;
    lane_reset(0, 10);
    repeat (4000) begin
      core_wait(1);
      locked_seen += lanes[0].vif.locked;
    end
    $display("short runs: locked in %0d of 4000 cycles on runs of 63 good headers", locked_seen);
    tb_stats::check(locked_seen == 0, "lane0: locked on runs of 63 good headers");
    tb_stats::check(lanes[0].lock_lost_count == lost_before + 1,
                    "lane0: lock_lost not pulsed once for a lane reset");
    lanes[0].tx.source.good_run = 0;
    wait_restart(0, resyncs_before, 600, "runs of 63");
  endtask

  task automatic test_decode_mix();
    string kinds[] = '{
        "data",
        "start and data",
        "character and start",
        "character and start, unknown character",
        "data and character",
        "data and character, unknown character",
        "two characters",
        "two characters, unknown character",
        "LINK_XOFF",
        "LINK_XON",
        "LINK_CLEAR",
        "bad header",
        "unknown type"
    };
    longint matched_before = lanes[0].scoreboard.matched;
    foreach (lanes[l]) begin
      lanes[l].tx.source.control_permille = 450;
      lanes[l].tx.source.bad_permille     = 12;
      lanes[l].tx.source.idle_permille    = 30;
      lanes[l].tx.source.idle_burst_max   = 6;
    end
    core_wait(8000);
    $display("decode mix: %0d blocks checked on lane 0",
             lanes[0].scoreboard.matched - matched_before);
    foreach (kinds[k]) begin
      int unsigned seen = 0;
      if (lanes[0].scoreboard.kind_count.exists(kinds[k])) begin
        seen = lanes[0].scoreboard.kind_count[kinds[k]];
      end
      $display("  %s: %0d", kinds[k], seen);
      tb_stats::check(seen >= 5, $sformatf("lane0: only %0d blocks of kind %s", seen, kinds[k]));
    end
    tb_stats::check(lanes[0].scoreboard.matched > matched_before + 5000,
                    "lane0: too few blocks checked in the decode mix");
    foreach (lanes[l]) lanes[l].tx.source.bad_permille = 0;
  endtask

  // 15 bad headers in 64 blocks keep lock, 16 lose it
  task automatic test_bad_headers();
    int unsigned lost_before;
    int unsigned resyncs_before;
    bit          pattern        [64];

    // Let earlier random bad headers leave the window
    core_wait(200);
    for (int bad = 15; bad <= 16; bad++) begin
      lost_before    = lanes[0].lock_lost_count;
      resyncs_before = lanes[0].scoreboard.resyncs;
      foreach (pattern[i]) pattern[i] = (i < bad);
      pattern.shuffle();
      foreach (pattern[i]) lanes[0].tx.source.force_bad.push_back(pattern[i]);
      core_wait(400);
      $display("bad headers: %0d in 64, lock_lost %0d times", bad,
               lanes[0].lock_lost_count - lost_before);
      if (bad == 15) begin
        tb_stats::check(lanes[0].lock_lost_count == lost_before && lanes[0].vif.locked,
                        "lane0: lock lost on 15 bad headers in 64");
        tb_stats::check(lanes[0].scoreboard.resyncs == resyncs_before,
                        "lane0: stream restarted on 15 bad headers in 64");
      end else begin
        tb_stats::check(lanes[0].lock_lost_count == lost_before + 1,
                        "lane0: lock not lost once on 16 bad headers in 64");
        wait_restart(0, resyncs_before, 600, "16 bad headers");
        tb_stats::check(lanes[0].vif.locked, "lane0: not relocked after 16 bad headers");
      end
    end
  endtask

  // Every alignment in turn, then random jumps
  task automatic test_slips();
    int unsigned lost_before;
    int unsigned resyncs_before;
    for (int step = 0; step < BLOCK_BITS + 8; step++) begin
      lost_before    = lanes[0].lock_lost_count;
      resyncs_before = lanes[0].scoreboard.resyncs;
      lanes[0].tx.slip(step < BLOCK_BITS ? 1 : $urandom_range(2, BLOCK_BITS - 1));
      wait_restart(0, resyncs_before, 800, $sformatf("slip %0d", step));
      tb_stats::check(lanes[0].lock_lost_count == lost_before + 1, $sformatf(
                      "lane0: slip %0d did not lose lock once", step));
    end
    $display("slips: %0d alignments relocked, at %0d core cycles", BLOCK_BITS + 8, core_cycles);
  endtask

  // Lane 0 reset alone while lane 1 carries on
  task automatic test_lane_reset();
    int unsigned lost_before = lanes[0].lock_lost_count;
    int unsigned resyncs_before = lanes[0].scoreboard.resyncs;
    int unsigned other_resyncs = lanes[1].scoreboard.resyncs;
    core_wait(300);
    lane_reset(0, $urandom_range(8, 40));
    wait_restart(0, resyncs_before, 600, "lane reset");
    tb_stats::check(lanes[0].lock_lost_count == lost_before + 1,
                    "lane0: lock_lost not pulsed once for a lane reset");
    tb_stats::check(lanes[1].scoreboard.resyncs == other_resyncs,
                    "lane1: disturbed by the reset of lane 0");
    $display("lane reset: lane 0 back at %0d core cycles, lane 1 undisturbed", core_cycles);
    core_wait(300);
  endtask

  // Core reset alone keeps block lock on both lanes
  task automatic test_core_reset();
    int unsigned lost_before[LANES];
    int unsigned resyncs_before[LANES];
    int unsigned relock_cycles = 0;
    foreach (lanes[l]) begin
      lost_before[l]    = lanes[l].lock_lost_count;
      resyncs_before[l] = lanes[l].scoreboard.resyncs;
    end
    core_wait(200);
    #($urandom_range(100, 2400) / 1000.0);
    core_arst_n = 1'b0;
    foreach (lanes[l]) lanes[l].scoreboard.disrupt($realtime);
    core_wait($urandom_range(6, 30));
    core_arst_n <= 1'b1;
    @(posedge core_clk iff core_rst_n);
    while (!(lanes[0].vif.locked && lanes[1].vif.locked) && relock_cycles < 100) begin
      core_wait(1);
      relock_cycles++;
    end
    $display("core reset: lock shown %0d cycles after release", relock_cycles);
    tb_stats::check(relock_cycles <= 4, $sformatf(
                    "lock took %0d cycles to show after core reset", relock_cycles));
    foreach (lanes[l]) begin
      wait_restart(l, resyncs_before[l], 200, "core reset");
      tb_stats::check(lanes[l].lock_lost_count == lost_before[l], $sformatf(
                      "lane%0d: lock_lost after core reset", l));
    end
  endtask

  // Core reset released at a random instant while data blocks stream in on
  // both lanes. Every block sampled after the release must come out, the
  // first of them where the stream resumes. A block sampled in the last lane
  // cycle before the release may come out too, and no block older than that.
  task automatic test_core_release(int unsigned rounds);
    realtime     released_at;
    realtime     sampled_at;
    realtime     skipped_at;
    int unsigned resyncs_before[LANES];
    int unsigned early         [LANES];
    int unsigned lost_before   [LANES];
    foreach (lanes[l]) begin
      lanes[l].tx.source.control_permille = 0;
      lanes[l].tx.source.idle_permille    = 0;
      lanes[l].tx.source.bad_permille     = 0;
      early[l]                            = 0;
    end
    core_wait(100);
    repeat (rounds) begin
      foreach (lanes[l]) begin
        resyncs_before[l] = lanes[l].scoreboard.resyncs;
        lost_before[l]    = lanes[l].lock_lost_count;
      end
      #($urandom_range(100, 2400) / 1000.0);
      core_arst_n = 1'b0;
      foreach (lanes[l]) lanes[l].scoreboard.disrupt($realtime);
      core_wait($urandom_range(5, 40));
      #($urandom_range(50, 2500) / 1000.0);
      core_arst_n = 1'b1;
      released_at = $realtime;
      foreach (lanes[l]) begin
        lane_scoreboard sb = lanes[l].scoreboard;
        wait_restart(l, resyncs_before[l], 200, "core reset release");
        if (sb.resync_block == null) continue;
        // A word driven at one lane edge is sampled at the next
        sampled_at = sb.resync_block.sent_at + lanes[l].rx_period;
        skipped_at = sb.search_skipped_sent + lanes[l].rx_period;
        tb_stats::check(skipped_at < released_at, $sformatf(
                        "lane%0d: block sampled %.3f ns after the core reset release was lost",
                        l,
                        skipped_at - released_at
                        ));
        tb_stats::check(sampled_at > released_at - lanes[l].rx_period, $sformatf(
                        "lane%0d: block sampled %.3f ns before the core reset release came out",
                        l,
                        released_at - sampled_at
                        ));
        tb_stats::check(lanes[l].lock_lost_count == lost_before[l], $sformatf(
                        "lane%0d: lock_lost after core reset", l));
        early[l] += (sampled_at < released_at);
      end
    end
    foreach (lanes[l]) begin
      $display("core release: lane%0d resumed %0d times, %0d at the block of the last cycle before",
               l, rounds, early[l]);
      lanes[l].tx.source.control_permille = 300;
      lanes[l].tx.source.idle_permille    = 20;
    end
  endtask

  // Lane 0 runs at the given offset from the core clock, lane 1 halfway
  // between them. Between two matched blocks the IDLE count must change by the
  // clock drift over the time they were sent, give or take the one-cycle
  // latency step.
  task automatic test_ppm(real rx_ppm, real core_ppm, int unsigned max_idle_gap,
                          int unsigned cycles, string label);
    real drift;
    set_periods(core_ppm, rx_ppm, (rx_ppm + core_ppm) / 2.0);
    foreach (lanes[l]) begin
      lanes[l].tx.source.max_idle_gap   = max_idle_gap;
      lanes[l].tx.source.idle_burst_max = 12;
      lanes[l].tx.source.idle_permille  = (max_idle_gap < 1024) ? 5 : 0;
    end
    core_wait(2000);
    foreach (lanes[l]) begin
      lanes[l].scoreboard.clear_counts();
      lanes[l].fill_min       = 99;
      lanes[l].fill_max       = 0;
      lanes[l].write_fill_max = 0;
    end
    core_wait(cycles);

    foreach (lanes[l]) begin
      lane_scoreboard sb = lanes[l].scoreboard;
      real span = sb.window_last_sent - sb.window_first_sent;
      drift = span / core_period - span / lanes[l].rx_period;
      $write("%s lane%0d: %0d blocks, IDLE net %0d for a drift of %.1f blocks, ", label, l,
             sb.matched, sb.window_net, drift);
      $display("deleted >= %0d, inserted >= %0d, fill %0d..%0d, latency %.2f..%.2f cycles",
               sb.deleted_min, sb.inserted_min, lanes[l].fill_min, lanes[l].fill_max,
               sb.latency_min, sb.latency_max);
      tb_stats::check(
          sb.window_net >= drift - 1.5 && sb.window_net <= drift + 1.5, $sformatf(
          "%s lane%0d: IDLE net %0d for a drift of %.1f blocks", label, l, sb.window_net, drift));
      $display("%s lane%0d: %0d insertion marks, %0d deletion marks, write-side fill up to %0d",
               label, l, sb.inserted_marks, sb.deleted_marks, lanes[l].write_fill_max);
      tb_stats::check(
          lanes[l].write_fill_max >= FILL_TARGET && lanes[l].write_fill_max <= WRITE_FILL_LIMIT,
          $sformatf("%s lane%0d: write-side fill %0d", label, l, lanes[l].write_fill_max));
      if (drift > 2.0) begin
        tb_stats::check(sb.inserted_marks > 0, $sformatf(
                        "%s lane%0d: no insertion mark for a drift of %.1f", label, l, drift));
      end else if (drift < -2.0) begin
        tb_stats::check(sb.deleted_marks > 0, $sformatf(
                        "%s lane%0d: no deletion mark for a drift of %.1f", label, l, drift));
      end
      tb_stats::check(sb.latency_max < LATENCY_LIMIT, $sformatf(
                      "%s lane%0d: latency %.2f cycles", label, l, sb.latency_max));
      tb_stats::check(sb.matched > cycles / 2, $sformatf(
                      "%s lane%0d: only %0d blocks checked", label, l, sb.matched));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    #0.1;
    foreach (lanes[l]) lanes[l] = new(l, lane_vifs[l]);
    set_periods(0.0, 0.0, 0.0);
    lanes[1].tx.slip($urandom_range(1, BLOCK_BITS - 1));
    foreach (lanes[l]) begin
      automatic int unsigned l_copy = l;
      fork
        lanes[l_copy].drive();
        lanes[l_copy].monitor();
        lanes[l_copy].watch_write_fill();
      join_none
    end

    core_wait(4);
    core_arst_n <= 1'b1;
    core_wait(2);
    lanes[1].vif.rx_rst_n <= 1'b1;

    test_lock_count();
    wait_restart(1, 0, 600, "first lock");
    test_short_runs();
    test_decode_mix();
    test_bad_headers();
    test_core_release(16);
    test_slips();
    test_lane_reset();
    test_core_reset();
    test_core_release(16);
    // 1,000 ppm per side exercises insertion and deletion quickly. The real
    // 100 ppm per side follows, with IDLE only once in 1,024 blocks.
    test_ppm(-1000.0, 1000.0, 200, 20000, "2000 ppm, lane fast");
    test_ppm(1000.0, -1000.0, 200, 20000, "2000 ppm, lane slow");
    test_ppm(-100.0, 100.0, 1024, 25000, "200 ppm, lane fast");
    test_ppm(100.0, -100.0, 1024, 25000, "200 ppm, lane slow");

    $display("checks %0d, errors %0d, core cycles %0d", tb_stats::checks, tb_stats::errors,
             core_cycles);
    if (tb_stats::errors == 0 && tb_stats::checks >= MIN_CHECKS) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors, %0d checks (at least %0d needed)", tb_stats::errors,
             tb_stats::checks, MIN_CHECKS);
    end
    $finish;
  end

endmodule
