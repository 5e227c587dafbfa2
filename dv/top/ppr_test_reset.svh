// =============================================================================
// ppr_test_reset.svh : core, lane and TAP resets in mid-traffic
// =============================================================================

class ppr_test_reset_base extends ppr_test;
  function new(string name);
    super.new(name);
    min_checks = 80;
  endfunction

  // Long SCANs so that the engine is shifting when the reset hits
  task start_traffic(int scans);
    enumerate();
    target(0);
    send(chsel(0, 1, '{16'hFFFF}));
    for (int i = 0; i < scans; i++) send(scan(0, 1, 4'b0111, 512));
  endtask

  task wait_shifting(longint count);
    longint start = env.sbs[0].shifts_checked;
    for (int i = 0; i < 30000 && env.sbs[0].shifts_checked < start + count; i++)
      @(posedge vif.ate_clk);
    ppr_log::check(env.sbs[0].shifts_checked >= start + count, "the engine never started shifting");
  endtask

  // The access in the first word after the reset, then more traffic
  task access_after(bit with_config);
    if (with_config) env.ate.send_item(tx_packet(config_pkt(16'h0001)), 1'b1);
    else env.ate.send_item(tx_packet(chsel(0, 2, '{16'h00F0})), 1'b1);
  endtask

  function ppr_tx_item tx_packet(ppr_pkt pkt);
    ppr_tx_item item = new(TX_PACKET);
    item.pkt = pkt;
    return item;
  endfunction

  task traffic_after();
    send(chsel(0, 1, '{16'hFFFF}));
    send(chsel(0, 2, '{16'h00F0}));
    send(scan(0, 2, 4'b0111, 40));
    send(scan(0, 1, 4'b0110, 17));
    quiet();
  endtask

  virtual function void final_check();
    ppr_log::check(env.models[0].holds == 0, "error hold in a test without errors");
  endfunction
endclass

// -----------------------------------------------------------------------------
// core_rst_n in mid-shift
// -----------------------------------------------------------------------------
class ppr_test_reset_core extends ppr_test_reset_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    int unsigned base_count;
    start_traffic(4);
    wait_shifting(300);

    // Traffic stops at a packet boundary; the engine is still shifting
    env.ate.flush();
    while (env.ate.busy()) @(posedge vif.ate_clk);
    wait_shifting(100);

    vif.core_rst_n[0] = 1'b0;
    env.mons[1].hold_lock = 1'b1;
    env.models[0].core_reset_begin();
    env.wait_cycles(40);
    @(posedge vif.ate_clk);
    shadow[0]  = '{default: 16'h0000};
    base_count = responses(0);
    #0.7ns;
    env.models[0].core_reset_end(env.banks[0]);
    vif.core_rst_n[0] = 1'b1;

    // TARGET_ID is 0 again, so the device acts on the CONFIG
    access_after(1'b1);
    env.ate.send(target_pkt(16'h0001));
    env.wait_cycles(8);
    env.mons[1].hold_lock = 1'b0;
    quiet();
    ppr_log::check(responses(0) == base_count + 2, "no CONFIGR and TARGETR after the core reset");
    traffic_after();
  endtask
endclass

// -----------------------------------------------------------------------------
// rx_rst_n in mid-packet
// -----------------------------------------------------------------------------
class ppr_test_reset_lane extends ppr_test_reset_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    realtime t_assert;
    int unsigned base_count;
    start_traffic(3);
    send(scan(0, 1, 4'b0010, 1024));
    wait_shifting(300);
    while (!env.ate.in_packet) @(posedge vif.ate_clk);

    // Lane reset while a packet is on the wire; the monitor drops it too
    t_assert = $realtime;
    vif.lane_rst_n[0] = 1'b0;
    env.mons[0].lose_lock();
    env.ate.abort_packet();
    env.ate.paused = 1'b1;
    env.ate.flush();
    env.wait_cycles(40);
    @(posedge vif.ate_clk);
    #0.7ns;
    vif.lane_rst_n[0] = 1'b1;

    // Relock on IDLE, realign with BOND, end the hold of the lost lock with
    // CLEAR, then the first packet at once
    env.wait_cycles(256);
    env.models[0].lane_lost(t_assert, $realtime);
    env.models[0].error_word_allowance += 1;
    ppr_log::check(env.models[0].hold, "the model did not enter error hold on the lost lock");
    env.ate.paused = 1'b0;
    base_count = responses(0);
    env.ate.send_bond();
    env.ate.send_link(LINK_CLEAR);
    env.ate.send_item(tx_packet(chsel(0, 2, '{16'h00F0})));
    quiet();
    ppr_log::check(responses(0) >= base_count + 1,
                   "no response to the first packet after the lane reset");
    traffic_after();
  endtask

  virtual function void final_check();
    ppr_log::check(env.models[0].holds == 1, $sformatf(
                   "%0d entries into error hold for one lost lock", env.models[0].holds));
  endfunction
endclass

// -----------------------------------------------------------------------------
// trst_n in mid-traffic: the link stays up and IDCODE reads at once
// -----------------------------------------------------------------------------
class ppr_test_reset_tck extends ppr_test_reset_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    ppr_tb_jtag        jtag = env.jtag[0];
    bit         [31:0] idcode;
    bit                tdo;
    start_traffic(3);
    wait_shifting(200);
    jtag.trst(5 * TCK_PERIOD_PS);

    // From Test-Logic-Reset to Shift-DR on the first edges, IDCODE selected
    jtag.clock_tms(1'b0);
    jtag.clock_tms(1'b1);
    jtag.clock_tms(1'b0);
    jtag.clock_tms(1'b0);
    for (int i = 0; i < 32; i++) begin
      jtag.clock(i == 31, 1'b1, tdo);
      idcode[i] = tdo;
    end
    jtag.clock_tms(1'b1);
    jtag.clock_tms(1'b0);
    ppr_log::check(jtag.state == JTAG_IDLE && jtag.tdo_en_errors == 0,
                   "tdo_en wrong in the IDCODE read");
    ppr_log::check(idcode == CFG_BUILD.idcode, $sformatf(
                   "IDCODE read %08h after trst_n, expected %08h", idcode, CFG_BUILD.idcode));
    quiet();
    traffic_after();
  endtask
endclass
