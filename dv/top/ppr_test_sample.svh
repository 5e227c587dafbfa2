// =============================================================================
// ppr_test_sample.svh : scan response sampling at the shift edge
// =============================================================================

// -----------------------------------------------------------------------------
// The bit returned for every shift, with chains at both ends of the delay
// -----------------------------------------------------------------------------
// Every chain holds alternating bits and takes alternating stimulus, so every
// sample differs from the one before it and from the bit that the chain
// presents after its shift, and a capture inverts the bit that the first
// shift returns. The expected SCANR of the model decides.
//
// Half the channels of every tile change their output 256 ps after their
// edge. A sample taken from the falling chan_clk on, one core cycle after the
// edge or at the next shift edge returns the bit after the shift from these,
// at every D. The other half change at 2,048 ps, at D = 2 and D = 5, across
// pauses for short data between SCANs and inside compared rounds (default
// build), so a sample taken less than 2,048 ps after the previous shift edge
// returns the bit before the previous shift. At D = 5 they also change at
// 12,288 ps, 512 ps before the next shift edge. That is past the largest
// input delay of the port but within the scan period, and a sample at any
// core clock edge or falling edge before the shift edge, one core cycle after
// the previous shift edge included, then returns the bit before the previous
// shift. A sample of the first shift taken before the capture returns the bit
// that the capture replaced.
class ppr_test_sample_edge extends ppr_test_capture_base;
  localparam int unsigned TILE_A = 0;
  localparam int unsigned TILE_B = 1;
  localparam int unsigned SHORT_GROUPS = 10;
  localparam int unsigned LARGE_D = 5;
  localparam int unsigned LATE_PS = LARGE_D * CORE_PERIOD_PS - 512;
  localparam int unsigned PROBE = 1;

  // Compare at D = 2, with 3R above 256 bits so that every round pauses
  localparam int unsigned ROUND = 96;

  // First stimulus bit of the next SCAN on every channel
  bit          phase;

  // Alternation in the expected SCANRs, by slot
  int unsigned logged;
  bit          last_bits        [NUM_CHANS];
  bit          have_last;
  int unsigned changes;
  int unsigned changes_expected;

  function new(string name);
    super.new(name);
    min_checks = 1000;
  endfunction

  // ---------------------------------------------------------------------------
  // Chains
  // ---------------------------------------------------------------------------
  // Cell 0 holds the inverse of the first stimulus bit, and tile 2 copies
  // tile 1 for the broadcast compare
  virtual function void setup_chains();
    super.setup_chains();
    foreach (env.banks[0].chains[c]) begin
      ppr_chain chain = env.banks[0].chains[c];
      for (int i = 0; i < chain.length; i++) chain.set(i, ~phase ^ i[0]);
    end
    for (int c = 0; c < GROUP_CHANS; c++)
    env.banks[0].chains[TILE_B*GROUP_CHANS+c].copy_from(env.banks[0].chains[TILE_A*GROUP_CHANS+c]);
    env.models[0].sync_chains(env.banks[0]);
    set_delays(SCAN_OUT_DELAY_MIN_PS, SCAN_OUT_DELAY_MAX_PS);
  endfunction

  // Neighbouring channels and the same channel of neighbouring tiles differ
  function void set_delays(int unsigned early_ps, int unsigned late_ps);
    foreach (env.banks[0].out_delay_ps[c])
    env.banks[0].out_delay_ps[c] = (c + c / GROUP_CHANS) % 2 ? late_ps : early_ps;
    ppr_log::note($sformatf("scan output delays %0d ps and %0d ps", early_ps, late_ps));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // SCAN to every selected channel at interleave 1, R = N, even CYCLES
  function ppr_pkt_scan alternating(bit [3:0] icsu, int unsigned cycles);
    ppr_pkt_scan pkt;
    int unsigned n = slots(0, SCAN_ID_ALL);
    if (icsu[ICSU_C] && env.models[0].capture_pulses % 2) phase = ~phase;
    pkt = scan(0, SCAN_ID_ALL, icsu, cycles);
    for (int k = 0; k < cycles; k++)
    for (int j = 0; j < n; j++) pkt.set_bit(k * n + j, phase ^ k[0]);
    return pkt;
  endfunction

  // Broadcast SCAN in expected-and-mask compare, the expected bits predicted
  // from the model's chains of tile 1
  function ppr_pkt_scan compared(int unsigned cycles);
    int unsigned span = 3 * ROUND;
    ppr_pkt_scan pkt = ppr_pkt_scan::make(
        SCAN_ID_BCAST, 4'b0010, cycles, ceil_div(cycles * span, COL_BITS), 1'b1
    );
    for (int j = 0; j < GROUP_CHANS; j++) begin
      ppr_chain copy = new();
      copy.copy_from(env.models[0].chains[TILE_A*GROUP_CHANS+j]);
      for (int k = 0; k < cycles; k++) begin
        pkt.set_bit(k * span + j, phase ^ k[0]);
        pkt.set_bit(k * span + ROUND + j, copy.scan_out());
        pkt.set_bit(k * span + 2 * ROUND + j, 1'b1);
        copy.shift(phase ^ k[0]);
      end
    end
    return pkt;
  endfunction

  task set_divider(int unsigned divider, int unsigned round = 0);
    quiet();
    pin_write(0, IR_SCAN, {13'd0, 13'(round), 2'd0, 4'(divider)});
    env.jtag[0].idle(8);
  endtask

  // ---------------------------------------------------------------------------
  // Checks of the test's own strength
  // ---------------------------------------------------------------------------
  // Every expected sample must differ from the one before it, and the first
  // after a capture from the bit that the capture replaced. A SCANR that did
  // not match is missing from the log, so every set starts afresh.
  function void tally(int unsigned slots, int unsigned round);
    ppr_pkt_scan resp;
    have_last = 1'b0;
    for (; logged < env.models[0].resp_log.size(); logged++) begin
      if (env.models[0].resp_log[logged].code != RSP_SCANR) continue;
      void'($cast(resp, env.models[0].resp_log[logged]));
      for (int j = 0; j < slots; j++) begin
        if (have_last) begin
          bit presented = ~last_bits[j];
          bit captured = presented ^ env.models[0].capture_pulses[0];
          bit first = resp.flag(ICSU_C) ? captured : presented;
          changes_expected++;
          if (resp.get_bit(j) == first) changes++;
        end
        for (int k = 1; k < resp.cycles; k++) begin
          changes_expected++;
          if (resp.get_bit(k * round + j) != resp.get_bit((k - 1) * round + j)) changes++;
        end
        last_bits[j] = resp.get_bit((resp.cycles - 1) * round + j);
      end
      have_last = 1'b1;
    end
  endfunction

  // Gaps of the probe channel longer than one scan cycle, and the gap ahead
  // of its shift index, in scan cycles
  function int unsigned gaps(int unsigned divider, int unsigned index, output real ahead);
    ppr_chain_bank bank = env.banks[0];
    realtime       scan_cycle = divider * CORE_PERIOD / (1.0 + vif.ppm[1] * 1.0e-6);
    int unsigned   count;
    ahead = 0.0;
    for (int i = 1; i < bank.probe_times.size(); i++) begin
      realtime gap = bank.probe_times[i] - bank.probe_times[i-1];
      if (gap > scan_cycle + 0.05ns) count++;
      if (i == index) ahead = gap / scan_cycle;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // One set of SCANs at the divider in force
  // ---------------------------------------------------------------------------
  task shift_set(string label, int unsigned divider);
    int unsigned base_count = responses(0);
    real         pause;

    env.banks[0].probe = TILE_A * GROUP_CHANS + PROBE;
    env.banks[0].probe_times.delete();

    // Back to back, then a pause for data after shift 40
    send(alternating(4'b0010, 24));
    send(alternating(4'b0010, 16));
    quiet();
    env.wait_cycles(40);
    send(alternating(4'b0010, 8));

    // The first shift after a capture returns the captured bit
    send(alternating(4'b0110, 12));
    send(alternating(4'b0011, 10));
    quiet();

    env.banks[0].probe = -1;
    void'(gaps(divider, 40, pause));
    ppr_log::check(responses(0) == base_count + 5, $sformatf(
                   "%s: %0d of 5 SCANRs", label, responses(0) - base_count));
    ppr_log::check(
        env.banks[0].probe_times.size() == 70, $sformatf(
        "%s: %0d shifts on the probe channel, expected 70", label, env.banks[0].probe_times.size()
        ));
    ppr_log::check(pause > 4.0, $sformatf(
                   "%s: pause of %0.2f scan cycles between shifts 39 and 40", label, pause));
    tally(2 * GROUP_CHANS, 2 * GROUP_CHANS);
  endtask

  virtual task body();
    bit [15:0] entries[$];

    enumerate();
    target(0);

    // Ten tiles need more data than one lane brings, so that the scan clock
    // waits for every SCAN after the first
    repeat (SHORT_GROUPS) entries.push_back(16'hFFFF);
    send(chsel(0, TILE_A + 1, entries));
    quiet();
    begin
      int unsigned base_count = responses(0);
      int unsigned paused;
      real         first;
      env.banks[0].probe = TILE_A * GROUP_CHANS + PROBE;
      env.banks[0].probe_times.delete();
      repeat (8) send(alternating(4'b0010, 16));
      quiet();
      env.banks[0].probe = -1;
      paused = gaps(2, 0, first);
      ppr_log::measure("sample_edge_short_data_pauses", real'(paused), "gaps");
      ppr_log::check(responses(0) == base_count + 8, $sformatf(
                     "short data: %0d of 8 SCANRs", responses(0) - base_count));
      ppr_log::check(paused > 0, "short data: the scan clock never paused between shifts");
      tally(SHORT_GROUPS * GROUP_CHANS, SHORT_GROUPS * GROUP_CHANS);
    end

    // Tiles 1 and 2 alone
    foreach (entries[g]) entries[g] = g < 2 ? 16'hFFFF : 16'h0000;
    send(chsel(0, TILE_A + 1, entries));
    quiet();

    shift_set("D = 2", 2);

    set_divider(LARGE_D);
    shift_set($sformatf("D = %0d", LARGE_D), LARGE_D);

    set_delays(SCAN_OUT_DELAY_MIN_PS, LATE_PS);
    shift_set($sformatf("D = %0d, late chains", LARGE_D), LARGE_D);

    // Rounds that pause inside one SCAN, in builds with compare
    if (CFG_BUILD.has_compare) begin
      int unsigned base_count;
      int unsigned paused;
      real         first;

      set_delays(SCAN_OUT_DELAY_MIN_PS, SCAN_OUT_DELAY_MAX_PS);
      send(chsel(0, GROUP_BCAST, '{16'hFFFF}));
      quiet();
      pin_write(0, IR_GROUP, 32'h1 << TILE_A | 32'h1 << TILE_B);
      write_compare(0, 2'd2);
      set_divider(2, ROUND);
      base_count = responses(0);
      env.banks[0].probe = TILE_A * GROUP_CHANS + PROBE;
      env.banks[0].probe_times.delete();
      send(compared(24));
      quiet();
      env.banks[0].probe = -1;
      paused = gaps(2, 0, first);
      ppr_log::measure("sample_edge_compare_pauses", real'(paused), "gaps");
      ppr_log::check(responses(0) == base_count + 1, "no SCANR of the compared SCAN");
      ppr_log::check(paused > 0, $sformatf(
                     "compared SCAN at 3R = %0d bits never paused between shifts", 3 * ROUND));
      tally(GROUP_CHANS, ROUND);
      check_compare("compared SCAN");
      ppr_log::check(env.models[0].cmp_fail == '0, "the model failed a channel in compare");
    end

    ppr_log::measure("sample_edge_alternations", real'(changes), "samples");
    ppr_log::check(
        changes == changes_expected && changes > 0, $sformatf(
        "%0d of %0d expected samples differ from the bit before", changes, changes_expected));
    ppr_log::check(env.models[0].holds == 0, "error hold without an error");
  endtask
endclass
