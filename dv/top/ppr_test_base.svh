// =============================================================================
// ppr_test_base.svh : start-up sequence and stimulus helpers
// =============================================================================

class ppr_test;
  string                        name;
  ppr_env                       env;
  virtual ppr_tb_ctrl_if        vif;
  bit                           want_ring;
  int unsigned                  min_checks                                   = 50;
  longint unsigned              max_cycles                                   = 2_000_000;
  int unsigned                  chain_min                                    = 2;
  int unsigned                  chain_max                                    = 40;
  int unsigned                  max_skew                                     = 2;
  real                          max_ppm                                      = 100.0;

  // Link width after start-up, lane skew between the lanes of a link and
  // whether the ATE lanes take clock offsets of their own
  int unsigned                  link_lanes                                   = 1;
  int unsigned                  lane_skew                                    = 0;
  bit                           lane_offsets                                 = 1'b0;

  // Tile functional clocks run all the time, not only around captures
  bit                           free_tile_clocks                             = 1'b0;

  // Channel-select entries as the test expects each device to hold them
  bit                    [15:0] shadow          [NUM_DEVICES][NUM_GROUPS+1];

  function new(string name);
    this.name = name;
  endfunction

  // ---------------------------------------------------------------------------
  // Set-up, before and after the environment is built
  // ---------------------------------------------------------------------------
  virtual function void configure();
    for (int i = 0; i <= NUM_DEVICES; i++) begin
      vif.ppm[i]      = (real'($urandom_range(2000)) / 1000.0 - 1.0) * max_ppm;
      vif.phase_ps[i] = real'($urandom_range(CORE_PERIOD_PS - 1));
      vif.clock_on[i] = 1'b0;
    end
    foreach (env.lanes[l]) begin
      env.lanes[l][0].skew_blocks = $urandom_range(max_skew);
      env.lanes[l][0].offset_bits = $urandom_range(BLOCK_BITS - 1);
    end
    void'($value$plusargs("LANES=%d", link_lanes));
    void'($value$plusargs("LANE_SKEW=%d", lane_skew));
    void'($value$plusargs("LANE_PPM=%d", lane_offsets));
  endfunction

  // Called after configure() so that tests can set the fields above first
  virtual function void configure_lanes();
    if (link_lanes <= 1) return;
    foreach (env.lanes[l, k]) begin
      if (k == 0) continue;
      env.lanes[l][k].skew_blocks = env.lanes[l][0].skew_blocks + $urandom_range(lane_skew);
      env.lanes[l][k].offset_bits = $urandom_range(BLOCK_BITS - 1);
    end
    // Every link has one lane at the full skew. ATE lanes on clocks of their
    // own drift apart during the run, so link 0 keeps 16 blocks in hand.
    if (lane_skew > 0)
      foreach (env.lanes[l]) begin
        int k = 1 + $urandom_range(link_lanes - 2);
        int unsigned most = l == 0 && lane_offsets && lane_skew > 16 ? lane_skew - 16 : lane_skew;
        for (int j = 1; j < link_lanes; j++)
        if (env.lanes[l][j].skew_blocks > env.lanes[l][0].skew_blocks + most)
          env.lanes[l][j].skew_blocks = env.lanes[l][0].skew_blocks + most;
        env.lanes[l][k].skew_blocks = env.lanes[l][0].skew_blocks + most;
      end
    // Logical lanes on physical lanes in a random order, which BOND announces
    begin
      int unsigned order[$];
      for (int k = 0; k < link_lanes; k++) order.push_back(k);
      order.shuffle();
      foreach (order[k]) env.ate.lane_of[k] = order[k];
    end
    for (int k = 1; k < NUM_LANES; k++) begin
      vif.lane_ppm[k] = lane_offsets ? (real'($urandom_range(2000)) / 1000.0 - 1.0) * max_ppm :
          vif.ppm[0];
      vif.lane_phase_ps[k] = real'($urandom_range(CORE_PERIOD_PS - 1));
      vif.lane_clock_on[k] = 1'b1;
    end
  endfunction

  virtual function void setup_chains();
    for (int d = 0; d < NUM_DEVICES; d++) begin
      env.banks[d].configure(chain_min, chain_max, 1'b1);
      env.models[d].sync_chains(env.banks[d]);
    end
  endfunction

  virtual task body();
  endtask

  virtual function void final_check();
  endfunction

  task run();
    bit ready;
    describe_setup();
    start(ready);
    if (!ready) return;
    body();
    env.wait_quiet();
  endtask

  function void describe_setup();
    string text = "";
    for (int i = 0; i <= env.ndev; i++) text = {text, $sformatf(" %0.1f", vif.ppm[i])};
    ppr_log::note($sformatf("clock offsets in ppm (ATE, devices):%s", text));
    text = "";
    for (int l = 0; l <= env.last_link(); l++) begin
      text = {text, " "};
      for (int k = 0; k < link_lanes; k++)
      text = {
        text,
        $sformatf(
            "%s%0d/%0d", k ? "," : "", env.lanes[l][k].skew_blocks, env.lanes[l][k].offset_bits
        )
      };
    end
    ppr_log::note($sformatf("lane skew in blocks / offset in bits:%s", text));
    if (link_lanes > 1) begin
      text = "";
      for (int k = 1; k < NUM_LANES; k++) text = {text, $sformatf(" %0.1f", vif.lane_ppm[k])};
      ppr_log::note($sformatf("x%0d, ATE lane 1 to 3 clock offsets in ppm:%s", link_lanes, text));
      text = "";
      for (int k = 0; k < link_lanes; k++) text = {text, $sformatf(" %0d", env.ate.lane_of[k])};
      ppr_log::note($sformatf("physical lane of each logical lane:%s", text));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Power-up: resets, block lock and a BOND set
  // ---------------------------------------------------------------------------
  task start(output bit ready);
    string state;
    vif.core_rst_n = '0;
    vif.lane_rst_n = '0;
    vif.func_rst_n = '0;
    vif.func_stop  = '0;
    foreach (env.jtag[d]) env.jtag[d].init();
    vif.clock_on[0] = 1'b1;
    for (int d = 0; d < env.ndev; d++) vif.clock_on[d+1] = 1'b1;
    for (int d = 0; d < env.ndev; d++) begin
      env.tile_clocks[d].free_running = free_tile_clocks;
      env.tile_clocks[d].start();
    end

    // One TCK pulse on every device of the run while trst_n is low. From a
    // random start state trst_n has no falling edge, and the pin TAP takes
    // its reset only at a TCK edge. The fork leaves the random sequence of
    // the test as it was.
    state = process::self().get_randstate();
    fork
      begin
        #(TCK_PERIOD_PS / 2 * 1ps);
        for (int d = 0; d < env.ndev; d++) vif.tck[d] = 1'b1;
        #(TCK_PERIOD_PS / 2 * 1ps);
        for (int d = 0; d < env.ndev; d++) vif.tck[d] = 1'b0;
      end
    join_none
    process::self().set_randstate(state);

    // Releases land between clock edges
    repeat (16) @(posedge vif.ate_clk);
    #0.7ns;
    vif.trst_n = '1;
    for (int d = 0; d < env.ndev; d++) begin
      vif.func_rst_n[d] = 1'b1;
      vif.core_rst_n[d] = 1'b1;
      vif.lane_rst_n[d] = link_lanes > 1 ? '1 : 1'b1;
    end

    wait_locked(4000, ready);
    if (!ready) return;
    // Device receivers may hunt longer than the monitors
    env.wait_cycles(600);
    env.ate.send_bond();
    env.wait_quiet();
    if (link_lanes > 1) bond_link(link_lanes, ready);
  endtask

  // ---------------------------------------------------------------------------
  // Bonding
  // ---------------------------------------------------------------------------
  // LINK, then a BOND set on every lane, which each device passes on
  task bond_link(int unsigned count, output bit ready);
    int unsigned bonds = env.mons[env.last_link()].bond_sets;
    ready = 1'b1;
    env.set_lanes(1);
    for (int l = 1; l <= env.last_link(); l++) env.mons[l].set_lanes(count);
    // Every device at once, each through its own pin TAP
    for (int d = 0; d < env.ndev; d++) begin
      fork
        automatic int dev = d;
        begin
          env.jtag[dev].write_reg(IR_LINK, 16, count == 2 ? LANES_X2 : LANES_X4);
          env.models[dev].pin_write(IR_LINK, count == 2 ? LANES_X2 : LANES_X4);
        end
      join_none
    end
    wait fork;
    env.wait_cycles(300);
    env.ate.set_lanes(count);
    env.mons[0].set_lanes(count);
    env.wait_cycles(300);
    env.ate.send_bond();
    for (int i = 0; i < 20000 && env.mons[env.last_link()].bond_sets == bonds; i++)
      @(posedge vif.ate_clk);
    ppr_log::check(env.mons[env.last_link()].bond_sets > bonds, $sformatf(
                   "no BOND set came back after LINK was set to x%0d", count));
    if (env.mons[env.last_link()].bond_sets == bonds) begin
      ready = 1'b0;
      return;
    end
    env.wait_quiet();
  endtask

  task wait_locked(int unsigned timeout, output bit ready);
    ready = 1'b1;
    for (int unsigned waited = 0; waited < timeout; waited++) begin
      bit all_locked = 1'b1;
      @(posedge vif.ate_clk);
      for (int l = 0; l <= env.last_link(); l++) all_locked &= env.mons[l].locked;
      if (all_locked) return;
    end
    ready = 1'b0;
    for (int l = 0; l <= env.last_link(); l++)
      ppr_log::check(env.mons[l].locked, $sformatf(
                     "%s: no block lock after %0d cycles", env.mons[l].name, timeout));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function void send(ppr_pkt pkt);
    env.ate.send(pkt);
  endfunction

  function void send_flipped(ppr_pkt pkt, int col, bit [31:0] mask);
    ppr_tx_item item = new(TX_PACKET);
    item.pkt       = pkt;
    item.flip_col  = col;
    item.flip_mask = mask;
    env.ate.send_item(item);
  endfunction

  function void send_at(ppr_pkt pkt, int start_col);
    env.ate.send(pkt, 0, -1, start_col);
  endfunction

  // Between steps the wait need only cover the path through the devices. An
  // item that still arrives after it is checked as it comes, and the end of
  // the test waits the full settling time.
  task quiet(int unsigned timeout = 1000000);
    env.wait_quiet(timeout, 30000, env.path_cycles());
  endtask

  function ppr_pkt_ident config_pkt(bit [15:0] id);
    ppr_pkt_ident pkt = new(CMD_CONFIG, id);
    return pkt;
  endfunction

  function ppr_pkt_ident target_pkt(bit [15:0] id);
    ppr_pkt_ident pkt = new(CMD_TARGET, id);
    return pkt;
  endfunction

  function ppr_pkt_reset reset_pkt(bit [15:0] reset_type);
    ppr_pkt_reset pkt = new(CMD_RESET, reset_type);
    return pkt;
  endfunction

  // Device d takes ID d + 1
  task enumerate();
    for (int d = 0; d < env.ndev; d++) begin
      send(config_pkt(d + 1));
      quiet();
    end
  endtask

  task target(int device);
    quiet();
    send(target_pkt(device + 1));
    quiet();
  endtask

  function ppr_pkt_chsel chsel(int device, bit [15:0] group, bit [15:0] entries[$],
                               bit applies = 1'b1);
    if (applies && group >= 1 && group <= NUM_GROUPS)
      foreach (entries[i]) shadow[device][group+i] = entries[i];
    return ppr_pkt_chsel::make(group, entries);
  endfunction

  function int unsigned slots(int device, bit [7:0] id);
    int unsigned count;
    if (id >= 1 && id <= NUM_GROUPS) return popcount16(shadow[device][id]);
    if (id == SCAN_ID_ALL)
      for (int g = 1; g <= NUM_GROUPS; g++) count += popcount16(shadow[device][g]);
    return count;
  endfunction

  // Interleave 1 and round size N at their reset values
  function ppr_pkt_scan scan(int device, bit [7:0] id, bit [3:0] icsu, int unsigned cycles,
                             int frames_delta = 0);
    int unsigned frames;
    if (!icsu[ICSU_S]) cycles = 0;
    frames = ceil_div(cycles * slots(device, id), COL_BITS);
    if (frames_delta < 0 && frames < -frames_delta) frames_delta = 0;
    return ppr_pkt_scan::make(id, icsu, cycles, frames + frames_delta);
  endfunction

  // STATUS through the pin TAP, after the snapshot has caught up
  task read_status(int device, output bit [63:0] status);
    logic [1567:0] value;
    env.wait_cycles(40);
    env.jtag[device].read_reg(IR_STATUS, 64, value);
    status = value[63:0];
  endtask

  function int unsigned responses(int device);
    return env.models[device].responses_seen;
  endfunction
endclass
