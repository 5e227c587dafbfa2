// =============================================================================
// ppr_test_capture.svh : capture trains, timeouts and broadcast compare
// =============================================================================

class ppr_test_capture_base extends ppr_test;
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
endclass

// -----------------------------------------------------------------------------
// Captures on every tile at once, each tile on its own functional clock
// -----------------------------------------------------------------------------
class ppr_test_capture_many_tiles extends ppr_test_capture_base;
  function new(string name);
    super.new(name);
    min_checks = 2000;
  endfunction

  virtual task body();
    ppr_tile_clocks clocks = tiles();
    int unsigned    trains;

    clocks.check_func_timing = 1'b1;
    clocks.keep_trains       = 1'b1;
    enumerate();
    target(0);
    for (int g = 1; g <= NUM_GROUPS; g++) send(chsel(0, g, '{16'($urandom()) | 16'h0001}));
    quiet();

    send(scan(0, SCAN_ID_ALL, 4'b0111, 6));
    send(scan(0, SCAN_ID_ALL, 4'b0101, 0));
    send(scan(0, SCAN_ID_ALL, 4'b0110, 3));
    quiet();

    foreach (clocks.trains[i]) if (clocks.trains[i].pulses() > 0) trains++;
    ppr_log::check(trains == 3 * (slots(0, SCAN_ID_ALL)), $sformatf(
                   "%0d capture trains seen on %0d channels in 3 captures", trains,
                   slots(0, SCAN_ID_ALL)));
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
    min_checks = 80;
  endfunction

  virtual task body();
    ppr_tile_clocks clocks = tiles();
    int unsigned    base_count;
    int unsigned    holds;
    longint         shifts;
    longint         updates;
    longint         captures;

    clocks.check_func_timing = 1'b1;
    enumerate();
    target(0);
    send(chsel(0, TILE + 1, '{16'h0F0F}));
    quiet();

    clocks.stop(TILE);
    env.models[0].starved[TILE] = 1'b1;
    env.wait_cycles(10);
    base_count = responses(0);
    holds      = env.models[0].holds;
    shifts     = env.sbs[0].shifts_checked;
    updates    = env.sbs[0].updates_checked;
    captures   = env.banks[0].captures;
    send(scan(0, TILE + 1, 4'b0111, 12));
    quiet();

    ppr_log::check(responses(0) == base_count, "a SCAN whose capture timed out returned SCANR");
    ppr_log::check(env.models[0].holds == holds + 1, "the model saw no capture timeout");
    ppr_log::check(env.sbs[0].shifts_checked == shifts && env.sbs[0].updates_checked == updates,
                   "a SCAN whose capture timed out shifted or updated");
    for (int c = TILE * GROUP_CHANS; c < (TILE + 1) * GROUP_CHANS; c++)
      ppr_log::check(env.banks[0].chains[c].same(env.models[0].chains[c]), $sformatf(
                     "channel %0d of the stopped tile changed", c));
    ppr_log::check(env.banks[0].captures == captures, "capture pulses with the clock stopped");

    // The clock returns; a late acknowledge must not complete the next capture
    clocks.stop(TILE, 1'b0);
    env.models[0].starved[TILE] = 1'b0;
    clear_hold();
    send(scan(0, TILE + 1, 4'b0111, 12));
    send(scan(0, TILE + 1, 4'b0110, 5));
    quiet();
    ppr_log::check(responses(0) == base_count + 2, "no SCANR for the captures after the timeout");
  endtask
endclass

// -----------------------------------------------------------------------------
// func_rst_n held on one tile for the whole capture
// -----------------------------------------------------------------------------
class ppr_test_capture_tile_reset extends ppr_test_capture_base;
  localparam int unsigned TILE = 17;

  function new(string name);
    super.new(name);
    min_checks = 60;
  endfunction

  virtual task body();
    ppr_tile_clocks clocks = tiles();
    int unsigned    base_count;

    clocks.check_func_timing = 1'b1;
    enumerate();
    target(0);
    send(chsel(0, TILE + 1, '{16'h8001}));
    quiet();

    clocks.hold_reset(TILE);
    env.models[0].starved[TILE] = 1'b1;
    base_count = responses(0);
    send(scan(0, TILE + 1, 4'b0111, 9));
    quiet();
    ppr_log::check(responses(0) == base_count, "SCANR although the tile was in reset");

    clocks.hold_reset(TILE, 1'b0);
    env.models[0].starved[TILE] = 1'b0;
    clear_hold();
    send(scan(0, TILE + 1, 4'b0111, 9));
    quiet();
    ppr_log::check(responses(0) == base_count + 1, "no SCANR after the tile left reset");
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
  endfunction

  virtual task body();
    realtime t_first = -1.0ns;
    realtime t_last;
    longint  start_events;
    longint  events;
    int unsigned base_count;
    real     duty;

    enumerate();
    target(0);
    select_groups(0, 1, NUM_GROUPS);
    quiet();
    base_count = responses(0);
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
    bit [15:0]   ids[$] = '{16'h0005, 16'h0001};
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
                     env.mons[1].error_words - words, ids[i]));
    end
    ppr_log::check(env.models[0].holds == 0, "the model entered error hold while deselected");

    target(0);
    send(scan(0, 1, 4'b0011, 5));
    quiet();
  endtask
endclass
