// =============================================================================
// ppr_test_directed.svh : end-to-end, interleave, CRC and TARGET tests
// =============================================================================

// -----------------------------------------------------------------------------
// Enumeration, TARGET, CH-SELECT and SCAN on every device of the ring
// -----------------------------------------------------------------------------
class ppr_test_one_lane_e2e extends ppr_test;
  function new(string name);
    super.new(name);
    want_ring  = 1'b1;
    min_checks = 150;
  endfunction

  virtual task body();
    int order[$];
    order = env.ndev > 1 ? '{1, 2, 0} : '{0};

    enumerate();
    // A CONFIG that every device passes on
    send(config_pkt(16'h00A5));
    quiet();

    foreach (order[k]) begin
      int dev = order[k];
      int unsigned base_count;
      target(dev);
      base_count = responses(dev);
      send(reset_pkt(RESET_TYPE_TMS));
      send(chsel(dev, 1, '{16'h0009}));
      send(chsel(dev, 2, '{16'h8001, 16'h0F00}));
      quiet();
      send(scan(dev, 1, 4'b0010, 21));
      send(scan(dev, 1, 4'b0011, 33));
      send(scan(dev, 2, 4'b0110, 7));
      send(scan(dev, SCAN_ID_ALL, 4'b0111, 12));
      quiet();
      ppr_log::check(responses(dev) == base_count + 7, $sformatf(
                     "D%0d returned %0d of 7 responses", dev, responses(dev) - base_count));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// The draft's interleave examples at interleave 1 and round size N
// -----------------------------------------------------------------------------
class ppr_test_interleave_examples extends ppr_test;
  function new(string name);
    super.new(name);
    min_checks = 150;
  endfunction

  virtual function void setup_chains();
    super.setup_chains();
    env.banks[0].chains[0].resize(32);
    env.banks[0].chains[3].resize(33);
    env.banks[0].chains[0].randomize_cells();
    env.banks[0].chains[3].randomize_cells();
    env.models[0].sync_chains(env.banks[0]);
  endfunction

  virtual task body();
    ppr_pkt_scan four;
    ppr_pkt_scan long_first;
    ppr_pkt_scan long_last;
    ppr_scan_sb  sb = env.sbs[0];

    sb.log_shifts = 1'b1;
    enumerate();
    target(0);

    // Channel select 0b1111, data size 4, cycle count 3
    send(chsel(0, 1, '{16'h000F}));
    four = scan(0, 1, 4'b0111, 3);
    four.cols[3] &= 32'h0000_0FFF;
    send(four);

    // CH0 of 32 bits and CH3 of 33 bits: 32 shifts of both, then CH3 alone
    send(chsel(0, 1, '{16'h0009}));
    long_first = scan(0, 1, 4'b0110, 32);
    send(long_first);
    send(chsel(0, 1, '{16'h0008}));
    long_last = scan(0, 1, 4'b0011, 1);
    long_last.cols[3] &= 32'h0000_0001;
    send(long_last);
    quiet();

    // Bit positions worked out by hand from the examples
    for (int j = 0; j < 4; j++) begin
      ppr_log::check(sb.shift_log[j].size() >= 3, $sformatf("channel %0d: fewer than 3 shifts", j));
      for (int k = 0; k < 3 && k < sb.shift_log[j].size(); k++)
      ppr_log::check(sb.shift_log[j][k] == four.get_bit(4 * k + j), $sformatf(
                     "0b1111 example: channel %0d shift %0d is not payload bit %0d", j, k, 4 * k + j
                     ));
    end
    ppr_log::check(
        sb.shift_log[0].size() == 3 + 32 && sb.shift_log[3].size() == 3 + 33, $sformatf(
        "CH0/CH3 example: %0d and %0d shifts", sb.shift_log[0].size(), sb.shift_log[3].size()));
    if (sb.shift_log[0].size() == 35 && sb.shift_log[3].size() == 36) begin
      for (int k = 0; k < 32; k++) begin
        ppr_log::check(sb.shift_log[0][3+k] == long_first.get_bit(2 * k), $sformatf(
                       "CH0 shift %0d is not payload bit %0d", k, 2 * k));
        ppr_log::check(sb.shift_log[3][3+k] == long_first.get_bit(2 * k + 1), $sformatf(
                       "CH3 shift %0d is not payload bit %0d", k, 2 * k + 1));
        ppr_log::check(env.banks[0].chains[0].get(31 - k) == long_first.get_bit(2 * k), $sformatf(
                       "CH0 cell %0d does not hold payload bit %0d", 31 - k, 2 * k));
      end
      ppr_log::check(sb.shift_log[3][35] == long_last.get_bit(0),
                     "CH3 last bit is not the low bit");
      ppr_log::check(env.banks[0].chains[3].get(0) == long_last.get_bit(0),
                     "CH3 cell 0 does not hold the second SCAN's bit");
      ppr_log::check(env.banks[0].shadow[3].same(env.banks[0].chains[3]),
                     "CH3 update did not latch all 33 bits");
    end
    ppr_log::check(env.models[0].scans_executed == 3 && env.models[0].holds == 0,
                   "interleave examples did not all execute");
    ppr_log::note(
        "0b0111 example with data size 4 needs round size 4 in the SCAN register, not run");
  endtask
endclass

// -----------------------------------------------------------------------------
// CRC error in the last payload frame, error hold and CLEAR
// -----------------------------------------------------------------------------
class ppr_test_crc_last_frame extends ppr_test;
  function new(string name);
    super.new(name);
    min_checks = 60;
  endfunction

  task one_case(int dev, bit use_e_column);
    ppr_pkt_scan bad;
    ppr_tx_item  item;
    longint      shifts;
    longint      captures;
    longint      updates;
    int unsigned holds = env.models[dev].holds;
    int unsigned words = env.mons[dev+1].error_words;
    int unsigned base_count;
    ppr_scan_sb  sb = env.sbs[dev];

    send(chsel(dev, 1, '{16'hFFFF}));
    quiet();
    shifts = sb.shifts_checked;
    captures = sb.captures_checked;
    updates = sb.updates_checked;
    base_count = responses(dev);

    // 1,024-frame SCAN with C, S and U, damaged in its last payload column
    bad = scan(dev, 1, 4'b0111, 2048);
    if (use_e_column) begin
      env.ate.send(bad, 0, bad.cols.size() - 1);
    end else begin
      send_flipped(bad, bad.cols.size() - 1, 32'h1 << $urandom_range(31));
    end

    // Held: both are discarded
    send(scan(dev, 1, 4'b0111, 4));
    send(chsel(dev, 1, '{16'h00FF}, 1'b0));
    quiet();
    ppr_log::check(
        sb.shifts_checked == shifts && sb.captures_checked == captures
                   && sb.updates_checked == updates,
        "a SCAN failed by its last frame, or one in error hold, reached the chains");
    ppr_log::check(env.models[dev].holds == holds + 1, "the model did not enter error hold");
    ppr_log::check(
        env.mons[dev+1].error_words == words + 1, $sformatf(
        "D%0d sent %0d ERROR words on entering error hold", dev, env.mons[dev+1].error_words - words
        ));
    ppr_log::check(responses(dev) == base_count, "a response left in error hold");

    // CLEAR ends the hold
    env.ate.send_link(LINK_CLEAR);
    send(scan(dev, 1, 4'b0111, 6));
    quiet();
    ppr_log::check(responses(dev) == base_count + 1, "no SCANR after CLEAR");
    ppr_log::check(sb.captures_checked > captures && sb.updates_checked > updates,
                   "no capture and update after CLEAR");
  endtask

  virtual task body();
    int dev;
    enumerate();
    dev = env.ndev > 1 ? 1 : 0;
    target(dev);
    one_case(dev, 1'b0);
    one_case(dev, 1'b1);
  endtask
endclass

// -----------------------------------------------------------------------------
// TARGET ending in the word in which the next packet starts
// -----------------------------------------------------------------------------
class ppr_test_target_one_word extends ppr_test;
  function new(string name);
    super.new(name);
    want_ring  = 1'b1;
    min_checks = 60;
  endfunction

  virtual task body();
    int dev_a = 0;
    int dev_b = env.ndev > 1 ? 1 : 0;
    bit [15:0] id_b = 16'd2;

    enumerate();
    target(dev_a);
    send(chsel(dev_a, 1, '{16'h0003}));
    if (env.ndev > 1) begin
      target(dev_b);
      send(chsel(dev_b, 1, '{16'h0005}));
    end
    quiet();

    // Every start column, so that one pair shares a word whatever the word phase
    for (int column = 0; column < WORD_COLS; column++) begin
      int unsigned a_before;
      int unsigned b_before;
      target(dev_a);
      a_before = responses(dev_a);
      b_before = env.ndev > 1 ? responses(dev_b) : 0;

      send_at(target_pkt(id_b), column);
      send(scan(dev_b, 1, 4'b0010, 5 + column));
      quiet();
      if (env.ndev > 1)
        ppr_log::check(responses(dev_b) == b_before + 2, $sformatf(
                       "column %0d: D%0d did not act on the packet after its TARGET", column, dev_b
                       ));
      ppr_log::check(responses(dev_a) == a_before, $sformatf(
                     "column %0d: D%0d acted after being deselected", column, dev_a));

      send_at(target_pkt(dev_a + 1), column);
      send(scan(dev_a, 1, 4'b0011, 3 + column));
      quiet();
      ppr_log::check(responses(dev_a) == a_before + 2, $sformatf(
                     "column %0d: D%0d did not act on the packet after its TARGET", column, dev_a));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Back-to-back short records behind a stalled engine
// -----------------------------------------------------------------------------
class ppr_test_back_to_back extends ppr_test;
  function new(string name);
    super.new(name);
    min_checks = 400;
  endfunction

  virtual task body();
    int unsigned base_count;
    enumerate();
    target(0);
    send(chsel(0, 1, '{16'h0001}));
    quiet();
    base_count = responses(0);
    env.levels[0].start();

    // One channel for 1,200 shifts keeps the executor busy
    send(scan(0, 1, 4'b0010, 1200));
    for (int g = 1; g <= NUM_GROUPS; g++)
      send(chsel(0, g, '{g == 1 ? 16'hFFFF : 16'($urandom() | 1)}));
    repeat (40) send(reset_pkt(RESET_TYPE_TMS));
    repeat (150) send(scan(0, 1, 4'b0010, 12));
    send(scan(0, SCAN_ID_ALL, 4'b0111, 3));
    quiet(1000000);
    env.levels[0].enabled = 1'b0;

    ppr_log::measure("rx_level_peak_d0", env.levels[0].peak_anchor, "words");
    ppr_log::measure("xoff_count_d0", real'(env.levels[0].xoffs), "events");
    ppr_log::check(responses(0) == base_count + 1 + 32 + 40 + 150 + 1, $sformatf(
                   "%0d of %0d responses", responses(0) - base_count, 224));
    ppr_log::check(env.models[0].holds == 0, "error hold without an error");
  endtask
endclass

// -----------------------------------------------------------------------------
// An ATE that breaks the TARGET rule
// -----------------------------------------------------------------------------
class ppr_test_target_rule_broken extends ppr_test;
  function new(string name);
    super.new(name);
    want_ring  = 1'b1;
    min_checks = 100;
  endfunction

  virtual task body();
    bit          [15:0] entries                      [$] = '{16'hFFFF, 16'hFFFF};
    int unsigned        count_a;
    int unsigned        count_b;
    int                 dev_b = env.ndev > 1 ? 1 : 0;

    enumerate();
    if (env.ndev > 1) begin
      target(dev_b);
      send(chsel(dev_b, 1, entries));
    end
    target(0);
    send(chsel(0, 1, entries));
    quiet();
    count_a = responses(0);
    count_b = responses(dev_b);

    // Outstanding SCANRs when the next TARGET goes out
    for (int i = 0; i < 4; i++) send(scan(0, SCAN_ID_ALL, 4'b0111, 64));
    send(target_pkt(dev_b + 1));
    for (int i = 0; i < 4; i++) send(scan(dev_b, SCAN_ID_ALL, 4'b0010, 64));
    quiet(1000000);
    if (env.ndev > 1) begin
      ppr_log::check(responses(0) == count_a + 4, "responses of the deselected device lost");
      ppr_log::check(responses(dev_b) == count_b + 5, "responses of the new target lost");
    end else begin
      ppr_log::check(responses(0) == count_a + 4, "responses lost after deselection");
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Capture with its functional clock stopped, then with func_rst_n held
// -----------------------------------------------------------------------------
class ppr_test_capture_timeout extends ppr_test;
  function new(string name);
    super.new(name);
    free_tile_clocks = 1'b1;
    min_checks = 80;
  endfunction

  task starved(bit by_reset);
    int unsigned base_count = responses(0);
    int unsigned holds = env.models[0].holds;
    if (by_reset) vif.func_rst_n[0] = 1'b0;
    else vif.func_stop[0] = 1'b1;
    env.models[0].capture_timeouts++;
    send(scan(0, 1, 4'b0111, 20));
    // The model is quiet at once, so the clock must stay stopped through the
    // 1,024 scan cycles (D = 2) of the timeout
    repeat (3 * 1024) @(posedge vif.ate_clk);
    quiet();
    ppr_log::check(responses(0) == base_count + (CFG_BUILD.has_capture ? 0 : 1),
                   "a SCAN whose capture timed out returned a response");
    if (CFG_BUILD.has_capture)
      ppr_log::check(env.models[0].holds == holds + 1, "no error hold after the capture timeout");
    vif.func_rst_n[0] = 1'b1;
    vif.func_stop[0]  = 1'b0;
    env.ate.send_link(LINK_CLEAR);
    env.models[0].capture_timeouts = 0;
    send(scan(0, 1, 4'b0111, 20));
    quiet();
    ppr_log::check(responses(0) == base_count + (CFG_BUILD.has_capture ? 1 : 2),
                   "no SCANR for the capture after the timeout");
  endtask

  virtual task body();
    enumerate();
    target(0);
    send(chsel(0, 1, '{16'h00FF}));
    quiet();
    starved(1'b0);
    starved(1'b1);
  endtask
endclass
