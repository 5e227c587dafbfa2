// =============================================================================
// tb.sv : top-level testbench, one device or a ring of three
// =============================================================================
`ifndef PPR_TB_DEVICE
`define PPR_TB_DEVICE ppr_hstap
`endif

module tb;
  import ppr_pkg::*;
  import ppr_tb_pkg::*;
  import ppr_top_tests_pkg::*;

  ppr_tb_ctrl_if #(.DEVICES(NUM_DEVICES)) ctrl ();

  logic [BLOCK_BITS-1:0] link_out[NUM_LINKS][NUM_LANES];
  logic [BLOCK_BITS-1:0] ate_block[NUM_LANES];
  logic [NUM_DEVICES-1:0][NUM_LANES-1:0][BLOCK_BITS-1:0] dev_tx;
  logic refresh;
  longint unsigned ate_cycles;
  longint unsigned max_cycles = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  ppr_tb_clock #(
      .PERIOD_PS(CORE_PERIOD_PS)
  ) u_ate_clock (
      .enable  (ctrl.clock_on[0]),
      .ppm     (ctrl.ppm[0]),
      .phase_ps(ctrl.phase_ps[0]),
      .clk     (ctrl.ate_clk)
  );

  assign ctrl.ate_lane_clk[0] = ctrl.ate_clk;
  for (genvar l = 1; l < NUM_LANES; l++) begin : g_ate_lane
    ppr_tb_clock #(
        .PERIOD_PS(CORE_PERIOD_PS)
    ) u_lane_clock (
        .enable  (ctrl.lane_clock_on[l]),
        .ppm     (ctrl.lane_ppm[l]),
        .phase_ps(ctrl.lane_phase_ps[l]),
        .clk     (ctrl.ate_lane_clk[l])
    );
  end

  ppr_tb_clock #(
      .PERIOD_PS(FUNC_PERIOD_PS)
  ) u_func_clock (
      .enable  (1'b1),
      .ppm     (0.0),
      .phase_ps(0.0),
      .clk     (ctrl.func_clk)
  );

  // ---------------------------------------------------------------------------
  // Devices: device d receives link d and drives link d + 1
  // ---------------------------------------------------------------------------
  for (genvar d = 0; d < NUM_DEVICES; d++) begin : g_dev
    logic [ NUM_LANES-1:0]                 rx_clock;
    logic [ NUM_LANES-1:0][BLOCK_BITS-1:0] rx_data;
    logic [ NUM_CHANS-1:0]                 chan_clk;
    logic [ NUM_CHANS-1:0]                 chan_scan_in;
    logic [ NUM_CHANS-1:0]                 chan_scan_out;
    logic [NUM_GROUPS-1:0]                 tile_scan_en;
    logic [NUM_GROUPS-1:0]                 tile_scan_update;
    logic [NUM_GROUPS-1:0]                 func_clk;

    ppr_tb_clock #(
        .PERIOD_PS(CORE_PERIOD_PS)
    ) u_core_clock (
        .enable  (ctrl.clock_on[d+1]),
        .ppm     (ctrl.ppm[d+1]),
        .phase_ps(ctrl.phase_ps[d+1]),
        .clk     (ctrl.core_clk[d])
    );

    // An ATE lane without a clock of its own takes the ATE clock, so that its
    // receive logic sees edges while it is held in reset
    if (d == 0) begin : g_first
      for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
        assign rx_clock[l] = ctrl.lane_clock_on[l] ? ctrl.ate_lane_clk[l] : ctrl.ate_clk;
      end
    end else begin : g_next
      assign rx_clock = {NUM_LANES{ctrl.core_clk[d-1]}};
    end

    assign func_clk = ctrl.tile_clk[d] & ~{NUM_GROUPS{ctrl.func_stop[d]}};

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_rx
      assign rx_data[l] = link_out[d][l];
    end

    `PPR_TB_DEVICE #(
        .CFG(CFG_BUILD)
    ) u_dut (
        .core_clk        (ctrl.core_clk[d]),
        .core_rst_n      (ctrl.core_rst_n[d]),
        .rx_clk          (rx_clock),
        .rx_rst_n        (ctrl.lane_rst_n[d]),
        .rx_data         (rx_data),
        .tx_data         (dev_tx[d]),
        .func_clk        (func_clk),
        .func_rst_n      (ctrl.tile_rst_n[d] & {NUM_GROUPS{ctrl.func_rst_n[d]}}),
        .tck             (ctrl.tck[d]),
        .tms             (ctrl.tms[d]),
        .tdi             (ctrl.tdi[d]),
        .trst_n          (ctrl.trst_n[d]),
        .tdo             (ctrl.tdo[d]),
        .tdo_en          (ctrl.tdo_en[d]),
        .chan_clk        (chan_clk),
        .chan_scan_in    (chan_scan_in),
        .chan_scan_out   (chan_scan_out),
        .tile_scan_en    (tile_scan_en),
        .tile_scan_update(tile_scan_update)
    );

    ppr_tb_tiles #(
        .DEVICE(d)
    ) u_tiles (
        .core_clk        (ctrl.core_clk[d]),
        .core_rst_n      (ctrl.core_rst_n[d]),
        .refresh         (refresh),
        .chan_clk        (chan_clk),
        .chan_scan_in    (chan_scan_in),
        .chan_scan_out   (chan_scan_out),
        .tile_scan_en    (tile_scan_en),
        .tile_scan_update(tile_scan_update),
        .func_clk        (func_clk)
    );

    // Link d + 1 carries this device's active lanes
    always @(posedge ctrl.core_clk[d]) begin
      automatic ppr_env env = ppr_env::current;
      if (env != null) begin
        for (int l = 0; l < env.mons[d+1].lanes; l++) begin
          env.mons[d+1].push_word(link_out[d+1][l], l);
          link_out[d+1][l] <= env.lanes[d+1][l].tick(dev_tx[d][l]);
        end
        env.latency[d].core_edges++;
        env.levels[d].sample();
      end
    end

    a_tx_reset :
    assert property (@(posedge ctrl.core_clk[d]) !ctrl.core_rst_n[d] |-> dev_tx[d] == '0)
    else ppr_log::error($sformatf("D%0d: tx_data not zero during core reset", d));

    a_tx_known :
    assert property (@(posedge ctrl.core_clk[d]) ctrl.core_rst_n[d] && $past(
        ctrl.core_rst_n[d], 2
    ) |-> !$isunknown(
        dev_tx[d][0]
    ))
    else ppr_log::error($sformatf("D%0d: tx_data unknown after core reset", d));
  end

  // ---------------------------------------------------------------------------
  // ATE on link 0, lane 0 with the word source and lanes 1 to 3 on own clocks
  // ---------------------------------------------------------------------------
  always @(posedge ctrl.ate_clk) begin
    automatic ppr_env env = ppr_env::current;
    if (env != null) begin
      env.mons[0].push_word(link_out[0][0], 0);
      link_out[0][0] <= env.lanes[0][0].tick(ate_block[0]);
      ate_block[0]   <= env.ate.tick();
    end
  end

  for (genvar l = 1; l < NUM_LANES; l++) begin : g_ate_tx
    always @(posedge ctrl.ate_lane_clk[l]) begin
      automatic ppr_env env = ppr_env::current;
      if (env != null) begin
        env.mons[0].push_word(link_out[0][l], l);
        link_out[0][l] <= env.lanes[0][l].tick(ate_block[l]);
        ate_block[l]   <= env.ate.lane_tick(l);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  always @(posedge ctrl.ate_clk) begin
    ate_cycles <= ate_cycles + 1;
    if (ate_cycles > max_cycles) begin
      if (ppr_env::current != null) ppr_env::current.report();
      $fatal(1, "TEST FAILED: watchdog after %0d ATE cycles", ate_cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    string   name;
    int      seed;
    int      verbose;
    int      ring;
    ppr_test test;
    ppr_env  env;

    ate_cycles = 0;
    refresh    = 1'b0;
    foreach (link_out[l, k]) link_out[l][k] = '0;
    foreach (ate_block[k]) ate_block[k] = '0;
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);
    if ($value$plusargs("VERBOSE=%d", verbose)) ppr_log::verbose = verbose;
    void'($value$plusargs("MAX_MESSAGES=%d", ppr_log::max_messages));
    if (!$value$plusargs("TEST=%s", name)) name = "one_lane_e2e";

    test = ppr_test_list::create(name);
    if (test == null) $fatal(1, "TEST FAILED: no test named %s", name);
    env = new(ctrl);
    ppr_env::current = env;
    test.env = env;
    test.vif = ctrl;
    test.configure();
    test.configure_lanes();
    if ($value$plusargs("RING=%d", ring)) test.want_ring = ring != 0;
    void'($value$plusargs("MAX_CYCLES=%d", test.max_cycles));
    max_cycles = test.max_cycles;
    env.build(test.want_ring && CFG_BUILD.has_forward);
    test.setup_chains();
    ppr_log::note($sformatf(
                  "test %s, %0d device%s, build %s",
                  name,
                  env.ndev,
                  env.ndev > 1 ? "s in a ring" : "",
                  CFG_BUILD.has_forward ? "default" : "lean"
                  ));

    #1ps refresh = 1'b1;
    #1ps refresh = 1'b0;

    test.run();
    env.final_check();
    test.final_check();
    env.report();
    ppr_log::note($sformatf("%0d ATE cycles", ate_cycles));

    if (ppr_log::errors == 0 && ppr_log::checks >= test.min_checks) begin
      $display("TEST PASSED %s: %0d checks", name, ppr_log::checks);
    end else begin
      $display("TEST FAILED %s: %0d errors, %0d checks (minimum %0d)", name, ppr_log::errors,
               ppr_log::checks, test.min_checks);
      $fatal(1, "test %s failed", name);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Assertions from the first clock edges
  // ---------------------------------------------------------------------------
  // Resets are low from time zero without a falling edge, so asynchronous reset
  // flops keep a random start state until their first clock edge. Assertions
  // start once every running clock has had that edge.
  initial begin
    $assertoff;
    @(posedge ctrl.ate_clk);
    @(posedge ctrl.func_clk);
    for (int d = 0; d < NUM_DEVICES; d++) begin
      if (ctrl.clock_on[d+1]) @(posedge ctrl.core_clk[d]);
    end
    #1ps $asserton;
  end

endmodule
