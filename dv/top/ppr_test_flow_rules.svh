// =============================================================================
// ppr_test_flow_rules.svh : XOFF of deselected devices and the IDLE spacing
// =============================================================================

// -----------------------------------------------------------------------------
// A deselected device sends no XOFF of its own
// -----------------------------------------------------------------------------
// The device has had work, then a TARGET naming another ID deselects it and
// traffic for another device follows, more than the XOFF level of its RX
// buffer. The ATE sends an XOFF and an XON of its own in the middle, which
// every device must pass on. Each XOFF on a deselected device's output must
// follow from the flow state it received.
class ppr_test_deselect_no_xoff extends ppr_test;
  localparam bit [31:0] ROUND_SET = {13'd0, 13'd4096, 2'd0, 4'd2};

  int unsigned checked [          $];
  realtime     t_start;
  int unsigned out_mark[NUM_DEVICES];

  function new(string name);
    super.new(name);
    min_checks = 40;
    max_cycles = 4_000_000;
  endfunction

  function ppr_tx_item tx_packet(ppr_pkt pkt);
    ppr_tx_item item = new(TX_PACKET);
    item.pkt = pkt;
    return item;
  endfunction

  // The received state is XOFF at some time in [t - window, t]
  function bit received_off(int dev, realtime t, realtime window);
    ppr_ref_device model = env.models[dev];
    link_e         state = LINK_XON;
    for (int i = 0; i < model.in_flow_times.size(); i++) begin
      if (model.in_flow_times[i] > t) break;
      if (model.in_flow_times[i] >= t - window && model.in_flow_states[i] == LINK_XOFF) return 1'b1;
      if (model.in_flow_times[i] < t - window) state = model.in_flow_states[i];
    end
    return state == LINK_XOFF;
  endfunction

  // The received word crosses the device, its output link and two monitors
  function realtime window(int dev);
    return (2 * FORWARD_LATENCY_MAX + env.lanes[dev+1][0].latency_ticks() + 8) * CORE_PERIOD;
  endfunction

  function void check_device(int dev);
    ppr_ref_device model = env.models[dev];
    int unsigned   own = 0;
    int unsigned   passed = 0;
    for (int i = 0; i < model.flow_times.size(); i++) begin
      if (model.flow_states[i] != LINK_XOFF || model.flow_times[i] < t_start) continue;
      if (received_off(dev, model.flow_times[i], window(dev))) begin
        passed++;
        continue;
      end
      own++;
      ppr_log::error($sformatf(
                     "D%0d sent an XOFF of its own at %0t, the received state being XON",
                     dev,
                     model.flow_times[i]
                     ));
    end
    ppr_log::check(own == 0, $sformatf("D%0d sent %0d XOFF of its own", dev, own));
    ppr_log::check(passed >= 1, $sformatf("D%0d never passed on the received XOFF", dev));
    ppr_log::note($sformatf(
                  "D%0d: %0d flow words out, %0d XOFF passed on, %0d of its own",
                  dev,
                  model.flow_times.size(),
                  passed,
                  own
                  ));
  endfunction

  // Each device under check is selected and given work, and the last TARGET
  // leaves them all deselected with nothing pending
  task select_with_work();
    foreach (checked[i]) begin
      int dev = checked[i];
      target(dev);
      send(chsel(dev, 1, '{16'hFFFF}));
      send(scan(dev, 1, 4'b0111, 24));
      quiet();
    end
  endtask

  virtual task body();
    bit          [15:0] other;
    int                 busy_dev;
    int unsigned        records;
    int unsigned        words;

    // A CONFIG deselects the device with its CONFIGR pending, which holds
    // XOFF by the TARGET rule, so the check starts after the enumeration
    enumerate();
    t_start = $realtime;
    if (env.ndev > 1) begin
      checked  = '{0, 1};
      busy_dev = 2;
      other    = 16'd3;
      // One channel in rounds of 4,096 bits, so a 1,024-frame SCAN shifts 8 times
      target(busy_dev);
      env.jtag[busy_dev].write_reg(IR_SCAN, 32, ROUND_SET);
      env.models[busy_dev].pin_write(IR_SCAN, ROUND_SET);
      send(chsel(busy_dev, 1, '{16'h0001}));
    end else begin
      checked  = '{0};
      busy_dev = -1;
      other    = 16'h0009;
    end

    // A deselecting TARGET on an idle link, where every slot could carry XOFF
    select_with_work();
    ppr_log::note("deselecting TARGET on an idle link");
    send(target_pkt(other));
    quiet();
    env.wait_cycles(400);

    // Again, with traffic at once for another device
    select_with_work();
    ppr_log::note("deselecting TARGET with traffic behind it");
    env.ate.send_item(tx_packet(target_pkt(other)));
    records = env.mons[0].record_cols;
    for (int i = 0; i < 6; i++) begin
      send(ppr_pkt_scan::make(1, 4'b0010, 8, MAX_PAYLOAD_FRAMES, 1'b1));
      if (i == 2) begin
        while (env.ate.busy() && env.ate.queue.size() > 2) @(posedge vif.ate_clk);
        env.ate.inject_link(LINK_XOFF);
        env.wait_cycles(600);
        env.ate.inject_link(LINK_XON);
      end
    end
    quiet(2000000);
    words = (env.mons[0].record_cols - records) / WORD_COLS;
    ppr_log::measure("deselect_traffic_words", real'(words), "words");
    ppr_log::check(words > CFG_BUILD.rx_buffer_words - CFG_BUILD.xoff_free_words, $sformatf(
                   "only %0d words of traffic after the deselecting TARGET", words));
    foreach (checked[i]) check_device(checked[i]);
  endtask
endclass

// -----------------------------------------------------------------------------
// Largest gap between IDLE sets on every output of the ring at full load
// -----------------------------------------------------------------------------
// The ATE sends 1,024-column packets back to back, which every device
// forwards, with a short SCAN for the target now and then. Each device is
// targeted in turn, the first for about 16,000 words, so that the flow words
// that every device re-sends after each 4,096 words meet in many orders. A
// device must send one IDLE set in every 4,096 blocks on every lane, so at
// most 4,095 other blocks lie between two IDLE sets.
class ppr_test_idle_gap_ring extends ppr_test;
  int unsigned first_packets = 128;
  int unsigned packets = 8;

  function new(string name);
    super.new(name);
    want_ring  = 1'b1;
    link_lanes = 4;
    min_checks = 100;
    max_cycles = 4_000_000;
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("FIRST_PACKETS=%d", first_packets));
    void'($value$plusargs("PACKETS=%d", packets));
  endfunction

  function ppr_pkt passing_packet();
    ppr_pkt pkt = new(RSP_SCANR);
    pkt.pack();
    repeat (1023) pkt.cols.push_back($urandom());
    return pkt;
  endfunction

  task phase(int dev, int unsigned packets);
    int unsigned     stops;
    int unsigned     base_count;
    longint unsigned words;
    target(dev);
    for (int l = 1; l <= env.last_link(); l++) env.mons[l].max_idle_gap = 0;
    stops      = env.ate.t_stops.size();
    base_count = responses(dev);
    words      = env.ate.words_sent;
    send(chsel(dev, 1, '{16'hFFFF}));
    for (int i = 0; i < packets; i++) begin
      send(passing_packet());
      if (i % 8 == 4) send(scan(dev, 1, 4'b0010, 16));
    end
    // Where in the load each output first went over the limit
    fork
      begin
        bit [NUM_LINKS-1:0] over = '0;
        forever begin
          env.wait_cycles(16);
          for (int l = 1; l <= env.last_link(); l++)
          if (!over[l] && env.mons[l].max_idle_gap >= DEVICE_IDLE_BLOCKS) begin
            over[l] = 1'b1;
            ppr_log::note($sformatf(
                          "target D%0d: D%0d over the IDLE limit after %0d words of load",
                          dev,
                          l - 1,
                          env.ate.words_sent - words
                          ));
          end
        end
      end
    join_none
    quiet(2000000);
    disable fork;
    ppr_log::check(
        responses(dev) == base_count + 1 + packets / 8, $sformatf(
        "target D%0d: %0d of %0d responses", dev, responses(dev) - base_count, 1 + packets / 8));
    ppr_log::check(env.ate.t_stops.size() == stops, $sformatf(
                   "target D%0d: the ATE stopped %0d times, so the load was not full",
                   dev,
                   env.ate.t_stops.size() - stops
                   ));
    ppr_log::note($sformatf(
                  "target D%0d: %0d words sent at full load", dev, env.ate.words_sent - words));
    for (int l = 1; l <= env.last_link(); l++) begin
      ppr_log::measure($sformatf("idle_gap_max_link%0d_target%0d", l, dev),
                       real'(env.mons[l].max_rate_gap), "blocks", $sformatf(
                       "<%0d", DEVICE_IDLE_BLOCKS));
      ppr_log::check(env.mons[l].max_rate_gap < DEVICE_IDLE_BLOCKS, $sformatf(
                     "target D%0d: %0d blocks between IDLE sets or re-sent flow words from D%0d",
                     dev,
                     env.mons[l].max_rate_gap,
                     l - 1
                     ));
    end
  endtask

  virtual task body();
    enumerate();
    if (env.ndev < NUM_DEVICES) begin
      ppr_log::error("idle_gap_ring needs the ring of three devices");
      return;
    end
    for (int dev = 0; dev < env.ndev; dev++) phase(dev, dev == 0 ? first_packets : packets);
  endtask
endclass
