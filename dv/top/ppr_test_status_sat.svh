// =============================================================================
// ppr_test_status_sat.svh : ALIGN_LOSSES and OVERFLOWS driven past 255
// =============================================================================

// -----------------------------------------------------------------------------
// Each counter is read exactly below 255, then after more than 255 events
// -----------------------------------------------------------------------------
class ppr_test_status_saturation extends ppr_test_status_counters;
  localparam int unsigned RELOCK_CYCLES = 256;
  localparam int unsigned BATCH = 40;

  function new(string name);
    super.new(name);
    min_checks = 30;
    max_cycles = 4_000_000;
  endfunction

  // ---------------------------------------------------------------------------
  // ALIGN_LOSSES: lane 0 in reset for a few cycles, then relocked on IDLE
  // ---------------------------------------------------------------------------
  task quick_loss();
    realtime t_assert = $realtime;
    vif.lane_rst_n[0] = 1'b0;
    env.mons[0].lose_lock();
    env.wait_cycles(4);
    @(posedge vif.ate_clk);
    #0.7ns;
    vif.lane_rst_n[0] = 1'b1;
    align_losses++;
    hold = 1'b1;
    env.models[0].error_word_allowance += 1;
    env.wait_cycles(RELOCK_CYCLES);
    model(0).lane_lost(t_assert, $realtime);
  endtask

  task align_losses_past_255();
    int unsigned base_count;
    check_status("after reset");
    repeat (100) quick_loss();
    check_status("after 100 losses of alignment");
    repeat (170) quick_loss();
    check_status("after 270 losses of alignment");
    clear();
    base_count = responses(0);
    send(reset_pkt(RESET_TYPE_TMS));
    quiet();
    ppr_log::check(responses(0) == base_count + 1, "no RESETR after 270 losses of alignment");
  endtask

  // ---------------------------------------------------------------------------
  // OVERFLOWS: the device holds its responses behind an XOFF that the ATE
  // itself ignores, so nothing drains and every further record overflows
  // ---------------------------------------------------------------------------
  task wait_sent();
    while (env.ate.busy()) @(posedge vif.ate_clk);
    env.wait_cycles(env.path_cycles() + 100);
  endtask

  task overflows(output int unsigned count, output bit xoff);
    bit [63:0] status;
    read_status(0, status);
    count = status[47:40];
    xoff  = status[50];
  endtask

  // Until the device has sent no packet for a while
  task wait_silent(int unsigned cycles);
    int unsigned     still;
    longint unsigned last = env.mons[1].packets;
    for (int i = 0; i < 200000 && still < cycles; i++) begin
      @(posedge vif.ate_clk);
      if (env.mons[1].packets != last) begin
        last  = env.mons[1].packets;
        still = 0;
      end else begin
        still++;
      end
    end
  endtask

  function ppr_pkt_scan wide_scan(int unsigned cycles);
    return ppr_pkt_scan::make(1, 4'b0010, cycles, model(0).frames_for(1, 1'b1, cycles));
  endfunction

  task overflows_past_255();
    bit          [15:0] same_tables[$];
    int unsigned        prior;
    int unsigned        counted;
    int unsigned        last;
    bit                 xoff;

    // One channel and a round of 4,096 bits, so a 1,024-frame SCAN shifts 8
    // times once it runs
    pin_write(0, IR_SCAN, {13'd0, 13'd4096, 2'd0, 4'd2});
    send(chsel(0, 1, '{16'h0001}));
    quiet();
    same_tables.push_back(16'h0001);
    repeat (NUM_GROUPS - 1) same_tables.push_back(16'h0000);

    env.ate.obey_xoff = 1'b0;
    env.ate.inject_link(LINK_XOFF);
    model(0).ignore_begin();
    repeat (24) send(wide_scan(8));
    wait_sent();
    overflows(prior, xoff);
    ppr_log::check(prior >= 1 && xoff, $sformatf(
                   "RX buffer not full after 24 SCANs: OVERFLOWS %0d, XOFF %b", prior, xoff));

    // Less than a 1,026-column record is free. Smaller records fill what is
    // left until not even a 2-column record fits.
    repeat (8) send(wide_scan(1));
    repeat (8) send(chsel(0, 1, same_tables));
    repeat (9) send(chsel(0, 1, '{16'h0001}));
    wait_sent();
    overflows(prior, xoff);
    ppr_log::check(prior < 255 - BATCH, $sformatf(
                   "OVERFLOWS already %0d before the counted batch", prior));

    // Every record of the batch overflows and counts once
    repeat (BATCH) send(chsel(0, 1, '{16'h0001}));
    wait_sent();
    overflows(counted, xoff);
    ppr_log::check(
        counted == prior + BATCH, $sformatf(
        "OVERFLOWS went from %0d to %0d for %0d overflowing records", prior, counted, BATCH));

    // Past 255 the counter stays at 255, where a wrap would read lower
    repeat (300) send(chsel(0, 1, '{16'h0001}));
    wait_sent();
    overflows(last, xoff);
    ppr_log::note(
        $sformatf(
        "OVERFLOWS %0d before the batch, %0d after it, %0d at the end", prior, counted, last));
    ppr_log::check(last == 255, $sformatf(
                   "OVERFLOWS reads %0d after %0d more overflowing records, expected 255", last, 300
                   ));

    // XON, CLEAR and the reset layout, then the device answers again
    env.ate.inject_link(LINK_XON);
    wait_silent(3000);
    env.ate.send_link(LINK_CLEAR);
    wait_silent(1000);
    model(0).ignore_end(env.banks[0]);
    env.models[0].error_word_allowance += 1;
    env.ate.obey_xoff = 1'b1;
    pin_write(0, IR_SCAN, 32'h0000_0002);
    quiet();
    prior = responses(0);
    send(scan(0, 1, 4'b0111, 8));
    quiet();
    ppr_log::check(responses(0) == prior + 1, "no SCANR after the overflows and CLEAR");
    overflows(last, xoff);
    ppr_log::check(last == 255 && !xoff, $sformatf(
                   "after CLEAR: OVERFLOWS %0d and XOFF %b, expected 255 and 0", last, xoff));
  endtask

  virtual task body();
    env.noisy_links[0] = 1'b1;
    code_base = env.mons[0].code_errors;
    if (name == "status_overflow_saturation") overflows_past_255();
    else align_losses_past_255();
  endtask
endclass
