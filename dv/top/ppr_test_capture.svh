// =============================================================================
// ppr_test_capture.svh : capture trains, timeouts and broadcast compare
// =============================================================================

class ppr_test_capture_base extends ppr_test_tap_base;
  function new(string name);
    super.new(name);
    min_checks = 60;
  endfunction

  function ppr_tile_clocks tiles(int dev = 0);
    return env.tile_clocks[dev];
  endfunction

  // Every channel of the given groups selected, through one CH-SELECT
  function void select_groups(int dev, int first, int count, bit [15:0] entry = 16'hFFFF);
    bit [15:0] entries[$];
    repeat (count) entries.push_back(entry);
    send(chsel(dev, first, entries));
  endfunction

  // CAPTURE through the pin, once the engine is idle
  task set_capture(int dev, int unsigned pulses, int unsigned spacing, int unsigned timeout = 1024,
                   int unsigned se_settle = 2);
    quiet();
    pin_write(dev, IR_CAPTURE, {8'h00, 12'(timeout), 4'(se_settle), 6'(spacing), 2'(pulses - 1)});
    env.jtag[dev].idle(8);
  endtask

  task write_compare(int dev, bit [1:0] mode);
    quiet();
    pin_write(dev, IR_COMPARE, mode);
    env.jtag[dev].idle(8);
  endtask

  task check_timeout_status(int dev, int unsigned tile, string what);
    bit [63:0] status;
    read_status(dev, status);
    ppr_log::check(status[51] === 1'b1, $sformatf("%s: STATUS CAPTURE_TIMEOUT not set", what));
    ppr_log::check(status[56:52] == tile, $sformatf(
                   "%s: STATUS TIMEOUT_TILE %0d, expected %0d", what, status[56:52], tile));
  endtask

  // A timeout ends with the ERROR word, which can come long after the link is quiet
  task wait_error_word(int dev, int unsigned words, int unsigned timeout = 20000);
    for (int i = 0; i < timeout && env.mons[dev+1].error_words == words; i++)
      @(posedge vif.ate_clk);
  endtask

  task wait_captures(int dev, longint count, int unsigned timeout = 20000);
    longint start = env.banks[dev].captures;
    for (int i = 0; i < timeout && env.banks[dev].captures < start + count; i++)
      @(posedge vif.ate_clk);
  endtask

  // A capture that times out leaves error hold; CLEAR ends it
  task clear_hold();
    env.ate.send_link(LINK_CLEAR);
    quiet();
  endtask

  // COMPARE through the pin against the model, field by field. Update-DR of
  // the read writes MODE back, which clears the results, so the read is a
  // write for the model too and is given time to be applied.
  task check_compare(string what, int dev = 0);
    jtag_data_t value;
    bit [1567:0] expected = env.models[dev].compare_value();
    pin_read(dev, IR_COMPARE, value);
    model(dev).pin_write(IR_COMPARE, value[1:0]);
    env.jtag[dev].idle(8);
    ppr_log::check(
        value[31:0] == expected[31:0], $sformatf(
        "%s: COMPARE bits 31:0 read %08h, expected %08h", what, value[31:0], expected[31:0]));
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ppr_log::check(value[32+16*g+:16] == expected[32+16*g+:16], $sformatf(
                     "%s: tile %0d FAIL %04h, expected %04h",
                     what,
                     g + 1,
                     value[32+16*g+:16],
                     expected[32+16*g+:16]
                     ));
      ppr_log::check(value[544+32*g+:32] == expected[544+32*g+:32], $sformatf(
                     "%s: tile %0d FIRST_FAIL %08h, expected %08h",
                     what,
                     g + 1,
                     value[544+32*g+:32],
                     expected[544+32*g+:32]
                     ));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Every train length and spacing, measured on two tiles with unrelated clocks
// -----------------------------------------------------------------------------
class ppr_test_capture_trains extends ppr_test_capture_base;
  localparam int unsigned TILE_A = 2;
  localparam int unsigned TILE_B = 19;

  function new(string name);
    super.new(name);
    free_tile_clocks = 1'b1;
    min_checks = 150;
  endfunction

  task one_setting(int unsigned pulses, int unsigned spacing);
    ppr_tile_clocks clocks = tiles();
    int unsigned    space = spacing == 0 ? 1 : spacing;
    int unsigned    seen;
    real            step_min = 1.0e9;
    real            step_max = 0.0;
    realtime        high_min = 1.0s;

    set_capture(0, pulses, spacing);
    clocks.trains.delete();
    send(scan(0, SCAN_ID_ALL, 4'b0110, 3));
    quiet();

    foreach (clocks.trains[i]) begin
      ppr_capture_train train = clocks.trains[i];
      seen++;
      ppr_log::check(train.pulses() == pulses, $sformatf(
                     "PULSES %0d SPACING %0d: channel %0d gave %0d pulses",
                     pulses - 1,
                     spacing,
                     train.chan,
                     train.pulses()
                     ));
      for (int k = 0; k + 1 < train.pulses(); k++) begin
        if (train.spacing(k) < step_min) step_min = train.spacing(k);
        if (train.spacing(k) > step_max) step_max = train.spacing(k);
      end
      for (int k = 0; k < train.falls.size(); k++)
      if (train.falls[k] - train.rises[k] < high_min) high_min = train.falls[k] - train.rises[k];
    end
    ppr_log::check(seen == slots(0, SCAN_ID_ALL), $sformatf(
                   "PULSES %0d SPACING %0d: trains on %0d of %0d channels",
                   pulses - 1,
                   spacing,
                   seen,
                   slots(
                       0, SCAN_ID_ALL
                   )
                   ));
    if (pulses > 1)
      ppr_log::check(step_min > space - 0.01 && step_max < space + 0.01, $sformatf(
                     "PULSES %0d SPACING %0d: pulses %0.3f to %0.3f periods apart",
                     pulses - 1,
                     spacing,
                     step_min,
                     step_max
                     ));
    ppr_log::measure($sformatf("capture_p%0d_s%0d_spacing", pulses - 1, spacing),
                     pulses > 1 ? step_max : 0.0, "periods");
    ppr_log::measure($sformatf("capture_p%0d_s%0d_high_min", pulses - 1, spacing), high_min / 1ns,
                     "ns");
  endtask

  virtual task body();
    ppr_tile_clocks clocks = tiles();
    int unsigned    spacings[4] = '{1, 2, 17, 63};
    clocks.keep_trains = 1'b1;
    ppr_log::note($sformatf(
                  "functional periods: tile %0d %0d ps, tile %0d %0d ps",
                  TILE_A + 1,
                  clocks.period_ps[TILE_A],
                  TILE_B + 1,
                  clocks.period_ps[TILE_B]
                  ));
    enumerate();
    target(0);
    send(chsel(0, TILE_A + 1, '{16'h0081}));
    send(chsel(0, TILE_B + 1, '{16'h4002}));
    quiet();

    // +EVERY_TRAIN crosses every length with spacings 1, 2, 17 and 63
    if ($test$plusargs("EVERY_TRAIN")) begin
      foreach (spacings[k]) for (int unsigned p = 1; p <= 4; p++) one_setting(p, spacings[k]);
    end else begin
      one_setting(1, 1);
      one_setting(2, 1);
      one_setting(3, 2);
      one_setting(4, 3);
      one_setting(2, 0);
      one_setting(4, 63);
    end
    ppr_log::check(env.models[0].holds == 0, "error hold without an error");
  endtask
endclass

// -----------------------------------------------------------------------------
// Captures on every tile at once, each tile on its own functional clock
// -----------------------------------------------------------------------------
class ppr_test_capture_many_tiles extends ppr_test_capture_base;
  function new(string name);
    super.new(name);
    free_tile_clocks = 1'b1;
    min_checks = 2000;
  endfunction

  virtual task body();
    ppr_tile_clocks clocks = tiles();
    int unsigned    trains;

    clocks.keep_trains = 1'b1;
    enumerate();
    target(0);
    for (int g = 1; g <= NUM_GROUPS; g++) send(chsel(0, g, '{16'($urandom()) | 16'h0001}));
    set_capture(0, 3, 2);

    send(scan(0, SCAN_ID_ALL, 4'b0111, 6));
    send(scan(0, SCAN_ID_ALL, 4'b0101, 0));
    send(scan(0, SCAN_ID_ALL, 4'b0110, 3));
    quiet();

    foreach (clocks.trains[i]) if (clocks.trains[i].pulses() == 3) trains++;
    ppr_log::check(
        trains == 3 * slots(0, SCAN_ID_ALL), $sformatf(
        "%0d three-pulse trains on %0d channels in 3 captures", trains, slots(0, SCAN_ID_ALL)));
    ppr_log::check(env.models[0].holds == 0, "error hold without an error");
  endtask
endclass

// -----------------------------------------------------------------------------
// A tile whose functional clock is stopped never answers the capture
// -----------------------------------------------------------------------------
class ppr_test_capture_stopped_clock extends ppr_test_capture_base;
  localparam int unsigned TILE = 4;

  function new(string name);
    super.new(name);
    free_tile_clocks = 1'b1;
    min_checks = 80;
  endfunction

  virtual task body();
    ppr_tile_clocks clocks = tiles();
    int unsigned    base_count;
    int unsigned    holds;
    int unsigned    words;
    longint         shifts;
    longint         updates;
    longint         captures;

    enumerate();
    target(0);
    send(chsel(0, TILE + 1, '{16'h0F0F}));
    set_capture(0, 2, 3, 200);

    clocks.stop(TILE);
    env.models[0].starved[TILE] = 1'b1;
    env.wait_cycles(10);
    base_count = responses(0);
    holds      = env.models[0].holds;
    words      = env.mons[1].error_words;
    shifts     = env.sbs[0].shifts_checked;
    updates    = env.sbs[0].updates_checked;
    captures   = env.banks[0].captures;
    send(scan(0, TILE + 1, 4'b0111, 12));

    // The request may be issued up to SE settle before scan enable falls, and
    // the ERROR word cannot leave before TIMEOUT scan cycles from the request
    wait_error_word(0, words);
    if (env.mons[1].error_words != words) begin
      realtime waited = $realtime - clocks.en_fall[TILE];
      ppr_log::measure("capture_timeout_to_error_word", waited / 1ns, "ns");
      ppr_log::check(
          waited >= (200 - 2) * 2 * CORE_PERIOD, $sformatf(
          "ERROR word %0.1f ns after scan enable fell, TIMEOUT is 200 scan cycles", waited / 1ns));
    end
    quiet();

    ppr_log::check(responses(0) == base_count, "a SCAN whose capture timed out returned SCANR");
    ppr_log::check(env.models[0].holds == holds + 1, "the model saw no capture timeout");
    ppr_log::check(env.mons[1].error_words == words + 1, $sformatf(
                   "%0d ERROR words for the capture timeout", env.mons[1].error_words - words));
    ppr_log::check(env.sbs[0].shifts_checked == shifts && env.sbs[0].updates_checked == updates,
                   "a SCAN whose capture timed out shifted or updated");
    ppr_log::check(env.banks[0].captures == captures, "capture pulses with the clock stopped");
    check_timeout_status(0, TILE, "stopped clock");

    // The clock returns; a late acknowledge must not complete the next capture
    clocks.stop(TILE, 1'b0);
    env.models[0].starved[TILE] = 1'b0;
    clear_hold();
    send(scan(0, TILE + 1, 4'b0111, 12));
    send(scan(0, TILE + 1, 4'b0110, 5));
    quiet();
    ppr_log::check(responses(0) == base_count + 2, "no SCANR for the captures after the timeout");
    check_timeout_status(0, TILE, "sticky after the next capture");
  endtask
endclass

// -----------------------------------------------------------------------------
// func_rst_n of one tile asserted between the pulses of its train
// -----------------------------------------------------------------------------
class ppr_test_capture_func_reset extends ppr_test_capture_base;
  localparam int unsigned TILE = 17;
  localparam int unsigned OTHER = 6;

  function new(string name);
    super.new(name);
    free_tile_clocks = 1'b1;
    min_checks = 60;
  endfunction

  virtual task body();
    ppr_tile_clocks clocks = tiles();
    int unsigned    base_count;
    longint         captures;
    realtime        fall;
    int unsigned    words;

    enumerate();
    target(0);
    send(chsel(0, TILE + 1, '{16'h8001}));
    send(chsel(0, OTHER + 1, '{16'h0010}));
    set_capture(0, 4, 40, 400);

    // The first pulse is allowed, the reset then ends the train
    env.models[0].starved[TILE]        = 1'b1;
    env.models[0].partial_pulses[TILE] = 1;
    clocks.count_waived[TILE]          = 1'b1;
    base_count                         = responses(0);
    captures                           = env.banks[0].captures;
    words                              = env.mons[1].error_words;
    send(scan(0, TILE + 1, 4'b0111, 9));
    wait_captures(0, 2);
    @(negedge vif.tile_clk[0][TILE]);
    clocks.hold_reset(TILE);
    ppr_log::check(env.banks[0].captures == captures + 2, $sformatf(
                   "%0d capture pulses before the tile reset", env.banks[0].captures - captures));
    wait_error_word(0, words);
    quiet();
    ppr_log::check(env.banks[0].captures == captures + 2, "capture pulses after the tile reset");
    ppr_log::check(responses(0) == base_count, "SCANR although the tile was reset mid-train");
    check_timeout_status(0, TILE, "reset mid-train");

    // Another tile captures normally meanwhile, and this one after its reset
    env.models[0].starved[TILE]        = 1'b0;
    env.models[0].partial_pulses[TILE] = 0;
    clocks.count_waived[TILE]          = 1'b0;
    clear_hold();
    send(scan(0, OTHER + 1, 4'b0111, 4));
    quiet();
    clocks.hold_reset(TILE, 1'b0);
    env.wait_cycles(20);
    send(scan(0, TILE + 1, 4'b0111, 9));
    quiet();
    ppr_log::check(responses(0) == base_count + 2, "no SCANR after the tile left reset");

    // A request pending when the reset ends is served with a whole train
    clocks.hold_reset(TILE);
    fall = clocks.en_fall[TILE];
    send(scan(0, TILE + 1, 4'b0111, 9));
    for (int i = 0; i < 20000 && clocks.en_fall[TILE] == fall; i++) @(posedge vif.ate_clk);
    env.wait_cycles(100);
    clocks.hold_reset(TILE, 1'b0);
    quiet();
    ppr_log::check(responses(0) == base_count + 3, "no SCANR for a request pending at the release");
  endtask
endclass

// -----------------------------------------------------------------------------
// Broadcast compare, tile against tile and against expected data under mask
// -----------------------------------------------------------------------------
class ppr_test_bcast_compare extends ppr_test_capture_base;
  localparam bit [15:0] ENTRY = 16'h8431;
  localparam bit [31:0] TILES = 32'h8001_0112;

  int unsigned reference;

  function new(string name);
    super.new(name);
    min_checks = 200;
  endfunction

  // Identical chains in every broadcast tile, so that only faults differ
  virtual function void setup_chains();
    super.setup_chains();
    for (reference = 0; !TILES[reference]; reference++);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!TILES[g] || g == reference) continue;
      for (int c = 0; c < GROUP_CHANS; c++)
      env.banks[0].chains[g*GROUP_CHANS+c].copy_from(env.banks[0].chains[reference*GROUP_CHANS+c]);
    end
    env.models[0].sync_chains(env.banks[0]);
  endfunction

  function int unsigned n();
    return popcount16(ENTRY);
  endfunction

  // Channel of slot j within a tile
  function int unsigned slot_chan(int unsigned j);
    int unsigned count;
    for (int c = 0; c < GROUP_CHANS; c++)
    if (ENTRY[c]) begin
      if (count == j) return c;
      count++;
    end
    return 0;
  endfunction

  function void fault(int unsigned tile, int unsigned chan, int unsigned shift);
    int unsigned c = tile * GROUP_CHANS + chan;
    env.banks[0].inject_fault(c, shift);
    env.models[0].inject_fault(c, shift);
  endfunction

  // Broadcast SCAN at interleave 1 and R = N; mode 2 adds expected and mask
  // sub-rounds, the expected bits predicted from the reference tile's chains
  function ppr_pkt_scan bcast_scan(bit [3:0] icsu, int unsigned cycles, bit [1:0] mode,
                                   bit mask_all = 1'b1);
    int unsigned sub = mode == 2'd2 ? 3 : 1;
    int unsigned r = n();
    ppr_pkt_scan pkt = ppr_pkt_scan::make(
        SCAN_ID_BCAST, icsu, cycles, ceil_div(cycles * sub * r, COL_BITS)
    );
    if (mode != 2'd2) return pkt;
    for (int j = 0; j < r; j++) begin
      ppr_chain copy = new();
      copy.copy_from(env.models[0].chains[reference*GROUP_CHANS+slot_chan(j)]);
      if (icsu[ICSU_C]) repeat (env.models[0].capture_pulses) copy.capture();
      for (int k = 0; k < cycles; k++) begin
        bit stimulus = pkt.get_bit(k * sub * r + j);
        pkt.set_bit(k * sub * r + r + j, copy.scan_out());
        pkt.set_bit(k * sub * r + 2 * r + j, mask_all);
        copy.shift(stimulus);
      end
    end
    return pkt;
  endfunction

  function bit [15:0] fail_bits(int unsigned tile);
    return env.models[0].cmp_fail[tile*GROUP_CHANS+:16];
  endfunction

  virtual task body();
    ppr_pkt_scan pkt;
    int unsigned base_count;

    enumerate();
    target(0);
    send(chsel(0, GROUP_BCAST, '{ENTRY}));
    quiet();
    pin_write(0, IR_GROUP, TILES);
    write_compare(0, 2'd1);
    base_count = responses(0);

    // Tile against tile: faults in three tiles at known shifts
    fault(4, slot_chan(1), 7);
    fault(8, slot_chan(3), 3);
    fault(8, slot_chan(3), 20);
    fault(31, slot_chan(0), 0);
    send(bcast_scan(4'b0111, 24, 2'd1));
    quiet();
    ppr_log::check(fail_bits(4) == 16'h1 << slot_chan(1
                   ) && env.models[0].first_fail[4] == 7 && fail_bits(8) == 16'h1 << slot_chan(3
                   ) && env.models[0].first_fail[8] == 3 && fail_bits(31) == 16'h1 << slot_chan(0
                   ) && env.models[0].first_fail[31] == 0 && fail_bits(reference) == 0 && fail_bits(
                   16) == 0,
                   "model flags after the tile faults differ from the hand-worked values");
    check_compare("mode 1, tile faults");

    // A tile fault, then a reference fault that fails every other tile, with
    // no read between, so the first fails of the first SCAN stay
    fault(4, slot_chan(1), 7);
    send(bcast_scan(4'b0010, 12, 2'd1));
    fault(reference, slot_chan(2), 11);
    send(bcast_scan(4'b0011, 16, 2'd1));
    quiet();
    ppr_log::check(
        env.models[0].first_fail[16] == 11 && env.models[0].first_fail[4] == 7 && fail_bits(4
        ) == (16'h1 << slot_chan(1) | 16'h1 << slot_chan(2)) && fail_bits(16) == 16'h1 << slot_chan(
        2) && fail_bits(reference) == 0,
        "model flags after the reference fault differ from the hand-worked values");
    check_compare("mode 1, two SCANs");

    // MODE rewritten with the value it holds clears the results, and one read
    // after a clean SCAN shows both
    fault(8, slot_chan(4), 2);
    send(bcast_scan(4'b0010, 6, 2'd1));
    write_compare(0, 2'd1);
    ppr_log::check(env.models[0].cmp_fail == '0, "model kept flags after MODE was written");
    send(bcast_scan(4'b0010, 10, 2'd1));
    quiet();
    check_compare("mode 1 rewritten, clean SCAN");

    // Expected and mask: a compared fault flags, a masked one does not
    write_compare(0, 2'd2);
    fault(8, slot_chan(0), 2);
    pkt = bcast_scan(4'b0111, 12, 2'd2);
    fault(16, slot_chan(4), 5);
    pkt.set_bit(5 * 3 * n() + 2 * n() + 4, 1'b0);
    send(pkt);
    quiet();
    ppr_log::check(fail_bits(8) == 16'h1 << slot_chan(0
                   ) && env.models[0].first_fail[8] == 2 && fail_bits(16) == 0 && fail_bits(
                   reference) == 0, "model flags in mode 2 differ from the hand-worked values");
    check_compare("mode 2, one masked fault");

    // A wrong expected bit fails every tile, the reference tile included
    pkt = bcast_scan(4'b0010, 6, 2'd2);
    pkt.set_bit(4 * 3 * n() + n() + 1, ~pkt.get_bit(4 * 3 * n() + n() + 1));
    send(pkt);
    quiet();
    ppr_log::check(fail_bits(reference) == 16'h1 << slot_chan(1
                   ) && env.models[0].first_fail[reference] == 4,
                   "model did not fail the reference tile on a wrong expected bit");
    check_compare("mode 2, wrong expected bit");

    // Off: faults flag nothing
    write_compare(0, 2'd0);
    fault(4, slot_chan(2), 1);
    send(bcast_scan(4'b0110, 8, 2'd0));
    quiet();
    check_compare("mode 0");
    ppr_log::check(responses(0) == base_count + 8, $sformatf(
                   "%0d of 8 broadcast SCANRs", responses(0) - base_count));
    ppr_log::check(env.models[0].holds == 0, "error hold without an error");
  endtask
endclass

// -----------------------------------------------------------------------------
// C, S and U in every SCAN at 512 channels, with the scan-clock duty
// -----------------------------------------------------------------------------
class ppr_test_scan_duty_csu extends ppr_test_capture_base;
  localparam int unsigned SCANS = 6;
  localparam int unsigned CYCLES = 64;

  function new(string name);
    super.new(name);
    min_checks = SCANS * CYCLES * NUM_CHANS;
    max_cycles = 400_000;
    link_lanes = 4;
  endfunction

  virtual task body();
    realtime     t_first = -1.0ns;
    realtime     t_last;
    longint      start_events;
    longint      events;
    int unsigned base_count;
    real         duty;

    enumerate();
    target(0);
    select_groups(0, 1, NUM_GROUPS);
    quiet();
    base_count   = responses(0);
    start_events = env.sbs[0].shift_events;

    repeat (SCANS) send(scan(0, SCAN_ID_ALL, 4'b0111, CYCLES));
    fork
      quiet();
      begin
        // Shift edges of all channels land in the same core cycle
        forever begin
          @(posedge vif.core_clk[0]);
          if (env.sbs[0].shift_events != events) begin
            events = env.sbs[0].shift_events;
            if (t_first < 0.0) t_first = $realtime;
            t_last = $realtime;
          end
        end
      end
    join_any
    disable fork;

    ppr_log::check(responses(0) == base_count + SCANS, "SCANR missing");
    ppr_log::check(env.sbs[0].shift_events - start_events == SCANS * CYCLES * NUM_CHANS,
                   "shift count at 512 channels");
    if (t_first >= 0.0) begin
      duty = 100.0 * SCANS * CYCLES * 2 * CORE_PERIOD / (t_last - t_first + 2 * CORE_PERIOD);
      ppr_log::measure("scan_duty_csu_512", duty, "%");
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// A TARGET that names the device fails its CRC while the device is deselected
// -----------------------------------------------------------------------------
class ppr_test_hold_deselected extends ppr_test;
  function new(string name);
    super.new(name);
    min_checks = 20;
  endfunction

  virtual task body();
    int unsigned words;
    bit [15:0] ids[$] = '{16'h0005, 16'h0001};
    enumerate();
    target(0);
    send(chsel(0, 1, '{16'h0003}));
    quiet();

    // Deselected by a TARGET to another ID, then failed TARGETs to another ID
    // and to its own
    send(target_pkt(16'h0009));
    quiet();
    foreach (ids[i]) begin
      words = env.mons[1].error_words;
      env.ate.send(target_pkt(ids[i]), 32'h0000_0100);
      env.ate.send_link(LINK_CLEAR);
      send(target_pkt(16'h0009));
      env.ate.send_link(LINK_CLEAR);
      quiet();
      ppr_log::check(env.mons[1].error_words == words, $sformatf(
                     "a deselected device sent %0d ERROR words for a failed TARGET to %04h",
                     env.mons[1].error_words - words,
                     ids[i]
                     ));
    end
    ppr_log::check(env.models[0].holds == 0, "the model entered error hold while deselected");

    target(0);
    send(scan(0, 1, 4'b0011, 5));
    quiet();
  endtask
endclass

// -----------------------------------------------------------------------------
// Lean build: no broadcast, no RAW, capture as one scan-clock pulse
// -----------------------------------------------------------------------------
class ppr_test_lean_capture extends ppr_test_capture_base;
  function new(string name);
    super.new(name);
    min_checks = 40;
  endfunction

  task format_error(ppr_pkt pkt, string what);
    int unsigned base_count = responses(0);
    int unsigned holds = env.models[0].holds;
    int unsigned words = env.mons[1].error_words;
    send(pkt);
    quiet();
    ppr_log::check(responses(0) == base_count, $sformatf("%s answered", what));
    ppr_log::check(env.models[0].holds == holds + 1, $sformatf("%s is no format error", what));
    ppr_log::check(env.mons[1].error_words == words + 1, $sformatf("no ERROR word for %s", what));
    clear_hold();
  endtask

  virtual task body();
    ppr_tile_clocks clocks = tiles();
    ppr_pkt_raw     raw = new(CMD_RAW, 32'd16);
    int unsigned    trains;

    clocks.keep_trains = 1'b1;
    enumerate();
    target(0);
    send(chsel(0, 3, '{16'h0101, 16'h8000}));
    quiet();

    format_error(ppr_pkt_scan::make(SCAN_ID_BCAST, 4'b0010, 4, 1), "SCAN to 0xFE");
    format_error(raw, "RAW");

    // Four pulses programmed, one scan-clock pulse given, whatever the tile clocks do
    set_capture(0, 4, 3);
    clocks.stop(3);
    send(scan(0, SCAN_ID_ALL, 4'b0111, 5));
    send(scan(0, 3, 4'b0100, 0));
    quiet();
    foreach (clocks.trains[i]) if (clocks.trains[i].pulses() == 1) trains++;
    ppr_log::check(trains == slots(0, SCAN_ID_ALL) + slots(0, 3) && trains == clocks.trains.size(),
                   $sformatf("%0d single-pulse captures of %0d", trains, clocks.trains.size()));
  endtask
endclass
