// =============================================================================
// ppr_tb_env.svh : ATE, lanes, monitors, models and meters of one run
// =============================================================================

class ppr_env extends ppr_item_sink;
  static ppr_env                         current;

  virtual ppr_tb_ctrl_if                 vif;
  bit                                    ring;
  int unsigned                           ndev                                    = 1;
  ppr_ate_tx                             ate;
  ppr_lane                               lanes        [  NUM_LINKS] [NUM_LANES];
  ppr_link_rx                            mons         [  NUM_LINKS];
  ppr_chain_bank                         banks        [NUM_DEVICES];
  ppr_scan_sb                            sbs          [NUM_DEVICES];
  ppr_ref_device                         models       [NUM_DEVICES];
  ppr_latency_meter                      latency      [NUM_DEVICES];
  ppr_level_meter                        levels       [NUM_DEVICES];
  ppr_tb_jtag                            jtag         [NUM_DEVICES];
  ppr_tile_clocks                        tile_clocks  [NUM_DEVICES];
  ppr_coverage                           cov;
  bit                    [NUM_LINKS-1:0] noisy_links;
  int unsigned                           settle_cycles                           = 300;

  function new(virtual ppr_tb_ctrl_if vif);
    int unsigned seed = 1;
    string       state;
    this.vif = vif;
    ate      = new();
    void'($value$plusargs("SEED=%d", seed));
    for (int l = 0; l < NUM_LINKS; l++) begin
      mons[l] = new($sformatf("link%0d", l), l);
      mons[l].sink = this;
      for (int k = 0; k < NUM_LANES; k++) begin
        lanes[l][k] = new($sformatf("link%0d lane%0d", l, k));
        mons[l].channel[k] = lanes[l][k];
      end
    end
    for (int d = 0; d < NUM_DEVICES; d++) begin
      sbs[d]               = new(d);
      banks[d]             = new(d);
      banks[d].sb          = sbs[d];
      models[d]            = new(d, sbs[d]);
      latency[d]           = new(d);
      levels[d]            = new(d);
      levels[d].sb         = sbs[d];
      levels[d].in_mon     = mons[d];
      jtag[d]              = new(vif, d);
      // The tile clocks leave the random sequence of earlier seeds as it was
      state                = process::self().get_randstate();
      tile_clocks[d]       = new(vif, d, seed);
      tile_clocks[d].model = models[d];
      process::self().set_randstate(state);
    end
    // The coverage objects would each draw a seed, so the state is kept
    state = process::self().get_randstate();
    cov   = new(this);
    process::self().set_randstate(state);
    for (int d = 0; d < NUM_DEVICES; d++) begin
      jtag[d].cov        = cov;
      tile_clocks[d].cov = cov;
    end
  endfunction

  // Links: 0 is ATE to D0, link d + 1 leaves device d, the last one reaches the ATE
  function void build(bit ring);
    this.ring = ring;
    ndev      = ring ? NUM_DEVICES : 1;
    for (int d = 0; d < NUM_DEVICES; d++) begin
      models[d].in_mon  = mons[d];
      models[d].out_mon = mons[d+1];
      models[d].meter   = latency[d];
      models[d].sync_chains(banks[d]);
    end
    for (int d = 0; d < ndev; d++) latency[d].enabled = 1'b1;
    for (int l = 0; l < NUM_LINKS; l++) begin
      mons[l].rx_clock = l < ndev ? latency[l] : null;
      mons[l].tx_clock = (l >= 1 && l - 1 < ndev) ? latency[l-1] : null;
    end
  endfunction

  // Width of every link of the run, the ATE transmitter included
  function void set_lanes(int unsigned count);
    ate.set_lanes(count);
    for (int l = 0; l <= last_link(); l++) mons[l].set_lanes(count);
  endfunction

  function int unsigned last_link();
    return ndev;
  endfunction

  virtual function void put(int link, ppr_rx_item item);
    cov.before_item(link, item);
    if (link < ndev) models[link].on_input(item);
    if (link >= 1 && link - 1 < ndev) begin
      models[link-1].on_output(item);
      if (item.kind == RX_FLOW) levels[link-1].on_flow(item.flow);
    end
    if (link == last_link() && item.kind == RX_FLOW) ate.flow_seen(item.flow);
    cov.after_item(link, item);
  endfunction

  function bit quiet();
    for (int d = 0; d < ndev; d++) if (!models[d].quiet()) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Waiting
  // ---------------------------------------------------------------------------
  task wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.ate_clk);
  endtask

  // Everything the devices can still be seen doing
  function longint unsigned progress();
    longint unsigned count = ate.packets_sent + ate.words_sent;
    for (int d = 0; d < ndev; d++)
    count += models[d].responses_seen + models[d].forwards_seen + sbs[d].shift_events
               + sbs[d].captures_checked + sbs[d].updates_checked;
    return count;
  endfunction

  // Waits until nothing is expected any more; gives up after stall_limit
  // cycles without progress, so that a hung device fails fast
  // Cycles for a packet from the ATE to reach the last device's monitors:
  // every link at its slowest lane, and a forwarding hop per device
  function int unsigned path_cycles();
    int unsigned cycles = 64;
    for (int l = 0; l <= last_link(); l++) begin
      int unsigned slowest = 0;
      for (int k = 0; k < NUM_LANES; k++)
      if (k < mons[l].lanes && lanes[l][k].latency_ticks() > slowest)
        slowest = lanes[l][k].latency_ticks();
      cycles += slowest + 8;
    end
    return cycles + ndev * FORWARD_LATENCY_MAX;
  endfunction

  task wait_quiet(int unsigned timeout = 1000000, int unsigned stall_limit = 30000,
                  int unsigned settle = 0);
    int unsigned     stable;
    int unsigned     stalled;
    int unsigned     cap;
    longint unsigned last = progress();
    bit              done;
    if ($value$plusargs("QUIET_TIMEOUT=%d", cap) && cap < timeout) timeout = cap;
    for (int unsigned waited = 0; waited < timeout && stalled < stall_limit; waited++) begin
      @(posedge vif.ate_clk);
      if (!ate.busy() && quiet()) stable++;
      else stable = 0;
      if (stable >= (settle > 0 ? settle : settle_cycles + path_cycles())) begin
        done = 1'b1;
        break;
      end
      if (progress() != last) begin
        last    = progress();
        stalled = 0;
      end else begin
        stalled++;
      end
    end
    if (done) return;
    for (int d = 0; d < ndev; d++) begin
      if (!models[d].quiet())
        ppr_log::error($sformatf(
                       "D%0d still busy, %0d cycles without progress: %0d forwards, %0d responses, %0d scan events pending%s",
                       d,
                       stalled,
                       models[d].fwd_q.size(),
                       models[d].resp_q.size(),
                       sbs[d].pending,
                       models[d].resp_q.size() > 0 ? {", next ", models[d].resp_q[0].name()} : ""
                       ));
    end
    if (ate.busy()) ppr_log::error("ATE still has packets to send");
    // Expectations that can no longer be met are dropped to avoid follow-on errors
    for (int d = 0; d < ndev; d++) begin
      models[d].fwd_q.delete();
      models[d].resp_q.delete();
      sbs[d].flush();
    end
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function void final_check();
    for (int l = 0; l <= last_link(); l++) mons[l].close_error_run();
    for (int d = 0; d < ndev; d++) begin
      int unsigned own = models[d].holds;
      int unsigned seen = mons[d+1].error_words;
      int unsigned upstream = mons[d].error_words;
      models[d].final_check();
      // One more for each loss of alignment that the input monitor saw
      ppr_log::check(
          seen >= own && seen <= own + upstream + models[d].error_word_allowance
                     + mons[d].align_losses,
          $sformatf("D%0d sent %0d ERROR words for %0d entries into error hold", d, seen, own));
    end
    for (int l = 0; l <= last_link(); l++) begin
      if (!noisy_links[l])
        ppr_log::check(mons[l].code_errors == 0, $sformatf(
                       "%s: %0d code errors on a clean link", mons[l].name, mons[l].code_errors));
      if (l >= 1)
        ppr_log::check(mons[l].max_rate_gap < DEVICE_IDLE_BLOCKS, $sformatf(
                       "%s: %0d blocks between IDLE sets or re-sent flow words from D%0d",
                       mons[l].name,
                       mons[l].max_rate_gap,
                       l - 1
                       ));
    end
    ppr_log::check(ate.max_idle_gap < ATE_IDLE_BLOCKS, "ATE broke its own IDLE rate");
  endfunction

  function void report();
    cov.final_sample();
    for (int d = 0; d < ndev; d++) begin
      ppr_log::note($sformatf(
                    "D%0d: %0d acted, %0d responses, %0d forwards, %0d discards, %0d holds, %0d shifts, %0d captures, %0d updates checked",
                    d,
                    models[d].acted,
                    models[d].responses_seen,
                    models[d].forwards_seen,
                    models[d].discards,
                    models[d].holds,
                    sbs[d].shifts_checked,
                    sbs[d].captures_checked,
                    sbs[d].updates_checked
                    ));
    end
    for (int d = 0; d < ndev; d++) if (latency[d].enabled) latency[d].report();
    for (int l = 0; l <= last_link(); l++)
    ppr_log::measure($sformatf("idle_gap_max_link%0d", l), real'(mons[l].max_idle_gap), "blocks");
  endfunction
endclass
