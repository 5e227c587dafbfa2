// =============================================================================
// tb.sv : capture clock controller testbench
// =============================================================================
`timescale 1ns / 1ps
module tb;
  import ppr_pkg::*;

  localparam int unsigned TILES = 4;
  localparam realtime CORE_PERIOD = 2.56ns;
  localparam realtime TOLERANCE = 0.005ns;
  localparam int unsigned TIMEOUT_CYCLES = 4000;
  localparam int unsigned MIN_CHECKS = 2000;

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  // Tile 0 runs at 600 MHz, the others at periods and phases drawn per seed.
  logic                core_clk;
  logic                core_rst_n;
  logic    [TILES-1:0] func_clk;
  logic    [TILES-1:0] func_rst_n;
  bit      [TILES-1:0] func_stop;
  realtime             func_period[TILES];

  initial begin
    core_clk = 1'b0;
    forever #(CORE_PERIOD / 2) core_clk = !core_clk;
  end

  for (genvar tile = 0; tile < TILES; tile++) begin : g_func_clock
    initial begin
      func_period[tile] = tile == 0 ? 1.666ns : 2 * $urandom_range(834, 6000) * 1ps;
      func_clk[tile] = 1'b0;
      #($urandom_range(0, 5000) * 1ps);
      forever begin
        #(func_period[tile] / 2);
        if (!func_stop[tile]) func_clk[tile] = !func_clk[tile];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  logic [TILES-1:0]      start;
  logic [TILES-1:0]      cancel;
  logic [TILES-1:0]      scan_pulse_en;
  logic [TILES-1:0]      acked;
  logic [TILES-1:0]      idle;
  logic [TILES-1:0]      tile_clk;
  logic [TILES-1:0][1:0] pulses;
  logic [TILES-1:0][5:0] spacing;
  logic [TILES-1:0]      ack_raised;
  bit   [TILES-1:0]      enable_at_stop;

  for (genvar tile = 0; tile < TILES; tile++) begin : g_dut
    ppr_capture u_dut (
        .core_clk     (core_clk),
        .core_rst_n   (core_rst_n),
        .pulses       (pulses[tile]),
        .spacing      (spacing[tile]),
        .start        (start[tile]),
        .cancel       (cancel[tile]),
        .scan_pulse_en(scan_pulse_en[tile]),
        .acked        (acked[tile]),
        .idle         (idle[tile]),
        .func_clk     (func_clk[tile]),
        .func_rst_n   (func_rst_n[tile]),
        .tile_clk     (tile_clk[tile])
    );

    // The acknowledge in the functional domain, to cross it with a cancel
    assign ack_raised[tile] = u_dut.ack_q;
    always @(posedge func_stop[tile]) enable_at_stop[tile] = u_dut.func_en_q;
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned checks;

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $error("%0t: %s", $realtime, msg);
    end
  endfunction

  function automatic bit near(realtime value, realtime want);
    return value > want - TOLERANCE && value < want + TOLERANCE;
  endfunction

  // ---------------------------------------------------------------------------
  // Scan pulses
  // ---------------------------------------------------------------------------
  // A scan cycle of two core cycles, with a pulse in about half of them while
  // the tile is not capturing. Every pulse asked for must appear.
  bit     [TILES-1:0] busy;
  bit                 phase;
  longint             scan_asked[TILES];

  always @(posedge core_clk) begin
    phase <= !phase;
    for (int tile = 0; tile < TILES; tile++) begin
      if (!phase && !busy[tile] && core_rst_n && $urandom_range(1)) begin
        scan_pulse_en[tile] <= 1'b1;
        scan_asked[tile]++;
      end else begin
        scan_pulse_en[tile] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile clock monitor
  // ---------------------------------------------------------------------------
  // Inside a capture window every pulse is a whole functional high phase and
  // consecutive pulses of a train are SPACING functional periods apart.
  // Outside a window every pulse is a whole core high phase. No phase is
  // shorter than the shorter of the two half periods.
  //
  // A train ends only with its window or at a functional reset, and no pulse
  // may rise while that reset is asserted. Train boundaries are never taken
  // from the gap between pulses, because a restarted train can begin exactly
  // SPACING periods after the last pulse of the cut one.
  bit      window         [TILES];
  bit      cut_allowed    [TILES];
  realtime rise_time      [TILES];
  realtime fall_time      [TILES];
  int      train_len      [TILES];
  int      trains         [TILES] [$];
  longint  scan_seen      [TILES];
  bit      restart_pending[TILES];

  function automatic realtime min_phase(int tile);
    return func_period[tile] / 2 < CORE_PERIOD / 2 ? func_period[tile] / 2 : CORE_PERIOD / 2;
  endfunction

  function automatic int unsigned spacing_eff(int tile);
    return spacing[tile] == 0 ? 1 : spacing[tile];
  endfunction

  function automatic void close_train(int tile);
    if (train_len[tile] != 0) trains[tile].push_back(train_len[tile]);
    train_len[tile] = 0;
  endfunction

  for (genvar tile = 0; tile < TILES; tile++) begin : g_monitor
    always @(posedge tile_clk[tile]) begin
      automatic realtime now = $realtime;
      if (core_rst_n === 1'b1) begin
        check(fall_time[tile] < 0 || now - fall_time[tile] > min_phase(tile) - TOLERANCE, $sformatf(
              "tile %0d: low phase of %0.3f ns", tile, now - fall_time[tile]));
        if (window[tile]) begin
          check(func_rst_n[tile], $sformatf("tile %0d: pulse during a functional reset", tile));
          if (train_len[tile] != 0) begin
            check(near(now - rise_time[tile], spacing_eff(tile) * func_period[tile]), $sformatf(
                  "tile %0d: pulses %0.3f ns apart, want %0d x %0.3f ns",
                  tile,
                  now - rise_time[tile],
                  spacing_eff(
                      tile
                  ),
                  func_period[tile]
                  ));
          end else if (restart_pending[tile]) begin
            $display("%0t: tile %0d: train restarted %0.2f functional periods after the cut",
                     $realtime, tile, (now - rise_time[tile]) / func_period[tile]);
          end
          restart_pending[tile] = 1'b0;
          train_len[tile]++;
        end else begin
          scan_seen[tile]++;
        end
      end
      rise_time[tile] = now;
    end

    always @(negedge tile_clk[tile]) begin
      automatic realtime now = $realtime;
      if (core_rst_n === 1'b1 && rise_time[tile] >= 0 && !cut_allowed[tile]) begin
        automatic realtime want = window[tile] ? func_period[tile] / 2 : CORE_PERIOD / 2;
        check(near(now - rise_time[tile], want), $sformatf(
              "tile %0d: high phase of %0.3f ns, want %0.3f ns", tile, now - rise_time[tile], want
              ));
      end
      fall_time[tile] = now;
    end

    // Functional reset cuts the train
    always @(negedge func_rst_n[tile]) begin
      if (window[tile]) begin
        restart_pending[tile] = train_len[tile] != 0;
        close_train(tile);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Core-side driver
  // ---------------------------------------------------------------------------
  // Runs one request and returns 1 when it was acknowledged. A request not
  // acknowledged within the timeout is cancelled, and the tile must come back
  // to the scan clock.
  task automatic request(int tile, int unsigned cycles, output bit ok);
    busy[tile] = 1'b1;
    repeat (3) @(posedge core_clk);
    check(idle[tile], $sformatf("tile %0d: not idle before a request", tile));
    window[tile]          = 1'b1;
    train_len[tile]       = 0;
    restart_pending[tile] = 1'b0;
    trains[tile].delete();
    start[tile] <= 1'b1;
    @(posedge core_clk);
    start[tile] <= 1'b0;
    ok = 1'b0;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge core_clk);
      if (acked[tile]) begin
        ok = 1'b1;
        break;
      end
    end
    if (!ok) begin
      cancel[tile] <= 1'b1;
      @(posedge core_clk);
      cancel[tile] <= 1'b0;
      @(posedge core_clk);
      check(!idle[tile], $sformatf("tile %0d: idle during the return", tile));
      wait (idle[tile]);
    end
    close_train(tile);
    @(negedge core_clk);
    window[tile] = 1'b0;
    busy[tile]   = 1'b0;
  endtask

  // Request a train and stop its clock low after the first pulse, so that
  // the request times out with that one pulse given
  task automatic stop_after_first_pulse(int tile, int unsigned cycles);
    bit ok;
    fork
      begin
        wait (train_len[tile] == 1);
        @(negedge func_clk[tile]);
        func_stop[tile] = 1'b1;
      end
      request(tile, cycles, ok);
    join
    check(!ok && trains[tile].size() == 1 && trains[tile][0] == 1, $sformatf(
          "tile %0d: stopped train gave %p, acknowledged %0b", tile, trains[tile], ok));
  endtask

  task automatic expect_train(int tile, int unsigned want);
    check(trains[tile].size() == 1 && trains[tile][0] == want, $sformatf(
          "tile %0d: trains %p, want one of %0d pulses", tile, trains[tile], want));
  endtask

  task automatic normal_capture(int tile, int unsigned pulse_field, int unsigned spacing_field);
    bit ok;
    pulses[tile]  = 2'(pulse_field);
    spacing[tile] = 6'(spacing_field);
    request(tile, TIMEOUT_CYCLES, ok);
    check(ok, $sformatf("tile %0d: capture not acknowledged", tile));
    expect_train(tile, pulse_field + 1);
    repeat ($urandom_range(0, 7)) @(posedge core_clk);
  endtask

  task automatic scan_pulses_flow(int tile);
    longint asked;
    longint seen;
    busy[tile] = 1'b1;
    repeat (3) @(posedge core_clk);
    asked      = scan_asked[tile];
    seen       = scan_seen[tile];
    busy[tile] = 1'b0;
    repeat (20) @(posedge core_clk);

    // The window stays open until a pulse is asked, because its ten scan
    // cycles ask for none once in 1024 windows.
    while (scan_asked[tile] == asked) @(posedge core_clk);
    busy[tile] = 1'b1;
    repeat (3) @(posedge core_clk);
    check(scan_asked[tile] - asked == scan_seen[tile] - seen && scan_asked[tile] != asked,
          $sformatf(
          "tile %0d: %0d scan pulses asked, %0d seen",
          tile,
          scan_asked[tile] - asked,
          scan_seen[tile] - seen
          ));
    busy[tile] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  // Every train length and a spread of spacings, on one tile and then on
  // every tile at once
  task automatic all_trains(int tile);
    int unsigned spacings[6] = '{0, 1, 2, 3, 5, 63};
    for (int unsigned pulse_field = 0; pulse_field < 4; pulse_field++) begin
      foreach (spacings[i]) begin
        normal_capture(tile, pulse_field, spacings[i]);
      end
    end
    scan_pulses_flow(tile);
  endtask

  // A stopped functional clock, before the request and in the middle of a
  // train, gives a cancel and a clean return, and the next capture is whole.
  task automatic stopped_clock(int tile);
    bit ok;
    pulses[tile]    = 2'd0;
    spacing[tile]   = 6'd1;
    func_stop[tile] = 1'b1;
    request(tile, 100, ok);
    check(!ok, $sformatf("tile %0d: acknowledged with its clock stopped", tile));
    check(trains[tile].size() == 0, $sformatf("tile %0d: pulses with the clock stopped", tile));
    scan_pulses_flow(tile);
    func_stop[tile] = 1'b0;
    normal_capture(tile, 0, 1);

    // Stop after the first pulse of a long train, the clock held low
    pulses[tile]  = 2'd3;
    spacing[tile] = 6'd20;
    stop_after_first_pulse(tile, 200);
    scan_pulses_flow(tile);
    func_stop[tile] = 1'b0;
    repeat (20) @(posedge core_clk);
    normal_capture(tile, 2, 2);
    scan_pulses_flow(tile);
  endtask

  // A train stopped by its clock with the enable for its next pulse set is
  // cancelled. The next request, issued with the clock still stopped, must
  // see no pulse, and a request during which the clock starts again must get
  // one whole train of its own.
  task automatic stale_enable(int tile);
    bit ok;
    pulses[tile]  = 2'd3;
    spacing[tile] = 6'd1;
    stop_after_first_pulse(tile, 150);
    check(enable_at_stop[tile], $sformatf("tile %0d: train enable not set at the stop", tile));

    request(tile, 100, ok);
    check(!ok && trains[tile].size() == 0, $sformatf(
          "tile %0d: %p pulses with the clock still stopped", tile, trains[tile]));
    scan_pulses_flow(tile);

    pulses[tile]  = 2'd2;
    spacing[tile] = 6'd2;
    fork
      begin
        repeat ($urandom_range(5, 40)) @(posedge core_clk);
        func_stop[tile] = 1'b0;
      end
      request(tile, TIMEOUT_CYCLES, ok);
    join
    check(ok, $sformatf("tile %0d: capture not acknowledged after the restart", tile));
    expect_train(tile, 3);
    scan_pulses_flow(tile);
  endtask

  // An acknowledge that crosses a cancel is discarded, and the next request
  // gets its own train.
  task automatic late_acknowledge(int tile);
    pulses[tile]  = 2'd1;
    spacing[tile] = 6'd3;
    busy[tile]    = 1'b1;
    repeat (3) @(posedge core_clk);
    window[tile]          = 1'b1;
    train_len[tile]       = 0;
    restart_pending[tile] = 1'b0;
    trains[tile].delete();
    start[tile] <= 1'b1;
    @(posedge core_clk);
    start[tile] <= 1'b0;
    wait (ack_raised[tile]);
    cancel[tile] = 1'b1;
    @(posedge core_clk);
    #0.1ns cancel[tile] = 1'b0;
    repeat (40) begin
      @(posedge core_clk);
      check(!acked[tile], $sformatf("tile %0d: late acknowledge taken", tile));
    end
    wait (idle[tile]);
    close_train(tile);
    expect_train(tile, 2);
    @(negedge core_clk);
    window[tile] = 1'b0;
    busy[tile]   = 1'b0;
    normal_capture(tile, 1, 3);
    scan_pulses_flow(tile);
  endtask

  // A functional reset in the middle of a train stops it at once, and the
  // request still pending is then served with a whole train. A reset held
  // past the timeout gives a cancel and a clean return.
  task automatic reset_mid_train(int tile);
    bit ok;
    pulses[tile]  = 2'd3;
    spacing[tile] = 6'd9;
    fork
      begin
        wait (train_len[tile] == 2);
        #($urandom_range(0, 3000) * 1ps);
        func_rst_n[tile] = 1'b0;
        #($urandom_range(5000, 30000) * 1ps);
        func_rst_n[tile] = 1'b1;
      end
      request(tile, TIMEOUT_CYCLES, ok);
    join
    check(ok && trains[tile].size() == 2 && trains[tile][0] == 2 && trains[tile][1] == 4, $sformatf(
          "tile %0d: reset mid-train gave %p, acknowledged %0b", tile, trains[tile], ok));
    scan_pulses_flow(tile);

    fork
      begin
        wait (train_len[tile] == 1);
        #($urandom_range(0, 3000) * 1ps);
        func_rst_n[tile] = 1'b0;
      end
      request(tile, 150, ok);
    join
    check(!ok && trains[tile].size() == 1 && trains[tile][0] == 1, $sformatf(
          "tile %0d: reset held gave %p, acknowledged %0b", tile, trains[tile], ok));
    scan_pulses_flow(tile);
    #($urandom_range(0, 3000) * 1ps);
    func_rst_n[tile] = 1'b1;
    repeat (10) @(posedge core_clk);
    normal_capture(tile, 3, 1);
  endtask

  // Every tile at once
  // Each tile runs from a process of its own, not from a fork in a loop. The
  // coverage model keeps one copy of a task variable that a wait or an event
  // control reads for each place the task is called from, so tiles forked
  // from one call would share their tile number there.
  event             start_trains;
  event             start_corners;
  bit   [TILES-1:0] trains_done;
  bit   [TILES-1:0] corners_done;

  for (genvar tile = 0; tile < TILES; tile++) begin : g_sequence
    initial begin
      @(start_trains);
      all_trains(tile);
      trains_done[tile] = 1'b1;

      @(start_corners);
      stopped_clock(tile);
      stale_enable(tile);
      late_acknowledge(tile);
      reset_mid_train(tile);
      corners_done[tile] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    errors        = 0;
    checks        = 0;
    core_rst_n    = 1'b0;
    func_rst_n    = '0;
    func_stop     = '0;
    start         = '0;
    cancel        = '0;
    busy          = '0;
    phase         = 1'b0;
    scan_pulse_en = '0;
    pulses        = '0;
    spacing       = '{default: 6'd1};
    for (int tile = 0; tile < TILES; tile++) begin
      window[tile]          = 1'b0;
      cut_allowed[tile]     = 1'b0;
      rise_time[tile]       = -1;
      fall_time[tile]       = -1;
      train_len[tile]       = 0;
      scan_seen[tile]       = 0;
      scan_asked[tile]      = 0;
      restart_pending[tile] = 1'b0;
    end
    #1ps;
    for (int tile = 0; tile < TILES; tile++) begin
      $display("tile %0d: functional period %0.3f ns", tile, func_period[tile]);
    end
    #20ns;
    func_rst_n = '1;
    repeat (4) @(posedge core_clk);
    core_rst_n = 1'b1;
    repeat (10) @(posedge core_clk);

    all_trains(0);
    $display("every train on tile 0 done, %0d checks", checks);

    ->start_trains;
    wait (&trains_done);
    $display("every train on all tiles at once done, %0d checks", checks);

    ->start_corners;
    wait (&corners_done);
    $display("stopped clocks, late acknowledges and resets done, %0d checks", checks);

    if (errors == 0 && checks >= MIN_CHECKS) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
