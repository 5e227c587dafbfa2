// =============================================================================
// ppr_test_link_words.svh : IDLE and flow words a device adds to the link
// =============================================================================

// -----------------------------------------------------------------------------
// IDLE spacing on every device output while the ring forwards at full rate
// -----------------------------------------------------------------------------
// The ATE keeps the forwarded stream full, so the only slots are those of its
// own IDLE rate. By default the clocks alternate at +100 and -100 ppm, so the
// second device runs faster than the first. HOP_PPM=n makes every device n ppm
// slower than the transmitter before it instead, so that each of the three
// hops deletes IDLE at that rate. At 200 this is the worst case of section 3.3,
// and the offsets from nominal then go past 100 ppm.
class ppr_test_idle_rate extends ppr_test;
  int unsigned words   = 200000;
  int unsigned hop_ppm = 0;

  function new(string name);
    super.new(name);
    want_ring  = 1'b1;
    link_lanes = 4;
    min_checks = 100;
    max_cycles = 8_000_000;
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("WORDS=%d", words));
    void'($value$plusargs("HOP_PPM=%d", hop_ppm));
    for (int i = 0; i <= NUM_DEVICES; i++)
    vif.ppm[i] = hop_ppm == 0 ? (i % 2 ? -100.0 : 100.0) :
          real'(hop_ppm) * (real'(NUM_DEVICES) / 2.0 - real'(i));
  endfunction

  // Packets that every device forwards, kept queued at the ATE
  task forward_stream(int unsigned count);
    longint unsigned start = env.ate.words_sent;
    while (env.ate.words_sent - start < count) begin
      while (env.ate.queue.size() < 4) begin
        ppr_pkt passing = new(RSP_SCANR);
        passing.pack();
        repeat ($urandom_range(1000, 64)) passing.cols.push_back($urandom());
        send(passing);
      end
      @(posedge vif.ate_clk);
    end
  endtask

  function int unsigned count_after(realtime times[$], realtime from);
    int unsigned count;
    foreach (times[i]) if (times[i] >= from) count++;
    return count;
  endfunction

  virtual task body();
    realtime     t_start;
    realtime     t_end;
    int unsigned idles   [NUM_DEVICES+1];
    int unsigned edges   [  NUM_DEVICES];

    enumerate();
    if (env.ndev < NUM_DEVICES || env.mons[1].lanes != 4) begin
      ppr_log::error("idle_rate needs the ring of three devices in x4");
      return;
    end
    // The counts start once the stream has reached the last device
    forward_stream(2000);
    t_start = $realtime;
    for (int l = 1; l <= env.last_link(); l++) begin
      env.mons[l].clear_stats();
      idles[l] = env.mons[l].idles;
    end
    for (int d = 0; d < env.ndev; d++) edges[d] = env.latency[d].core_edges;
    forward_stream(words);

    // Rates over the stream, gaps until the ring is quiet
    t_end = $realtime;
    for (int l = 1; l <= env.last_link(); l++) idles[l] = env.mons[l].idles - idles[l];
    for (int d = 0; d < env.ndev; d++) edges[d] = env.latency[d].core_edges - edges[d];
    quiet();

    for (int d = 0; d < env.ndev; d++) begin
      ppr_link_rx  mon = env.mons[d+1];
      int unsigned flows_in = count_after(env.models[d].in_flow_times, t_start);
      int unsigned flows_out = count_after(env.models[d].flow_times, t_start);
      int unsigned stream_flows = flows_out - count_after(env.models[d].flow_times, t_end);
      real         blocks = real'(edges[d]);

      ppr_log::measure($sformatf("idle_gap_full_load_d%0d", d), real'(mon.max_idle_gap), "blocks");
      ppr_log::measure($sformatf("rate_gap_full_load_d%0d", d), real'(mon.max_rate_gap), "blocks",
                       "<=4096");
      ppr_log::measure($sformatf("idle_rate_full_load_d%0d", d), 1.0e6 * real'(idles[d+1]) / blocks,
                       "ppm");
      ppr_log::measure($sformatf("flow_rate_full_load_d%0d", d),
                       1.0e6 * real'(stream_flows) / blocks, "ppm");
      ppr_log::check(mon.max_rate_gap <= DEVICE_IDLE_BLOCKS, $sformatf(
                     "D%0d: %0d blocks between IDLE sets or re-sent flow words", d, mon.max_rate_gap
                     ));

      // A device behind the first passes the re-sends on and adds none. One
      // flow word can be in flight at the start of the stream.
      if (d > 0)
        ppr_log::check(flows_out <= flows_in + 1, $sformatf(
                       "D%0d sent %0d flow words for %0d received, so it took IDLE slots for its own",
                       d,
                       flows_out,
                       flows_in
                       ));
      else ppr_log::check(flows_out > 0, "D0 never re-sent its flow state");
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// A TARGET to another ID deselects the device without an XOFF of its own
// -----------------------------------------------------------------------------
// The device has answered everything when the TARGET arrives, so nothing is
// pending and it must keep sending XON. A SCAN still shifting when the TARGET
// arrives is pending work, and then the XOFF hold of section 5.3 must show.
class ppr_test_deselect_flow extends ppr_test;
  int unsigned rounds = 4;

  function new(string name);
    super.new(name);
    min_checks = 30;
  endfunction

  function int unsigned xoffs_after(realtime from);
    ppr_ref_device model = env.models[0];
    int unsigned   count;
    foreach (model.flow_times[i])
    if (model.flow_times[i] >= from && model.flow_states[i] == LINK_XOFF) count++;
    return count;
  endfunction

  virtual task body();
    realtime     t_sent;
    int unsigned xoffs;
    int unsigned answered;

    enumerate();
    target(0);
    send(chsel(0, 1, '{16'h0003}));
    quiet();

    for (int i = 0; i < rounds; i++) begin
      t_sent = $realtime;
      send(target_pkt(16'h0009 + 16'(i)));
      quiet();
      xoffs = xoffs_after(t_sent);
      ppr_log::check(
          xoffs == 0, $sformatf(
          "D0 sent %0d XOFF words after a TARGET to another ID with nothing pending", xoffs));
      target(0);
    end

    // The same TARGET behind a SCAN that still shifts
    answered = responses(0);
    t_sent   = $realtime;
    send(scan(0, 1, 4'b0010, 400));
    send(target_pkt(16'h0009));
    quiet();
    xoffs = xoffs_after(t_sent);
    ppr_log::check(xoffs >= 1, "D0 sent no XOFF while deselected with a SCANR pending");
    ppr_log::check(responses(0) == answered + 1, "SCANR of the deselected device missing");
  endtask
endclass
