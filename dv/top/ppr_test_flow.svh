// =============================================================================
// ppr_test_flow.svh : XOFF, RX buffer level and forwarding latency
// =============================================================================

function automatic void all_groups(int unsigned count, ref bit [15:0] entries[$]);
  entries.delete();
  repeat (count) entries.push_back(16'hFFFF);
endfunction

// -----------------------------------------------------------------------------
// XOFF received in the middle of a packet while the device sends SCANRs
// -----------------------------------------------------------------------------
class ppr_test_xoff_mid_packet extends ppr_test;
  function new(string name);
    super.new(name);
    min_checks = 100;
  endfunction

  virtual task body();
    int                   dev;
    bit            [15:0] entries   [$];
    realtime              t_off;
    realtime              t_on;
    realtime              margin;
    int unsigned          late;
    ppr_ref_device        model;
    link_e                out_states[$];

    enumerate();
    dev   = env.ndev > 1 ? 1 : 0;
    model = env.models[dev];
    target(dev);
    all_groups(16, entries);
    send(chsel(dev, 1, entries));
    quiet();

    for (int i = 0; i < 8; i++) send(scan(dev, SCAN_ID_ALL, i % 2 ? 4'b0111 : 4'b0010, 64));
    while (responses(dev) < 1) @(posedge vif.ate_clk);
    while (!env.ate.in_packet) @(posedge vif.ate_clk);
    env.ate.inject_link(LINK_XOFF);
    env.wait_cycles(3000);
    env.ate.inject_link(LINK_XON);
    quiet();

    // Arrival of the flow words at the device under test
    t_off = -1.0;
    t_on  = -1.0;
    foreach (model.in_flow_times[i]) begin
      if (model.in_flow_states[i] == LINK_XOFF && t_off < 0.0) t_off = model.in_flow_times[i];
      if (model.in_flow_states[i] == LINK_XON && t_off >= 0.0 && t_on < 0.0)
        t_on = model.in_flow_times[i];
    end
    ppr_log::check(t_off >= 0.0 && t_on > t_off, $sformatf("D%0d never received XOFF and XON", dev
                   ));

    // No own response starts while the device holds XOFF
    margin = (32 + env.lanes[dev+1][0].latency_ticks()) * CORE_PERIOD;
    late   = 0;
    foreach (model.resp_starts[i])
      if (model.resp_starts[i] > t_off + margin && model.resp_starts[i] < t_on) late++;
    ppr_log::check(late == 0, $sformatf("D%0d started %0d responses after receiving XOFF", dev, late
                   ));

    // The merged flow state goes on downstream
    foreach (model.flow_times[i])
      if (model.flow_times[i] > t_off) out_states.push_back(model.flow_states[i]);
    ppr_log::check(out_states.size() >= 2 && out_states[0] == LINK_XOFF, $sformatf(
                   "D%0d did not pass the received XOFF on", dev));
    ppr_log::check(responses(dev) >= 9, "SCANRs missing after XON");
  endtask
endclass

// -----------------------------------------------------------------------------
// RX buffer level with the ATE reacting at exactly 1.2 us
// -----------------------------------------------------------------------------
class ppr_test_xoff_level extends ppr_test;
  function new(string name);
    super.new(name);
    want_ring  = name == "xoff_level_ring";
    min_checks = 100;
    max_cycles = 4_000_000;
  endfunction

  virtual function void configure();
    super.configure();
    foreach (env.lanes[l, k]) env.lanes[l][k].skew_blocks = 64;
    env.ate.reaction_cycles = ATE_REACTION_CYCLES;
  endfunction

  task one_device(int dev);
    bit             [15:0] entries                              [$];
    ppr_level_meter        level = env.levels[dev];
    int unsigned           reactions = env.ate.reactions.size();

    target(dev);
    send(chsel(dev, 1, '{16'h0001}));
    quiet();

    // A one-channel SCAN keeps the engine busy while the buffer fills
    level.start();
    send(scan(dev, 1, 4'b0010, 2000));
    all_groups(16, entries);
    send(chsel(dev, 1, entries));
    for (int i = 0; i < 8; i++) send(scan(dev, SCAN_ID_ALL, i % 4 == 3 ? 4'b0011 : 4'b0010, 128));
    quiet(1000000);
    level.enabled = 1'b0;

    ppr_log::measure($sformatf("rx_level_peak_d%0d", dev), level.peak_anchor, "words");
    ppr_log::measure($sformatf("rx_level_peak_balance_d%0d", dev), level.peak_balance, "words");
    ppr_log::measure($sformatf("rx_level_at_xon_d%0d", dev), level.level_at_xon, "words");
    ppr_log::measure($sformatf("xoff_count_d%0d", dev), real'(level.xoffs), "events");
    if (env.ate.reactions.size() > reactions)
      ppr_log::measure($sformatf("ate_reaction_d%0d", dev), env.ate.reactions[reactions] / 1.0ns,
                       "ns");

    ppr_log::check(level.xoffs >= 1, $sformatf(
                   "D%0d never sent XOFF, so the level was not exercised", dev));
    ppr_log::check(
        level.peak_anchor <= real'(CFG_BUILD.rx_buffer_words)
                   && level.peak_balance <= real'(CFG_BUILD.rx_buffer_words),
        $sformatf("D%0d RX buffer level reached %0.1f words", dev, level.peak_anchor));
    foreach (env.ate.reactions[i])
      ppr_log::check(env.ate.reactions[i] <= 1.2us + 4 * CORE_PERIOD, "ATE reacted late to XOFF");
  endtask

  virtual task body();
    enumerate();
    for (int dev = 0; dev < env.ndev; dev++) one_device(dev);
    for (int dev = 0; dev < env.ndev; dev++) begin
      bit [63:0] status;
      read_status(dev, status);
      ppr_log::measure($sformatf("rx_overflows_d%0d", dev), real'(status[47:40]), "events", "0");
      ppr_log::check(status[47:40] == 0, $sformatf(
                     "D%0d counted %0d RX buffer overflows", dev, status[47:40]));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Forwarding latency of every block through non-targeted devices
// -----------------------------------------------------------------------------
class ppr_test_forward_latency extends ppr_test;
  int unsigned scans = 12;

  function new(string name);
    super.new(name);
    want_ring  = 1'b1;
    min_checks = 100;
    max_cycles = 4_000_000;
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i <= NUM_DEVICES; i++) vif.ppm[i] = i % 2 ? -100.0 : 100.0;
    void'($value$plusargs("SCANS=%d", scans));
    lane_offsets = 1'b1;
  endfunction

  // ATE lanes alternate too, so neighbouring lanes are 200 ppm apart
  virtual function void configure_lanes();
    super.configure_lanes();
    if (link_lanes > 1)
      for (int k = 1; k < NUM_LANES; k++) vif.lane_ppm[k] = k % 2 ? -100.0 : 100.0;
  endfunction

  task phase(int dev, int measured[$]);
    bit [15:0] entries[$];
    target(dev);
    all_groups(16, entries);
    send(chsel(dev, 1, entries));
    quiet();
    foreach (measured[i]) begin
      env.latency[measured[i]].clear();
      env.latency[measured[i]].enabled = 1'b1;
    end
    for (int i = 0; i < scans; i++)
      send(scan(dev, SCAN_ID_ALL, {1'b0, 1'($urandom), 1'b1, 1'($urandom)}, 128));
    quiet(1000000);
    foreach (measured[i]) begin
      env.latency[measured[i]].enabled = 1'b0;
      env.latency[measured[i]].report();
      env.latency[measured[i]].check();
    end
  endtask

  // The target forwards response packets of the ATE while its SCANRs wait
  task pending_phase(int dev, int measured[$]);
    bit [15:0] entries[$];
    target(dev);
    all_groups(16, entries);
    send(chsel(dev, 1, entries));
    quiet();
    env.latency[dev].clear();
    env.latency[dev].enabled = 1'b1;
    foreach (measured[i]) begin
      env.latency[measured[i]].clear();
      env.latency[measured[i]].enabled = 1'b1;
    end
    for (int i = 0; i < scans; i++) begin
      ppr_pkt passing = new(RSP_SCANR);
      passing.pack();
      repeat ($urandom_range(40, 8)) passing.cols.push_back($urandom());
      send(scan(dev, SCAN_ID_ALL, 4'b0010, 128));
      send(passing);
    end
    quiet(1000000);
    env.latency[dev].enabled = 1'b0;
    env.latency[dev].report();
    ppr_log::check(env.latency[dev].busy.measured > 0, $sformatf(
                   "D%0d forwarded no block while a response was pending", dev));
    foreach (measured[i]) begin
      env.latency[measured[i]].enabled = 1'b0;
      env.latency[measured[i]].report();
      env.latency[measured[i]].check();
    end
  endtask

  virtual task body();
    enumerate();
    if (env.ndev < NUM_DEVICES) begin
      ppr_log::error("forward_latency needs the ring of three devices");
      return;
    end
    phase(2, '{0, 1});
    phase(0, '{1, 2});
    pending_phase(1, '{0, 2});
  endtask
endclass
