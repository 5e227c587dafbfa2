// =============================================================================
// ppr_test_tap_reset.svh : TAP resets on a bonded link and in RAW mode
// =============================================================================

// IDCODE from Test-Logic-Reset, TMS 0, 1, 0, 0 on the first TCK edges
task automatic idcode_first_edges(ppr_tb_jtag jtag, string what);
  bit          [31:0] idcode;
  bit                 tdo;
  int unsigned        errors = jtag.tdo_en_errors;
  jtag.clock_tms(1'b0);
  jtag.period_ps = TCK_PERIOD_PS;
  jtag.clock_tms(1'b1);
  jtag.clock_tms(1'b0);
  jtag.clock_tms(1'b0);
  for (int i = 0; i < 32; i++) begin
    jtag.clock(i == 31, 1'b0, tdo);
    idcode[i] = tdo;
  end
  jtag.clock_tms(1'b1);
  jtag.clock_tms(1'b0);
  ppr_log::check(
      idcode == CFG_BUILD.idcode && jtag.tdo_en_errors == errors, $sformatf(
      "%s: IDCODE read %08h on the first TCK edges, expected %08h", what, idcode, CFG_BUILD.idcode
      ));
endtask

// -----------------------------------------------------------------------------
// trst_n or RESET TRST while four bonded lanes carry traffic
// -----------------------------------------------------------------------------
// The test registers are set away from their reset values, with interleave 2
// and D = 3, so that every SCAN shows by its shifts which layout it ran in.
class ppr_test_trst_bonded extends ppr_test_tap_base;
  localparam bit [31:0] SCAN_SET = {13'd0, 13'd0, 2'd1, 4'd3};
  localparam bit [31:0] CAPTURE_SET = {8'h00, 12'd1500, 4'd2, 6'd1, 2'd0};
  localparam int unsigned SLOW_TCK_PS = 200_000;

  bit [63:0] status_before;

  function new(string name);
    super.new(name);
    link_lanes = 4;
    min_checks = 200;
    max_cycles = 4_000_000;
  endfunction

  task set_registers();
    pin_write(0, IR_SCAN, SCAN_SET);
    pin_write(0, IR_GROUP, $urandom() | 32'h1);
    pin_write(0, IR_CAPTURE, CAPTURE_SET);
    pin_write(0, IR_COMPARE, 2'd1);
    quiet();
  endtask

  function ppr_pkt_scan layout_scan(bit [7:0] id, bit [3:0] icsu, int unsigned cycles);
    return ppr_pkt_scan::make(id, icsu, cycles, model(0).frames_for(id, 1'b1, cycles));
  endfunction

  // A response code, so the device passes it back to the ATE whatever the layout
  function ppr_pkt passing_packet(int unsigned cols);
    ppr_pkt pkt = new(RSP_SCANR);
    pkt.pack();
    repeat (cols) pkt.cols.push_back($urandom());
    return pkt;
  endfunction

  function ppr_tx_item tx_packet(ppr_pkt pkt);
    ppr_tx_item item = new(TX_PACKET);
    item.pkt = pkt;
    return item;
  endfunction

  task wait_shifts(longint count, string what);
    longint start = env.sbs[0].shifts_checked;
    for (int i = 0; i < 60000 && env.sbs[0].shifts_checked < start + count; i++)
      @(posedge vif.ate_clk);
    ppr_log::check(env.sbs[0].shifts_checked >= start + count, $sformatf(
                   "%s: %0d of %0d shifts", what, env.sbs[0].shifts_checked - start, count));
  endtask

  // The link stays up and aligned, and every test register but LINK is reset
  task check_after(string what);
    bit [63:0] status;
    read_status(0, status);
    ppr_log::check(status[49] && status[60:57] == 4'b1111, $sformatf(
                   "%s: ALIGNED %b, LOCKED %b", what, status[49], status[60:57]));
    ppr_log::check(
        status[39:32] == status_before[39:32], $sformatf(
        "%s: ALIGN_LOSSES went from %0d to %0d", what, status_before[39:32], status[39:32]));
    ppr_log::check(!status[48] && status[23:8] == status_before[23:8], $sformatf(
                   "%s: ERROR_HOLD %b, CRC and FORMAT errors %04h, before %04h",
                   what,
                   status[48],
                   status[23:8],
                   status_before[23:8]
                   ));
    ppr_log::check(model(0).link_reg == LANES_X4, "the model does not hold LINK at x4");
    for (int code = 2; code <= 5; code++) pin_check(0, code, what);
    pin_check(0, IR_COMPARE, what);
  endtask

  // ---------------------------------------------------------------------------
  // trst_n while the last SCAN of the set layout shifts and a forwarded packet
  // is on the wire
  // ---------------------------------------------------------------------------
  task trst_pin();
    ppr_tb_jtag  jtag = env.jtag[0];
    int unsigned count;
    longint      start;
    longint      total;

    set_registers();
    read_status(0, status_before);
    count = responses(0);
    start = env.sbs[0].shifts_checked;
    send(layout_scan(1, 4'b0111, 150));
    send(layout_scan(SCAN_ID_ALL, 4'b0010, 60));
    send(layout_scan(1, 4'b0011, 400));
    total = 16 * 150 + 24 * 60 + 16 * 400;

    // The third SCAN is in the engine and a forwarded packet on the wire
    wait_shifts(16 * 150 + 24 * 60 + 16 * 40, "trst_n");
    send(passing_packet(900));
    for (int i = 0; i < 20000 && !env.ate.in_packet; i++) @(posedge vif.ate_clk);
    ppr_log::check(env.ate.in_packet, "trst_n: the forwarded packet never started");
    ppr_log::check(env.sbs[0].shifts_checked < start + total - 16 * 100,
                   "trst_n: the last SCAN ended before the reset");
    jtag.trst(5 * TCK_PERIOD_PS);
    model(0).test_reset();

    // First TCK edge and a packet right behind the forwarded one
    env.ate.send_item(tx_packet(chsel(0, 3, '{16'h00FF})), 1'b1);
    idcode_first_edges(env.jtag[0], "trst_n");
    quiet();
    ppr_log::check(env.sbs[0].shifts_checked == start + total, $sformatf(
                   "trst_n: %0d shifts for the SCANs in flight, expected %0d",
                   env.sbs[0].shifts_checked - start,
                   total
                   ));
    ppr_log::check(responses(0) == count + 4, $sformatf(
                   "trst_n: %0d of 4 responses around the reset", responses(0) - count));

    // Later SCANs run in the reset layout
    count = responses(0);
    send(scan(0, 3, 4'b0111, 40));
    send(scan(0, SCAN_ID_ALL, 4'b0010, 33));
    quiet();
    ppr_log::check(responses(0) == count + 2, "trst_n: no SCANR in the reset layout");
    check_after("after trst_n");
  endtask

  // ---------------------------------------------------------------------------
  // RESET TRST between SCANs while the pin TAP shifts GROUP at a slow TCK
  // ---------------------------------------------------------------------------
  // The TAP is reset when the RESET executes, after every earlier SCAN has
  // left the engine. tdo_en falling is the first sign of it, and the next TCK
  // edge must already move the controller.
  task shift_until_reset(output realtime t_seen);
    ppr_tb_jtag jtag = env.jtag[0];
    bit         seen;
    // A write to an output argument after a delay is refused by Verilator, so
    // the watch writes a local
    realtime    t_fall = -1.0ns;
    jtag.select(IR_GROUP);
    jtag.clock_tms(1'b1);
    jtag.clock_tms(1'b0);
    jtag.clock_tms(1'b0);
    jtag.period_ps = SLOW_TCK_PS;
    for (int i = 0; i < 400 && !seen; i++) begin
      #(SLOW_TCK_PS / 4 * 1ps);
      seen = vif.tdo_en[0] !== 1'b1;
      if (seen) break;
      // tdo_en rose at the edge into Shift-DR, so the watch starts after it
      if (i == 0)
        fork
          begin
            wait (vif.tdo_en[0] !== 1'b1);
            t_fall = $realtime;
          end
        join_none
      vif.tms[0] = 1'b0;
      vif.tdi[0] = 1'($urandom);
      #((SLOW_TCK_PS / 2 - SLOW_TCK_PS / 4) * 1ps);
      vif.tck[0] = 1'b1;
      #((SLOW_TCK_PS - SLOW_TCK_PS / 2) * 1ps);
      vif.tck[0] = 1'b0;
    end
    disable fork;
    t_seen = t_fall;
    if (seen && t_seen < 0.0) t_seen = $realtime;
    jtag.state = JTAG_RESET;
    jtag.ir    = IR_IDCODE;
  endtask

  task trst_packet();
    ppr_chain_bank bank = env.banks[0];
    realtime       t_reset;
    int unsigned   count;

    set_registers();
    read_status(0, status_before);
    count = responses(0);
    bank.probe = 0;
    bank.probe_times.delete();
    fork
      shift_until_reset(t_reset);
      begin
        // Each built in the layout in force when it executes
        send(layout_scan(1, 4'b0111, 300));
        send(layout_scan(1, 4'b0010, 200));
        send(passing_packet(300));
        send(reset_pkt(RESET_TYPE_TRST));
        send(scan(0, 1, 4'b0111, 30));
        send(scan(0, SCAN_ID_ALL, 4'b0010, 21));
      end
    join
    ppr_log::check(t_reset >= 0.0, "RESET TRST: tdo_en never fell in Shift-DR");
    idcode_first_edges(env.jtag[0], "RESET TRST");
    quiet();
    bank.probe = -1;
    ppr_log::check(responses(0) == count + 5, $sformatf(
                   "RESET TRST: %0d of 5 responses around the reset", responses(0) - count));

    // Channel 0 shifts 500 times before the reset, and the TAP is reset
    // only after the last of them
    ppr_log::check(bank.probe_times.size() == 300 + 200 + 30 + 21, $sformatf(
                   "RESET TRST: %0d shifts on channel 0, expected 551", bank.probe_times.size()));
    if (bank.probe_times.size() > 500 && t_reset >= 0.0)
      ppr_log::check(bank.probe_times[499] < t_reset, $sformatf(
                     "RESET TRST: the TAP was reset at %0t, before the last shift of an earlier SCAN at %0t",
                     t_reset,
                     bank.probe_times[499]
                     ));
    ppr_log::check(model(0).trst_packets == 1, "the model did not act on the RESET TRST");
    check_after("after RESET TRST");
  endtask

  virtual task body();
    enumerate();
    target(0);
    send(chsel(0, 1, '{16'hFFFF}));
    send(chsel(0, 2, '{16'h0F0F}));
    quiet();
    if (name == "trst_packet_bonded") trst_packet();
    else trst_pin();
    ppr_log::check(model(0).holds == 0, "error hold around the TAP reset");
  endtask
endclass

// -----------------------------------------------------------------------------
// RAW in x4: a RESET TRST inside the pattern is looped, trst_n ends the loop
// -----------------------------------------------------------------------------
class ppr_test_raw_trst_mid extends ppr_test_raw_loop;
  localparam bit [31:0] GROUP_SET = 32'h5A5A_0F0F;

  function new(string name);
    super.new(name);
    ending     = RAW_END_TRST;
    link_lanes = 4;
    min_checks = 100;
  endfunction

  function void sent_now(ref int unsigned sizes[NUM_LANES]);
    foreach (sizes[l]) sizes[l] = env.ate.raw_sent[l].size();
  endfunction

  function bit is_flow_word(bit [65:0] raw);
    return is_link(raw, BT_XON) || is_link(raw, BT_XOFF);
  endfunction

  task check_group(bit [31:0] expected, string what);
    logic [1567:0] value;
    env.jtag[dev].read_reg(IR_GROUP, 32, value);
    ppr_log::check(value[31:0] == expected, $sformatf(
                   "GROUP reads %08h %s, expected %08h", value[31:0], what, expected));
  endtask

  // The pin TAP shifts GROUP into itself, a whole number of times, while the
  // RESET packet goes round the loop
  task shift_through(ref int unsigned past[NUM_LANES]);
    ppr_tb_jtag  jtag = env.jtag[dev];
    ppr_link_rx  mon = env.mons[dev+1];
    int unsigned errors = jtag.tdo_en_errors;
    int unsigned bits;
    bit          tdo;
    bit          looped;
    while (!looped && bits < 4000) begin
      jtag.clock(1'b0, 1'b0, tdo, 1'b1);
      bits++;
      looped = 1'b1;
      for (int l = 0; l < lanes(); l++) if (mon.raw_blocks[l].size() < past[l] + 40) looped = 1'b0;
    end
    ppr_log::check(looped, "the RESET packet never came back round the loop");
    while (bits % 32 != 31) begin
      jtag.clock(1'b0, 1'b0, tdo, 1'b1);
      bits++;
    end
    jtag.clock(1'b1, 1'b0, tdo, 1'b1);
    jtag.clock_tms(1'b1);
    jtag.clock_tms(1'b0);
    ppr_log::check(jtag.tdo_en_errors == errors,
                   "a RESET TRST in the raw pattern reset the pin TAP");
  endtask

  // trst_n lands while the ATE still sends the pattern. Blocks sent well
  // before it must have looped, and none sent after it may loop.
  task mid_pattern();
    ppr_tb_jtag  jtag = env.jtag[dev];
    ppr_link_rx  mon = env.mons[dev+1];
    int unsigned past                             [NUM_LANES];
    int unsigned early                            [NUM_LANES];
    int unsigned late                             [NUM_LANES];
    int unsigned packets = env.ate.packets_sent;
    int unsigned settle = FORWARD_LATENCY_MAX + 4;

    jtag.select(IR_GROUP);
    jtag.clock_tms(1'b1);
    jtag.clock_tms(1'b0);
    jtag.clock_tms(1'b0);
    env.ate.raw_start();
    env.ate.send_raw(60);
    send(reset_pkt(RESET_TYPE_TRST));
    env.ate.send_raw(2000);
    for (int i = 0; i < 4000 && (env.ate.packets_sent == packets || env.ate.in_packet); i++)
      @(posedge vif.ate_clk);
    sent_now(past);
    shift_through(past);
    check_group(GROUP_SET, "after a RESET TRST went round the loop");
    ppr_log::check(env.ate.busy(), "the pattern ended before trst_n");

    for (int l = 0; l < lanes(); l++)
      if (env.lanes[0][l].latency_ticks() > settle - FORWARD_LATENCY_MAX - 4)
        settle = env.lanes[0][l].latency_ticks() + FORWARD_LATENCY_MAX + 4;
    sent_now(early);
    env.wait_cycles(settle);
    sent_now(late);
    env.models[dev].raw_tap_reset();
    jtag.trst(5 * TCK_PERIOD_PS);
    idcode_first_edges(jtag, "trst_n in RAW");
    check_group(32'h0, "after trst_n in RAW mode");
    env.wait_cycles(env.path_cycles());
    mon.raw_end_all();
    while (env.ate.busy()) @(posedge vif.ate_clk);
    env.wait_cycles(300);

    // Each lane looped a prefix of what it was sent, then only flow words
    for (int l = 0; l < lanes(); l++) begin
      int unsigned looped = 0;
      while (looped < mon.raw_blocks[l].size() && looped < env.ate.raw_sent[l].size()
             && mon.raw_blocks[l][looped] == env.ate.raw_sent[l][looped])
      looped++;
      for (int k = looped; k < mon.raw_blocks[l].size(); k++)
      ppr_log::check(is_flow_word(mon.raw_blocks[l][k]), $sformatf(
                     "lane %0d: block %0d from the loop is %017h, not the block sent",
                     l,
                     k,
                     mon.raw_blocks[l][k]
                     ));
      ppr_log::check(
          looped >= early[l] && looped <= late[l], $sformatf(
          "lane %0d: %0d blocks looped, expected %0d to %0d", l, looped, early[l], late[l]));
      ppr_log::note($sformatf(
                    "lane %0d: %0d blocks looped before trst_n, %0d to %0d allowed, %0d sent",
                    l,
                    looped,
                    early[l],
                    late[l],
                    env.ate.raw_sent[l].size()
                    ));
      trst_sent[l] = looped;
    end
    check_extra(env.ate.raw_sent, mon.raw_extra);
  endtask

  virtual task body();
    dev = 0;
    if (env.ndev > 1) begin
      ppr_log::error("raw_trst_mid runs on one device");
      return;
    end
    enumerate();
    target(dev);
    send(chsel(dev, 1, '{16'h00FF, 16'h0F0F}));
    send(scan(dev, 1, 4'b0111, 20));
    env.jtag[dev].write_reg(IR_GROUP, 32, GROUP_SET);
    env.models[dev].pin_write(IR_GROUP, GROUP_SET);
    quiet();
    read_status(dev, status_before);

    enter_loop();
    mid_pattern();
    leave_loop();
    after_loop();
    check_group(32'h0, "after RAW mode");
    begin
      logic [1567:0] value;
      env.jtag[dev].read_reg(IR_LINK, 16, value);
      ppr_log::check(value[15:0] == LANES_X4, $sformatf("LINK reads %04h after trst_n", value[15:0]
                     ));
    end
  endtask
endclass
