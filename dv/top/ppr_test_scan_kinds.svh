// =============================================================================
// ppr_test_scan_kinds.svh : every SCAN flag set, group 32 and cut packets
// =============================================================================

// -----------------------------------------------------------------------------
// Every ICSU combination to the bridge
// -----------------------------------------------------------------------------
// Every IR the bridge loads is IDCODE or BYPASS, so no Update-DR writes a
// register. The model follows the moves and checks each SCANR.
class ppr_test_bridge_moves extends ppr_test_tap_base;
  function new(string name);
    super.new(name);
  endfunction

  // One SCAN, then its SCANR against the model
  task move(bit use_ir, bit [2:0] csu, int unsigned cycles = 0, jtag_data_t tdi = '0);
    int unsigned count = responses(0);
    send(bridge_scan(0, use_ir, csu, csu[1] ? cycles : 0, tdi));
    quiet();
    ppr_log::check(responses(0) == count + 1, $sformatf(
                   "no SCANR for the bridge SCAN with ICSU %b", {use_ir, csu}));
  endtask

  virtual task body();
    enumerate();
    target(0);
    bridge_enable(0);

    // No move at all
    move(1'b0, 3'b000);
    move(1'b1, 3'b000);

    // IR parked in Pause-IR, then IDCODE shifted in over two SCANs
    move(1'b1, 3'b100);
    move(1'b1, 3'b010, 2, jtag_data_t'(IR_IDCODE));
    move(1'b1, 3'b011, 2, jtag_data_t'(IR_IDCODE >> 2));

    // Capture and update alone load the captured 0001, which is IDCODE
    move(1'b1, 3'b101);

    // BYPASS parked, then updated by a SCAN with U alone
    move(1'b1, 3'b110, IR_BITS, jtag_data_t'(IR_BYPASS));
    move(1'b1, 3'b001);

    // BYPASS register through every DR move
    move(1'b0, 3'b100);
    move(1'b0, 3'b001);
    move(1'b0, 3'b101);
    move(1'b0, 3'b110, 3, jtag_data_t'($urandom()));
    move(1'b0, 3'b011, 2, jtag_data_t'($urandom()));
    move(1'b0, 3'b010, 5, jtag_data_t'($urandom()));
    move(1'b0, 3'b111, 4, jtag_data_t'($urandom()));

    // IDCODE again, read through the bridge
    move(1'b1, 3'b111, IR_BITS, jtag_data_t'(IR_IDCODE));
    bridge_check(0, IR_IDCODE);
    ppr_log::check(model(0).bridge_scans == 18, $sformatf(
                   "the model executed %0d of 18 bridge SCANs", model(0).bridge_scans));
    ppr_log::check(model(0).holds == 0, "error hold during the bridge moves");
  endtask
endclass

// -----------------------------------------------------------------------------
// Tile SCANs without S, group 32, a FRAMES mismatch, a packet cut by CLEAR
// and a clean expected-and-mask compare
// -----------------------------------------------------------------------------
class ppr_test_scan_kinds extends ppr_test_bcast_compare;
  function new(string name);
    super.new(name);
    min_checks = 100;
  endfunction

  task expect_responses(int unsigned count, int unsigned added, string what);
    ppr_log::check(responses(0) == count + added, $sformatf(
                   "%s: %0d of %0d responses", what, responses(0) - count, added));
  endtask

  virtual task body();
    bit          [15:0] entries         [$];
    int unsigned        count;
    int unsigned        words;
    int unsigned        holds;
    int unsigned        clears;
    longint             shifts;
    ppr_scan_sb         sb = env.sbs[0];

    enumerate();
    target(0);

    // A clean broadcast in expected-and-mask compare flags nothing. It comes
    // first, while the chains of the broadcast tiles are still the same.
    if (CFG_BUILD.has_compare) begin
      count = responses(0);
      send(chsel(0, GROUP_BCAST, '{ENTRY}));
      quiet();
      pin_write(0, IR_GROUP, TILES);
      write_compare(0, 2'd2);
      send(bcast_scan(4'b0111, 20, 2'd2));
      send(bcast_scan(4'b0010, 9, 2'd2, 1'b0));
      quiet();
      ppr_log::check(model(0).cmp_fail == '0, "the model flagged a clean SCAN");
      check_compare("mode 2, clean SCANs");
      expect_responses(count, 3, "clean broadcast");
    end

    // Every group in one CH-SELECT, every fourth entry empty
    for (int g = 1; g <= NUM_GROUPS; g++)
      entries.push_back(g % 4 == 2 ? 16'h0000 : 16'($urandom()) | 16'h0001);
    send(chsel(0, 1, entries));
    send(chsel(0, 32, '{16'h8421}));
    quiet();

    // Group 32 with each combination of C and U, with and without S
    count = responses(0);
    for (int icsu = 0; icsu < 8; icsu++) send(scan(0, 32, 4'(icsu), 9 + icsu));
    send(scan(0, SCAN_ID_ALL, 4'b0111, 5));
    send(scan(0, SCAN_ID_ALL, 4'b0000, 0));
    quiet();
    expect_responses(count, 10, "group 32 and every group");

    // FRAMES one above the layout passes ingress and fails at execution
    count = responses(0);
    words = env.mons[1].error_words;
    holds = model(0).holds;
    send(scan(0, 32, 4'b0010, 40, 1));
    send(scan(0, 32, 4'b0111, 8));
    quiet();
    ppr_log::check(model(0).holds == holds + 1, "the model did not hold on a FRAMES mismatch");
    ppr_log::check(env.mons[1].error_words == words + 1, $sformatf(
                   "%0d ERROR words for one FRAMES mismatch", env.mons[1].error_words - words));
    expect_responses(count, 0, "error hold after a FRAMES mismatch");
    env.ate.send_link(LINK_CLEAR);
    send(scan(0, 32, 4'b0111, 8));
    quiet();
    expect_responses(count, 1, "after CLEAR");

    // CLEAR in the middle of a long SCAN drops it without error hold, and the
    // rest of the packet is never sent
    count  = responses(0);
    words  = env.mons[1].error_words;
    holds  = model(0).holds;
    clears = env.mons[0].clears;
    shifts = sb.shifts_checked;
    send(scan(0, 32, 4'b0111, 1500));
    while (!env.ate.in_packet) @(posedge vif.ate_clk);
    env.wait_cycles(20);
    ppr_log::check(env.ate.in_packet, "the long SCAN ended before CLEAR");
    env.ate.abort_packet();
    env.ate.inject_link(LINK_CLEAR);
    quiet();
    ppr_log::check(env.mons[0].clears == clears + 1, "CLEAR did not reach the device");
    ppr_log::check(model(0).holds == holds && env.mons[1].error_words == words,
                   "a packet cut by CLEAR caused error hold");
    ppr_log::check(sb.shifts_checked == shifts, "a packet cut by CLEAR reached the chains");
    expect_responses(count, 0, "packet cut by CLEAR");
    send(scan(0, 32, 4'b0111, 12));
    quiet();
    expect_responses(count, 1, "after the cut packet");

  endtask
endclass
