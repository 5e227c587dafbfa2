// =============================================================================
// tb_clock_bench.sv : clock gate and clock mux edge checks
// =============================================================================
module tb_clock_bench (
    input  logic        clk0,
    input  logic        clk1,
    input  logic        run,
    output int unsigned checks,
    output int unsigned errors
);

  // The mux checks sample half a picosecond after an event. Clock edges and
  // reset changes fall on whole picoseconds, so no check shares a time step
  // with them.
  timeunit 1ns; timeprecision 100fs;

  // ---------------------------------------------------------------------------
  // Clock periods, measured
  // ---------------------------------------------------------------------------
  realtime period0 = 0.0;
  realtime period1 = 0.0;
  realtime rise0 = 0.0;
  realtime fall0 = 0.0;
  realtime rise1 = 0.0;
  realtime fall1 = 0.0;

  always @(posedge clk0) begin
    if (rise0 > 0.0) period0 = $realtime - rise0;
    rise0 = $realtime;
  end

  always @(negedge clk0) fall0 = $realtime;

  always @(posedge clk1) begin
    if (rise1 > 0.0) period1 = $realtime - rise1;
    rise1 = $realtime;
  end

  always @(negedge clk1) fall1 = $realtime;

  initial begin
    checks = 0;
    errors = 0;
  end

  // Random hold of a select, some long, some short
  task automatic hold_select();
    if ($urandom_range(0, 3) == 0) begin
      #($urandom_range(1, 8000) / 1000.0);
    end else begin
      #($urandom_range(20000, 300000) / 1000.0);
    end
  endtask

  function automatic realtime shortest_phase();
    return (period0 < period1 ? period0 : period1) / 2.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Check tally
  // ---------------------------------------------------------------------------
  localparam int KINDS = 15;
  localparam int MUX_RESET_CUT = 0;
  localparam int MUX_RELEASE = 1;
  // clk1_taken kinds, two slots apart, the second for the core mux
  localparam int TAKEN_PASS = 2;
  localparam int TAKEN_HOLD = 3;
  localparam int CORE_FOLLOW = 6;
  localparam int CORE_PHASE = 7;
  localparam int CORE_EDGE = 8;
  localparam int CORE_WHOLE = 9;
  localparam int CORE_CLK1_OFF = 10;
  localparam int CORE_ENTRY = 11;
  localparam int CORE_RESET_FOLLOW = 12;
  localparam int CORE_RELEASE = 13;
  localparam int CORE_STOPPED_HIGH = 14;

  int unsigned fired[KINDS];
  string kind_names[KINDS] = '{
      "mux output cut by the reset",
      "mux release without an edge",
      "mux clk1 pulse passed with clk1_taken",
      "mux clk1 pulse held without clk1_taken",
      "core mux clk1 pulse passed with clk1_taken",
      "core mux clk1 pulse held without clk1_taken",
      "core mux follows the settled select",
      "core mux phase length",
      "core mux edge on a clock edge",
      "core mux whole clk0 pulse",
      "core mux clk1 side off in reset",
      "core mux reset while following clk0",
      "core mux follows clk0 in reset",
      "core mux release",
      "core mux follows clk0 with clk1 stopped high"
  };

  function automatic bit tally(int kind, bit ok);
    checks++;
    fired[kind]++;
    if (!ok) errors++;
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic en;
  logic test_en;
  logic gclk;
  logic gate_expected;

  ppr_clock_gate u_gate (
      .clk    (clk0),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  // Enables change at random points of both clock phases, never on an edge.
  initial begin
    en      = 1'b0;
    test_en = 1'b0;
    forever begin
      @(clk0);
      #((0.05 + 0.9 * $urandom_range(0, 1000) / 1000.0) * (period0 > 0.0 ? period0 : 4.0) / 2.0);
      if ($urandom_range(0, 1) == 0) begin
        en = !en;
      end
      if ($urandom_range(0, 9) == 0) begin
        test_en = !test_en;
      end
    end
  end

  // The enable in force for a high phase is the one seen as clk0 rises.
  always @(posedge clk0) begin
    gate_expected = en || test_en;
    #0.001;
    checks++;
    if (gclk !== gate_expected) begin
      errors++;
      $error("clock_gate: gclk is %b after the rise, expected %b", gclk, gate_expected);
    end
  end

  always @(negedge clk0) begin
    #0.001;
    checks++;
    if (gclk !== 1'b0) begin
      errors++;
      $error("clock_gate: gclk is %b while clk is low", gclk);
    end
  end

  // Every gated edge is a clock edge.
  always @(gclk) begin
    checks++;
    if (gclk === 1'b1 && $realtime != rise0 || gclk === 1'b0 && $realtime != fall0) begin
      errors++;
      $error("clock_gate: gclk changed to %b away from a clock edge", gclk);
    end
  end

  // ---------------------------------------------------------------------------
  // Mux clocks
  // ---------------------------------------------------------------------------
  // The muxes take copies of the clocks made here, so that the time of every
  // edge and the clk1_taken seen by a clk1 rising edge are recorded before a
  // mux sees the edge. The functional clock follows clk1 but stops now and
  // then, high or low, for 10 to 100 of its periods. After half the select
  // changes of the core mux it also stops within six edges, for 1 to 20
  // periods, so that a stop often lands inside a switch.
  logic          mux_clk0 = 1'b0;
  logic          mux_clk1 = 1'b0;
  logic          func_clk1 = 1'b0;
  int            edges0 = 0;
  int            func_edges = 0;
  realtime       edge0_rise = 0.0;
  realtime       edge0_fall = 0.0;
  realtime       func_rise = 0.0;
  realtime       func_fall = 0.0;
  realtime       func_resume = 0.0;
  bit            func_stopped = 1'b0;
  int            func_hold = 0;
  int            func_stop_in = -1;
  int            stops_high = 0;
  int            stops_low = 0;

  logic          clk1_taken;
  logic          core_taken;
  logic    [1:0] taken_before = 2'b00;

  always @(clk0) begin
    if (clk0 !== mux_clk0) begin
      if (clk0) edge0_rise = $realtime;
      else edge0_fall = $realtime;
      edges0++;
      mux_clk0 = clk0;
    end
  end

  always @(clk1) begin
    if (clk1 !== mux_clk1) begin
      if (clk1) taken_before[0] = clk1_taken;
      mux_clk1 = clk1;
    end

    if (clk1 !== func_clk1) begin
      if (func_hold > 0) begin
        func_hold--;
      end else begin
        if (func_stopped) begin
          func_stopped = 1'b0;
          func_resume  = $realtime;
        end
        if (clk1) begin
          func_rise       = $realtime;
          taken_before[1] = core_taken;
        end else begin
          func_fall = $realtime;
        end
        func_edges++;
        func_clk1 = clk1;
        if (func_stop_in >= 0) func_stop_in--;

        if (func_stop_in == 0 || $urandom_range(0, 199) == 0) begin
          func_hold    = func_stop_in == 0 ? $urandom_range(1, 20) : $urandom_range(10, 100);
          func_stopped = 1'b1;
          if (clk1) stops_high++;
          else stops_low++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clock mux, off in reset
  // ---------------------------------------------------------------------------
  logic    mux_rst_n;
  logic    sel;
  logic    clk_out;
  realtime sel_time = 0.0;
  realtime out_edge = 0.0;
  realtime mux_reset_time = 0.0;
  realtime mux_release_time = 0.0;
  int unsigned switches = 0;

  ppr_clock_mux u_mux (
      .clk0      (mux_clk0),
      .clk1      (mux_clk1),
      .rst_n     (mux_rst_n),
      .sel       (sel),
      .clk_out   (clk_out),
      .clk1_taken(clk1_taken)
  );

  // Select changes at random times, some held for long, some short.
  initial begin
    mux_rst_n = 1'b0;
    sel       = 1'b0;
    #50;
    mux_rst_n = 1'b1;
    sel_time  = $realtime;
    forever begin
      hold_select();
      if ($urandom_range(0, 29) == 0) begin
        mux_rst_n      = 1'b0;
        mux_reset_time = $realtime;
        #($urandom_range(1000, 20000) / 1000.0);
        mux_rst_n = 1'b1;
        sel_time  = $realtime;
      end
      sel      = !sel;
      sel_time = $realtime;
      switches++;
    end
  end

  // No high or low phase of the output is shorter than half the faster period.
  // A reset may cut the phase it lands in.
  always @(clk_out) begin
    if (period0 > 0.0 && period1 > 0.0 && out_edge > 0.0 && mux_reset_time < out_edge) begin
      checks++;
      if ($realtime - out_edge < shortest_phase() - 0.002) begin
        errors++;
        $error("clock_mux: %s phase of %0.3f ns, shortest allowed %0.3f ns",
               clk_out ? "low" : "high", $realtime - out_edge, shortest_phase());
      end
    end
    out_edge = $realtime;
  end

  // Once the select has settled, the output follows the selected clock.
  function automatic bit settled();
    return $realtime - sel_time > 4.0 * (period0 + period1) && mux_rst_n === 1'b1;
  endfunction

  always @(clk0 or clk1) begin
    #0.001;
    if (run && settled()) begin
      checks++;
      if (clk_out !== (sel ? clk1 : clk0)) begin
        errors++;
        $error("clock_mux: output %b, selected clock %0d is %b", clk_out, sel, sel ? clk1 : clk0);
      end
    end else if (mux_rst_n === 1'b0) begin
      checks++;
      if (clk_out !== 1'b0) begin
        errors++;
        $error("clock_mux: output %b in reset", clk_out);
      end
    end
  end

  // The reset cuts a high phase at once, and the release makes no edge.
  always @(negedge mux_rst_n) begin
    #0.0005;
    if (!tally(MUX_RESET_CUT, clk_out === 1'b0)) begin
      $error("clock_mux: output %b just after the reset fell", clk_out);
    end
  end

  always @(posedge mux_rst_n) begin
    mux_release_time = $realtime;
    #0.0005;
    if (!tally(MUX_RELEASE, clk_out === 1'b0 && out_edge < mux_release_time)) begin
      $error("clock_mux: output %b, last edge at %0.3f ns, at the release", clk_out, out_edge);
    end
  end

  // ---------------------------------------------------------------------------
  // Clock mux, on clk0 in reset
  // ---------------------------------------------------------------------------
  // Driven as in the core: clk0 always runs, clk1 is the functional clock,
  // and the reset is a flop on the clk0 falling edge. A third of the resets
  // fall at an arbitrary time instead. The select goes low with the reset.
  localparam int FOLLOW_NONE = 0;
  localparam int FOLLOW_CLK0 = 1;
  localparam int FOLLOW_CLK1 = 2;

  logic        core_rst_n;
  logic        core_sel;
  logic        core_out;
  bit          core_arbitrary = 1'b0;
  realtime     core_reset_time = 0.0;
  realtime     core_release_time = 0.0;
  realtime     core_sel_time = 0.0;
  int          core_follow = FOLLOW_NONE;
  int unsigned core_switches = 0;
  int unsigned core_resets = 0;
  int unsigned core_arbitrary_resets = 0;
  int unsigned core_high_releases = 0;
  int unsigned core_cuts = 0;

  ppr_clock_mux #(
      .RESET_CLK0(1'b1)
  ) u_core_mux (
      .clk0      (mux_clk0),
      .clk1      (func_clk1),
      .rst_n     (core_rst_n),
      .sel       (core_sel),
      .clk_out   (core_out),
      .clk1_taken(core_taken)
  );

  initial begin
    core_rst_n = 1'b0;
    core_sel   = 1'b0;
    #50;
    @(negedge mux_clk0);
    core_release_time = $realtime;
    core_rst_n <= 1'b1;
    forever begin
      hold_select();

      if ($urandom_range(0, 5) == 0) begin
        core_arbitrary = $urandom_range(0, 2) == 0;
        @(negedge mux_clk0);
        if (core_arbitrary) begin
          #((2 * $urandom_range(0, 4499) + 1) / 1000.0);
          core_reset_time = $realtime;
          core_rst_n      = 1'b0;
          core_arbitrary_resets++;
        end else begin
          core_reset_time = $realtime;
          core_rst_n <= 1'b0;
        end
        core_sel      = 1'b0;
        core_sel_time = $realtime;
        core_resets++;
        repeat ($urandom_range(2, 20)) @(negedge mux_clk0);
        core_release_time = $realtime;
        core_rst_n <= 1'b1;
      end else begin
        core_sel      = !core_sel;
        core_sel_time = $realtime;
        core_follow   = FOLLOW_NONE;
        if ($urandom_range(0, 1) == 0) func_stop_in = $urandom_range(1, 6);
        core_switches++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Core mux output edges
  // ---------------------------------------------------------------------------
  // Every rise is a clock rise, and every fall is the fall of the clock that
  // started the high phase, so a pulse from clk0 is a whole clk0 high phase.
  // A reset may cut a high phase from clk1. The low phase in which such a
  // reset fell may be short when the reset fell at an arbitrary time, and is
  // otherwise at least half a clk0 period.
  int      core_edges = 0;
  logic    core_level = 1'b0;
  bit      core_seen = 1'b0;
  realtime core_edge_time = 0.0;
  realtime core_high_start = 0.0;
  bit      core_high_from0 = 1'b0;
  bit      core_high_from1 = 1'b0;
  bit      core_last_from1 = 1'b0;
  bit      core_from0;
  bit      core_from1;
  bit      core_after_cut;
  bit      core_cut;
  bit      core_ok;
  realtime core_bound;

  always @(core_out) begin
    core_edges++;
    if (!core_seen) begin
      core_seen = 1'b1;
    end else if (core_level === 1'b0 && core_out === 1'b1) begin
      core_from0 = $realtime == edge0_rise;
      core_from1 = $realtime == func_rise;
      if (!tally(CORE_EDGE, core_from0 || core_from1)) begin
        $error("clock_mux core: output rose away from a clock rise");
      end

      if (period0 > 0.0 && period1 > 0.0) begin
        core_after_cut = core_reset_time >= core_edge_time && core_last_from1;
        core_bound     = core_after_cut ? period0 / 2.0 : shortest_phase();
        core_ok        = $realtime - core_edge_time >= core_bound - 0.002;
        if (!(core_after_cut && core_arbitrary) && !tally(CORE_PHASE, core_ok)) begin
          $error("clock_mux core: low phase of %0.3f ns, shortest allowed %0.3f ns",
                 $realtime - core_edge_time, core_bound);
        end
      end

      core_high_from0 = core_from0;
      core_high_from1 = core_from1;
      core_high_start = $realtime;
    end else if (core_level === 1'b1 && core_out === 1'b0) begin
      core_from0 = $realtime == edge0_fall && edge0_rise == core_high_start;
      core_from1 = $realtime == func_fall && func_rise == core_high_start;
      core_cut   = $realtime == core_reset_time && core_high_from1;
      if (core_cut) core_cuts++;

      if (core_high_from0 && !core_high_from1) begin
        if (!tally(CORE_WHOLE, core_from0)) begin
          $error("clock_mux core: clk0 pulse from %0.3f ns ended %0.3f ns later, not whole",
                 core_high_start, $realtime - core_high_start);
        end
      end else if (!core_cut) begin
        if (!tally(CORE_EDGE, core_high_from0 && core_from0 || core_high_from1 && core_from1)) begin
          $error("clock_mux core: output fell away from the fall of its clock");
        end
      end

      core_ok = $realtime - core_high_start >= shortest_phase() - 0.002;
      if (period0 > 0.0 && period1 > 0.0 && !core_cut && !tally(CORE_PHASE, core_ok)) begin
        $error("clock_mux core: high phase of %0.3f ns, shortest allowed %0.3f ns",
               $realtime - core_high_start, shortest_phase());
      end
      core_last_from1 = core_high_from1;
    end else begin
      void'(tally(CORE_EDGE, 1'b0));
      $error("clock_mux core: output went from %b to %b", core_level, core_out);
    end
    core_level     = core_out;
    core_edge_time = $realtime;
  end

  // ---------------------------------------------------------------------------
  // Core mux output against the clocks
  // ---------------------------------------------------------------------------
  // While the output follows a clock, it equals that clock after each event
  // and has made exactly as many edges. It follows clk0 from the reset when
  // clk0 is low then or already passes, and otherwise from the first clk0
  // falling edge in reset, until the select rises after the release. Out of
  // reset it follows the select once that has settled with clk1 running.
  realtime core_checked = 0.0;
  int      core_offset = 0;
  int      core_lead0;
  int      core_lead1;
  bit      core_fell0;
  bit      core_watch_high = 1'b0;

  function automatic bit core_settled();
    realtime start;
    start = core_sel_time > func_resume ? core_sel_time : func_resume;
    start = start > core_release_time ? start : core_release_time;
    return !func_stopped && period0 > 0.0 && period1 > 0.0 &&
        $realtime - start > 4.0 * (period0 + period1);
  endfunction

  always @(mux_clk0 or func_clk1 or core_rst_n) begin
    #0.0005;
    core_fell0 = edge0_fall > core_checked;
    core_lead0 = core_edges - edges0;
    core_lead1 = core_edges - func_edges;

    if (core_fell0 && core_out === 1'b1 && core_high_from0 && !core_high_from1) begin
      void'(tally(CORE_WHOLE, 1'b0));
      $error("clock_mux core: clk0 pulse from %0.3f ns still high after the clk0 fall",
             core_high_start);
    end

    if (core_reset_time > core_checked) begin
      if (!tally(CORE_CLK1_OFF, core_out !== 1'b1 || core_high_from0)) begin
        $error("clock_mux core: clk1 pulse still passes just after the reset fell");
      end
      if (core_follow == FOLLOW_CLK0) begin
        if (!tally(CORE_ENTRY, core_out === mux_clk0 && core_lead0 == core_offset)) begin
          $error("clock_mux core: reset changed the output (%b, %0d edges off clk0)", core_out,
                 core_lead0 - core_offset);
        end
      end else if (mux_clk0 === 1'b0) begin
        core_follow = FOLLOW_CLK0;
        core_offset = core_lead0;
        if (!tally(CORE_RESET_FOLLOW, core_out === 1'b0)) begin
          $error("clock_mux core: output %b after the reset fell with clk0 low", core_out);
        end
      end else begin
        core_follow = FOLLOW_NONE;
      end
    end else if (core_rst_n === 1'b0) begin
      if (core_follow != FOLLOW_CLK0 && core_fell0) begin
        core_follow = FOLLOW_CLK0;
        core_offset = core_lead0;
      end
      if (core_follow == FOLLOW_CLK0) begin
        if (!tally(CORE_RESET_FOLLOW, core_out === mux_clk0 && core_lead0 == core_offset)) begin
          $error("clock_mux core: output %b in reset, clk0 %b, %0d edges off", core_out, mux_clk0,
                 core_lead0 - core_offset);
        end
      end else if (!tally(CORE_CLK1_OFF, core_out !== 1'b1 || core_high_from0)) begin
        $error("clock_mux core: clk1 pulse passes in reset");
      end
    end else if (core_release_time > core_checked) begin
      core_ok = core_follow == FOLLOW_CLK0 && core_out === mux_clk0 && core_lead0 == core_offset;
      if (!tally(CORE_RELEASE, core_ok)) begin
        $error("clock_mux core: output %b at the release, clk0 %b, %0d edges off", core_out,
               mux_clk0, core_lead0 - core_offset);
      end
      core_watch_high = func_stopped && func_clk1 === 1'b1;
      if (core_watch_high) core_high_releases++;
    end else begin
      if (core_follow == FOLLOW_NONE && core_settled()) begin
        core_follow = core_sel ? FOLLOW_CLK1 : FOLLOW_CLK0;
        core_offset = core_sel ? core_lead1 : core_lead0;
      end
      core_watch_high &= func_stopped && func_clk1 === 1'b1 && core_follow == FOLLOW_CLK0;

      if (core_follow == FOLLOW_CLK0) begin
        core_ok = core_out === mux_clk0 && core_lead0 == core_offset;
        if (!tally(core_watch_high ? CORE_STOPPED_HIGH : CORE_FOLLOW, core_ok)) begin
          $error("clock_mux core: output %b, clk0 %b, %0d edges off%s", core_out, mux_clk0,
                 core_lead0 - core_offset, core_watch_high ? ", clk1 stopped high" : "");
        end
      end else if (core_follow == FOLLOW_CLK1) begin
        if (!tally(CORE_FOLLOW, core_out === func_clk1 && core_lead1 == core_offset)) begin
          $error("clock_mux core: output %b, clk1 %b, %0d edges off", core_out, func_clk1,
                 core_lead1 - core_offset);
        end
      end
    end
    core_checked = $realtime;
  end

  // ---------------------------------------------------------------------------
  // clk1_taken, both muxes
  // ---------------------------------------------------------------------------
  // clk1_taken as a clk1 rising edge sees it tells whether the clk1 pulse of
  // that edge passes whole (high) or does not start (low). A pulse is left out
  // when the reset changed since the rising edge before it, or when clk0 rose
  // with it.
  function automatic realtime last_reset(int side);
    realtime fall;
    realtime rise;
    fall = side ? core_reset_time : mux_reset_time;
    rise = side ? core_release_time : mux_release_time;
    return fall > rise ? fall : rise;
  endfunction

  wire [1:0] taken_clk1 = {func_clk1, mux_clk1};
  wire [1:0] taken_rst_n = {core_rst_n, mux_rst_n};
  wire [1:0] taken_out = {core_out, clk_out};

  for (genvar side = 0; side < 2; side++) begin : g_taken
    realtime     rise = 0.0;
    realtime     fall = 0.0;
    realtime     since = 0.0;
    realtime     out_rise = 0.0;
    realtime     out_fall = 0.0;
    int unsigned out_edges = 0;
    int unsigned edges_at_rise = 0;
    bit          expected = 1'b0;
    bit          pending = 1'b0;
    bit          started = 1'b0;
    bit          whole;

    always @(taken_out[side]) begin
      if (taken_out[side] === 1'b1) out_rise = $realtime;
      else out_fall = $realtime;
      out_edges++;
    end

    always @(posedge taken_clk1[side]) begin
      since    = rise;
      rise     = $realtime;
      expected = taken_before[side];
      #0.0005;
      pending = since > 0.0 && last_reset(side) < since && taken_rst_n[side] === 1'b1 &&
          edge0_rise != rise;
      started = out_rise == rise && taken_out[side] === 1'b1;
      edges_at_rise = out_edges;
    end

    always @(negedge taken_clk1[side]) begin
      fall = $realtime;
      #0.0005;
      if (pending && last_reset(side) < since && taken_rst_n[side] === 1'b1) begin
        if (expected) begin
          whole = started && out_edges == edges_at_rise + 1 && out_fall == fall &&
              taken_out[side] === 1'b0;
          if (!tally(TAKEN_PASS + 2 * side, whole)) begin
            $error("%s: clk1_taken high, clk1 pulse from %0.3f ns not passed whole",
                   side ? "clock_mux core" : "clock_mux", rise);
          end
        end else if (!tally(TAKEN_HOLD + 2 * side, !started)) begin
          $error("%s: clk1_taken low, clk1 pulse from %0.3f ns passed",
                 side ? "clock_mux core" : "clock_mux", rise);
        end
      end
      pending = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Check counts
  // ---------------------------------------------------------------------------
  // Every kind of mux check must have run in the seed.
  initial begin
    @(posedge run);
    @(negedge run);
    $display("clock_mux core: %0d switches, %0d resets (%0d at arbitrary times), %0d clk1 cuts",
             core_switches, core_resets, core_arbitrary_resets, core_cuts);
    $display("clock_mux core: clk1 stopped %0d times high, %0d low, %0d releases while high",
             stops_high, stops_low, core_high_releases);
    for (int kind = 0; kind < KINDS; kind++) begin
      $display("clock_mux: %0d checks of %s", fired[kind], kind_names[kind]);
      if (fired[kind] == 0) begin
        errors++;
        $error("clock_mux: no check of %s ran", kind_names[kind]);
      end
    end
  end

endmodule
