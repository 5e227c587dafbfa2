// =============================================================================
// ppr_test_bond.svh : bonded links, scan-clock duty and lane corner cases
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps of the bonded tests
// -----------------------------------------------------------------------------
class ppr_test_bond_base extends ppr_test;
  function new(string name);
    super.new(name);
    link_lanes = 4;
    min_checks = 100;
    max_cycles = 4_000_000;
  endfunction

  function realtime core_period(int dev);
    return CORE_PERIOD / (1.0 + vif.ppm[dev+1] * 1.0e-6);
  endfunction

  // Short traffic that every selected device must answer in full
  task traffic(int dev, string step);
    int unsigned base_count = responses(dev);
    send(chsel(dev, 1, '{16'h0F0F, 16'h8001}));
    send(scan(dev, 1, 4'b0111, 24));
    send(scan(dev, SCAN_ID_ALL, 4'b0010, 40));
    quiet();
    ppr_log::check(responses(dev) == base_count + 3, $sformatf(
                   "%s: D%0d returned %0d of 3 responses", step, dev, responses(dev) - base_count));
  endtask

  task realign();
    int unsigned bonds = env.mons[env.last_link()].bond_sets;
    env.ate.send_bond();
    for (int i = 0; i < 20000 && env.mons[env.last_link()].bond_sets == bonds; i++)
      @(posedge vif.ate_clk);
    ppr_log::check(env.mons[env.last_link()].bond_sets > bonds, "no BOND set came back");
  endtask

  // One loss of alignment counted since earlier, aligned again on every lane
  task check_aligned(bit [63:0] earlier, string step);
    bit [63:0] status;
    read_status(0, status);
    ppr_log::check(status[39:32] == earlier[39:32] + 1, $sformatf(
                   "%s: ALIGN_LOSSES went from %0d to %0d", step, earlier[39:32], status[39:32]));
    ppr_log::check(status[49] && status[60:57] == 4'b1111, $sformatf(
                   "%s: ALIGNED %b, LOCKED %b", step, status[49], status[60:57]));
  endtask

  // The ATE stops with the rest of its packet, as after a broken lane
  task ate_halt();
    env.ate.abort_packet();
    env.ate.paused = 1'b1;
    env.ate.flush();
  endtask

  // Long SCANs, returning once the engine shifts the first of them
  task long_scans(int dev, int count);
    bit     [15:0] entries[$];
    longint        base;
    all_groups(16, entries);
    send(chsel(dev, 1, entries));
    quiet();
    base = env.sbs[dev].shifts_checked;
    for (int i = 0; i < count; i++) send(scan(dev, SCAN_ID_ALL, 4'b0111, 128));
    for (int i = 0; i < 40000 && env.sbs[dev].shifts_checked < base + 1000; i++)
      @(posedge vif.ate_clk);
    ppr_log::check(env.sbs[dev].shifts_checked >= base + 1000, "the engine never started shifting");
    for (int i = 0; i < 40000 && !env.ate.in_packet; i++) @(posedge vif.ate_clk);
  endtask

  virtual task body();
    enumerate();
    target(0);
    traffic(0, "after bonding");
    corner();
  endtask

  virtual task corner();
  endtask
endclass

// -----------------------------------------------------------------------------
// Scan-clock duty at 512 channels and D = 2 with 1,024-frame SCANs
// -----------------------------------------------------------------------------
class ppr_test_scan_duty extends ppr_test_bond_base;
  int unsigned scans = 20;

  function new(string name);
    super.new(name);
    chain_max = 70;
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("SCANS=%d", scans));
    if (scans < 18) scans = 18;
  endfunction

  // Duty of the probe channel from the first shift of SCAN 2 to the last shift
  task measure(bit [3:0] icsu, string name, bit checked);
    ppr_chain_bank bank = env.banks[0];
    int unsigned   cycles = MAX_PAYLOAD_FRAMES * COL_BITS / NUM_CHANS;
    int unsigned   first = 2 * cycles;
    int unsigned   last = scans * cycles - 1;
    realtime       scan_cycle = 2 * core_period(0);
    real           duty;

    bank.probe = 0;
    bank.probe_times.delete();
    for (int i = 0; i < scans; i++) send(scan(0, SCAN_ID_ALL, icsu, cycles));
    quiet();
    bank.probe = -1;
    ppr_log::check(
        bank.probe_times.size() == scans * cycles, $sformatf(
        "%s: %0d shifts on channel 0 for %0d", name, bank.probe_times.size(), scans * cycles));
    if (bank.probe_times.size() <= last) return;
    duty = 100.0 * real'(last - first) * scan_cycle
           / (bank.probe_times[last] - bank.probe_times[first]);
    ppr_log::measure(name, duty, "%", checked ? ">=97" : "");
    ppr_log::measure({name, "_scans"}, real'(scans - 2), "SCANs");
    begin
      realtime     widest;
      int unsigned gaps;
      for (int i = first + 1; i <= last; i++) begin
        realtime gap = bank.probe_times[i] - bank.probe_times[i-1];
        if (gap > widest) widest = gap;
        if (gap > scan_cycle + 0.05ns) gaps++;
      end
      ppr_log::measure({name, "_gaps"}, real'(gaps), "gaps");
      ppr_log::measure({name, "_gap_max"}, widest / scan_cycle, "scan cycles");
    end
    if (checked)
      ppr_log::check(duty >= 97.0, $sformatf(
                     "%s: scan-clock duty %0.2f%% at 512 channels, below 97%%", name, duty));
  endtask

  virtual task corner();
    bit [15:0] entries[$];
    all_groups(NUM_GROUPS, entries);
    send(chsel(0, 1, entries));
    quiet();
    measure(4'b0010, "scan_duty_512", 1'b1);
    measure(4'b0111, "scan_duty_512_csu", 1'b0);
  endtask
endclass

// -----------------------------------------------------------------------------
// The scan clock at 256 channels never stalls once the first record committed
// -----------------------------------------------------------------------------
class ppr_test_scan_no_stall extends ppr_test_bond_base;
  int unsigned scans = 40;

  function new(string name);
    super.new(name);
    chain_max = 140;
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("SCANS=%d", scans));
    if (scans < 16) scans = 16;
    env.ate.reaction_cycles     = ATE_REACTION_CYCLES;
    env.ate.xon_reaction_cycles = ATE_REACTION_CYCLES;
  endfunction

  virtual task corner();
    bit            [15:0] entries                                                  [$];
    ppr_chain_bank        bank = env.banks[0];
    int unsigned          cycles = MAX_PAYLOAD_FRAMES * COL_BITS / (NUM_CHANS / 2);
    realtime              scan_cycle = 2 * core_period(0);
    realtime              widest;
    int unsigned          stalls;
    int unsigned          reactions = env.ate.reactions.size();

    all_groups(NUM_GROUPS / 2, entries);
    send(chsel(0, 1, entries));
    quiet();

    bank.probe = 0;
    bank.probe_times.delete();
    env.levels[0].start();
    for (int i = 0; i < scans; i++) send(scan(0, SCAN_ID_ALL, 4'b0010, cycles));
    quiet();
    env.levels[0].enabled = 1'b0;
    bank.probe = -1;

    ppr_log::check(bank.probe_times.size() == scans * cycles, $sformatf(
                   "%0d shifts on channel 0 for %0d", bank.probe_times.size(), scans * cycles));
    for (int i = 1; i < bank.probe_times.size(); i++) begin
      realtime gap = bank.probe_times[i] - bank.probe_times[i-1];
      if (gap > widest) widest = gap;
      if (gap > scan_cycle + 0.05ns) stalls++;
    end
    ppr_log::measure("scan_stalls_256", real'(stalls), "gaps", "0");
    ppr_log::measure("scan_gap_max_256", widest / scan_cycle, "scan cycles", "<=1");
    ppr_log::measure("scan_no_stall_scans", real'(scans), "SCANs", ">=16");
    ppr_log::measure("xoff_count_d0", real'(env.levels[0].xoffs), "events");
    ppr_log::check(stalls == 0, $sformatf(
                   "the scan clock stalled %0d times at 256 channels, longest gap %0.2f scan cycles",
                   stalls,
                   widest / scan_cycle
                   ));
    ppr_log::check(env.levels[0].xoffs >= 1, "no XOFF, so the ATE never had to stop");
    for (int i = reactions; i < env.ate.reactions.size(); i++)
      ppr_log::check(env.ate.reactions[i] <= 1.2us + 4 * CORE_PERIOD, "ATE reacted late to XOFF");
  endtask
endclass

// -----------------------------------------------------------------------------
// A BOND set with a LANE number repeated, then a good one
// -----------------------------------------------------------------------------
class ppr_test_bond_lane_repeat extends ppr_test_bond_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task corner();
    int unsigned numbers[$] = '{0, 1, 1, 3};
    int unsigned bonds = env.mons[1].bond_sets;
    env.models[0].error_word_allowance += 1;
    env.ate.send_bond(numbers);
    env.wait_cycles(2000);
    ppr_log::check(env.mons[1].bond_sets == bonds, "a BOND set with a repeated LANE was passed on");
    realign();
    env.ate.send_link(LINK_CLEAR);
    traffic(0, "after the good BOND set");
  endtask
endclass

// -----------------------------------------------------------------------------
// One lane skewed past 64 blocks: the device need not align, but must recover
// -----------------------------------------------------------------------------
class ppr_test_bond_skew_past extends ppr_test_bond_base;
  int unsigned extra = 70;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    env.noisy_links[0] = 1'b1;
  endfunction

  // The lanes start with equal skew, and lane 2 reaches the new skew by
  // repeating or dropping IDLE blocks
  task set_skew(int unsigned blocks);
    ppr_lane lane = env.lanes[0][2];
    lane.retime(blocks + env.lanes[0][0].skew_blocks - lane.skew_blocks);
    for (int i = 0; i < 4000 && lane.retime_q.size() != lane.retime_target; i++)
      @(posedge vif.ate_clk);
    ppr_log::check(lane.retime_q.size() == lane.retime_target, $sformatf(
                   "lane 2 reached %0d of %0d blocks of skew", lane.retime_q.size(), blocks));
  endtask

  virtual task corner();
    int unsigned bonds;

    set_skew(extra);
    env.wait_cycles(400);
    bonds = env.mons[1].bond_sets;
    env.models[0].error_word_allowance += 2;
    env.ate.send_bond();
    env.ate.send_link(LINK_CLEAR);
    env.wait_cycles(3000);
    ppr_log::measure("bond_skew_past_aligned", real'(env.mons[1].bond_sets - bonds), "BOND sets");
    if (env.mons[1].bond_sets == bonds) begin
      ppr_log::note($sformatf("D0 did not bond with %0d blocks of skew", extra));
      env.models[0].fwd_q.delete();
    end else begin
      traffic(0, $sformatf("bonded at %0d blocks of skew", extra));
    end

    set_skew(64);
    env.wait_cycles(400);
    realign();
    env.ate.send_link(LINK_CLEAR);
    traffic(0, "after the skew returned to 64 blocks");
  endtask
endclass

// -----------------------------------------------------------------------------
// A damaged IDLE block in one lane costs at most the packet in progress
// -----------------------------------------------------------------------------
class ppr_test_bond_idle_damage extends ppr_test_bond_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    env.noisy_links[0] = 1'b1;
  endfunction

  virtual task corner();
    bit           [15:0] entries[$];
    ppr_pkt_chsel        victim;

    for (int lane = 0; lane < link_lanes; lane++) begin
      // The same entries again, so the tables hold whether it acts or not
      entries.delete();
      for (int g = 1; g <= NUM_GROUPS; g++) entries.push_back(shadow[0][g]);
      victim = chsel(0, 1, entries);
      env.models[0].error_word_allowance += 1;
      env.ate.idle_period = 2;
      send(victim);
      for (int i = 0; i < 40000 && !env.ate.in_packet; i++) @(posedge vif.ate_clk);
      env.ate.damage_idle_lane = lane;
      for (int i = 0; i < 40000 && env.ate.in_packet; i++) @(posedge vif.ate_clk);
      env.ate.idle_period = ATE_IDLE_BLOCKS;
      env.wait_cycles(200);
      foreach (env.models[0].resp_q[i])
      if (env.models[0].resp_q[i].code == RSP_CHSELECTR)
        env.models[0].resp_optional[env.models[0].resp_q[i]] = 1'b1;
      env.ate.send_link(LINK_CLEAR);
      traffic(0, $sformatf("after a damaged IDLE block on lane %0d", lane));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// BOND sets while the elastic buffer of one lane deletes IDLE
// -----------------------------------------------------------------------------
// ATE lane 1 runs 200 ppm faster than the device and the other lanes at its
// rate, so lane 1 alone deletes, an IDLE block about every 5,000 blocks. The
// ATE fills idle time with P words, and its IDLE sets come beside the BOND
// sets, before or after them in turn, and at the IDLE rate. Most deletions
// therefore fall at a BOND set. Every tenth set first follows a set with a
// repeated LANE, so that it aligns the link from the search.
//
// Lane 1 is also the latest lane by far, so every word leaves a fixed time
// after lane 1's elastic buffer gives up its block. Between two forwarded
// packets the buffer then gave up one block per core cycle, and the lane-1
// blocks it received in that time, less those cycles, is its deletions less
// its insertions. The buffer must delete the 200 ppm that lane 1 runs ahead,
// within the one cycle that the forwarding latency may vary by and one cycle
// for the phase of the two clocks.
class ppr_test_bond_idle_deletion extends ppr_test_bond_base;
  int unsigned rounds = 160;

  function new(string name);
    super.new(name);
    lane_offsets = 1'b1;
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("ROUNDS=%d", rounds));
  endfunction

  virtual function void configure_lanes();
    super.configure_lanes();
    vif.ppm[0] = -100.0;
    vif.ppm[1] = -100.0;
    for (int k = 1; k < NUM_LANES; k++) vif.lane_ppm[k] = k == 1 ? 100.0 : -100.0;
    // The drift makes the other lanes later by up to 12 blocks
    env.lanes[0][1].skew_blocks = env.lanes[0][0].skew_blocks + 56;
    for (int k = 2; k < NUM_LANES; k++)
    if (env.lanes[0][k].skew_blocks > env.lanes[0][0].skew_blocks + 8)
      env.lanes[0][k].skew_blocks = env.lanes[0][0].skew_blocks + 8;
  endfunction

  // A response code, which the device passes on
  function ppr_pkt passing_packet();
    ppr_pkt pkt = new(RSP_SCANR);
    pkt.pack();
    repeat (6) pkt.cols.push_back($urandom());
    return pkt;
  endfunction

  // Deletions of lane 1 between the first and the last forwarded packet that
  // met no pending response
  function void check_deletions();
    ppr_latency_meter meter = env.latency[0];
    realtime          lane_period = CORE_PERIOD / (1.0 + vif.lane_ppm[1] * 1.0e-6);
    realtime          core_period = CORE_PERIOD / (1.0 + vif.ppm[1] * 1.0e-6);
    int               first = -1;
    int               last = -1;
    realtime          span;
    longint           blocks;
    longint           cycles;
    longint           deletions;
    real              drift;
    foreach (meter.log_in[i]) begin
      if (meter.log_pending[i]) continue;
      if (first < 0) first = i;
      last = i;
    end
    ppr_log::check(first >= 0 && last > first, "too few forwarded packets to count deletions");
    if (first < 0 || last <= first) return;
    span      = meter.log_in[last] - meter.log_in[first];
    blocks    = longint'(span / lane_period);
    cycles    = longint'(meter.log_depart[last] - meter.log_depart[first]);
    deletions = blocks - cycles;
    drift     = span / lane_period - span / core_period;
    ppr_log::measure("idle_deletions_lane1", real'(deletions), "blocks", $sformatf("%0.2f+-2", drift
                     ));
    ppr_log::note($sformatf(
                  "lane 1: %0d blocks in, %0d core cycles out between packets %0d and %0d, %0.2f blocks of drift",
                  blocks,
                  cycles,
                  first,
                  last,
                  drift
                  ));
    ppr_log::check(
        real'(deletions) > drift - 2.0 && real'(deletions) < drift + 2.0, $sformatf(
        "lane 1 deleted %0d IDLE blocks net while it ran %0.2f blocks ahead", deletions, drift));
  endfunction

  virtual task corner();
    int unsigned base_count = responses(0);
    int unsigned repeated[$] = '{0, 1, 1, 3};
    env.ate.fill_words = 1'b1;
    env.latency[0].log_pairs = 1'b1;
    for (int i = 0; i < rounds; i++) begin
      if (i % 10 == 5) begin
        env.models[0].error_word_allowance += 1;
        env.ate.send_bond(repeated);
        env.wait_cycles(300);
      end
      if (i % 2 == 0) env.ate.send_link(LINK_IDLE);
      env.ate.send_bond();
      if (i % 2 == 1) env.ate.send_link(LINK_IDLE);
      if (i % 10 == 5) env.ate.send_link(LINK_CLEAR);
      send(reset_pkt(RESET_TYPE_TMS));
      env.wait_cycles(150);
      send(passing_packet());
      env.wait_cycles(150);
    end
    quiet();
    env.ate.fill_words = 1'b0;
    env.latency[0].log_pairs = 1'b0;
    ppr_log::check(
        responses(0) == base_count + rounds, $sformatf(
        "%0d of %0d RESETRs with BOND sets among IDLE deletions", responses(0) - base_count, rounds
        ));
    ppr_log::measure("ate_lane_drift_max", real'(env.ate.drift_max), "blocks");
    check_deletions();
    traffic(0, "after the BOND rounds");
  endtask
endclass

// -----------------------------------------------------------------------------
// Lock lost on lane 3 in mid-packet, then BOND, CLEAR and traffic
// -----------------------------------------------------------------------------
class ppr_test_bond_lock_loss extends ppr_test_bond_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    env.noisy_links[0] = 1'b1;
  endfunction

  virtual task corner();
    int unsigned words = env.mons[1].error_words;
    int unsigned holds = env.models[0].holds;
    int unsigned break_holds = env.models[0].break_holds;
    int unsigned merged;
    bit [63:0] earlier;
    long_scans(0, 3);

    read_status(0, earlier);
    env.lanes[0][3].garbage = 1'b1;
    env.wait_cycles(24);
    ate_halt();
    env.wait_cycles(300);
    env.lanes[0][3].garbage = 1'b0;
    env.wait_cycles(400);
    ppr_log::check(env.mons[0].lane_locked[3], "the monitor never relocked lane 3");

    // The loss of alignment sends one ERROR word of its own. Error hold comes
    // from noise that fails the packet, or from the loss itself, and in the
    // second case the two words can be one.
    env.models[0].error_word_allowance += 1;
    env.ate.paused = 1'b0;
    realign();
    env.ate.send_link(LINK_CLEAR);
    traffic(0, "after lane 3 relocked");
    merged = env.models[0].break_holds - break_holds;
    ppr_log::check(
        env.mons[1].error_words == words + 1 + env.models[0].holds - holds
                   - merged + merged * (ppr_ref_device::ALIGN_LOSS_WORDS - 1),
        $sformatf(
        "%0d ERROR words for one loss of alignment and %0d entries into error hold, %0d by the loss",
        env.mons[1].error_words - words,
        env.models[0].holds - holds,
        merged
        ));
    check_aligned(earlier, "lane 3 relocked");
  endtask
endclass

// -----------------------------------------------------------------------------
// rx_rst_n of one lane under traffic, and a packet in the first word after BOND
// -----------------------------------------------------------------------------
class ppr_test_bond_lane_reset extends ppr_test_bond_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task corner();
    int                 lane = 2;
    int unsigned        base_count;
    int unsigned        words = env.mons[1].error_words;
    bit          [63:0] earlier;
    long_scans(0, 3);

    read_status(0, earlier);
    vif.lane_rst_n[0][lane] = 1'b0;
    env.mons[0].lose_lock(lane);
    ate_halt();
    env.wait_cycles(40);
    @(posedge vif.ate_clk);
    #0.7ns;
    vif.lane_rst_n[0][lane] = 1'b1;
    env.wait_cycles(400);

    env.models[0].error_word_allowance += 1;
    env.ate.paused = 1'b0;
    base_count = responses(0);
    env.ate.send_bond();
    env.ate.send_link(LINK_CLEAR);
    send(chsel(0, 2, '{16'h00F0}));
    quiet();
    ppr_log::check(responses(0) >= base_count + 1,
                   "no response to the first packet after the lane realigned");
    traffic(0, "after the lane reset");
    ppr_log::check(env.mons[1].error_words == words + ppr_ref_device::ALIGN_LOSS_WORDS, $sformatf(
                   "%0d ERROR words for one loss of alignment that enters error hold",
                   env.mons[1].error_words - words
                   ));
    check_aligned(earlier, "lane 2 reset");
  endtask
endclass
