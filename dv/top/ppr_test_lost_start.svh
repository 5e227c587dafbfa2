// =============================================================================
// ppr_test_lost_start.svh : stray columns, lost lock and lost alignment
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps: STATUS deltas, error hold and the CLEAR that ends it
// -----------------------------------------------------------------------------
class ppr_test_stream_error_base extends ppr_test_tap_base;
  bit          [63:0] status_before;
  int unsigned        words_before;
  int unsigned        upstream_before;
  int unsigned        holds_before;
  int unsigned        count_before;
  int unsigned        code_before;
  int unsigned        runs_before;
  longint             updates_before;
  longint             captures_before;

  function new(string name);
    super.new(name);
    min_checks = 60;
  endfunction

  virtual function void configure();
    super.configure();
    env.noisy_links[0] = 1'b1;
  endfunction

  task setup_target();
    enumerate();
    target(0);
    send(chsel(0, 1, '{16'h00FF}));
    send(scan(0, 1, 4'b0111, 12));
    quiet();
  endtask

  task snapshot();
    read_status(0, status_before);
    words_before    = env.mons[1].error_words;
    upstream_before = env.mons[0].error_words;
    holds_before    = model(0).holds;
    count_before    = responses(0);
    code_before     = env.mons[0].code_errors;
    runs_before     = env.mons[0].framing_runs;
    updates_before  = env.banks[0].updates;
    captures_before = env.banks[0].captures;
  endtask

  function int unsigned counter_delta(bit [63:0] status, int unsigned low);
    return (status[low+:8] - status_before[low+:8]) & 8'hFF;
  endfunction

  // Held since the snapshot: STATUS, ERROR words, and no response, capture or
  // update from the tiles
  task check_held(string what, int unsigned format_errors, int unsigned align_losses,
                  int unsigned words_min, int unsigned words_max, bit exact_code = 1'b1);
    bit          [63:0] status;
    int unsigned        words;
    int unsigned        upstream;
    int unsigned        code_errors = env.mons[0].code_errors - code_before;
    read_status(0, status);
    words = env.mons[1].error_words - words_before;
    ppr_log::check(model(0).holds == holds_before + 1, $sformatf(
                   "%s: the model did not enter error hold", what));
    ppr_log::check(status[48], $sformatf("%s: ERROR_HOLD clear", what));
    ppr_log::check(counter_delta(status, 16) == format_errors, $sformatf(
                   "%s: FORMAT_ERRORS rose by %0d, expected %0d",
                   what,
                   counter_delta(
                       status, 16
                   ),
                   format_errors
                   ));
    ppr_log::check(counter_delta(status, 8) == 0, $sformatf(
                   "%s: CRC_ERRORS rose by %0d", what, counter_delta(status, 8)));
    ppr_log::check(
        counter_delta(status, 32) == align_losses, $sformatf(
        "%s: ALIGN_LOSSES rose by %0d, expected %0d", what, counter_delta(status, 32), align_losses
        ));
    if (exact_code)
      ppr_log::check(
          counter_delta(status, 0) == code_errors, $sformatf(
          "%s: CODE_ERRORS rose by %0d, expected %0d", what, counter_delta(status, 0), code_errors
          ));
    else
      ppr_log::check(counter_delta(status, 0) >= 1, $sformatf("%s: no code error counted", what));
    // Words of E columns that reached the device outside a packet pass on
    upstream = env.mons[0].error_words - upstream_before;
    ppr_log::check(words >= words_min && words <= words_max + upstream, $sformatf(
                   "%s: %0d ERROR words, expected %0d to %0d and up to %0d passed on",
                   what,
                   words,
                   words_min,
                   words_max,
                   upstream
                   ));
    ppr_log::check(responses(0) == count_before, $sformatf(
                   "%s: %0d responses in error hold", what, responses(0) - count_before));
    ppr_log::check(
        env.banks[0].updates == updates_before && env.banks[0].captures == captures_before,
        $sformatf(
        "%s: %0d updates and %0d capture pulses in error hold",
        what,
        env.banks[0].updates - updates_before,
        env.banks[0].captures - captures_before
        ));
  endtask

  // CLEAR, then a SCAN with C, S and U executes in full
  task clear_and_scan(string what);
    bit [63:0] status;
    int unsigned count;
    longint updates;
    env.ate.send_link(LINK_CLEAR);
    quiet();
    count   = responses(0);
    updates = env.banks[0].updates;
    send(scan(0, 1, 4'b0111, 20));
    quiet();
    read_status(0, status);
    ppr_log::check(!status[48], $sformatf("%s: ERROR_HOLD set after CLEAR", what));
    ppr_log::check(responses(0) == count + 1, $sformatf("%s: no SCANR after CLEAR", what));
    ppr_log::check(env.banks[0].updates > updates, $sformatf("%s: no update after CLEAR", what));
  endtask
endclass

// -----------------------------------------------------------------------------
// A damaged sync header on the block that carries S, in column 0 and 1
// -----------------------------------------------------------------------------
class ppr_test_lost_start extends ppr_test_stream_error_base;
  function new(string name);
    super.new(name);
  endfunction

  // The rest of the packet is a run of D up to its T, one framing error
  task one_case(int unsigned column, bit [1:0] sync);
    string       what = $sformatf("S in column %0d, header %b", column, sync);
    ppr_tx_item  item = new(TX_PACKET);
    int unsigned block = $urandom_range(WORD_COLS / BLOCK_COLS - 1);

    snapshot();
    item.pkt       = scan(0, 1, 4'b0111, 40);
    item.start_col = BLOCK_COLS * block + column;
    item.sop_sync  = sync;
    env.ate.send_item(item);
    send(scan(0, 1, 4'b0111, 16));
    quiet();
    ppr_log::check(env.mons[0].framing_runs == runs_before + 1, $sformatf(
                   "%s: the monitor saw %0d runs of stray columns",
                   what,
                   env.mons[0].framing_runs - runs_before
                   ));
    check_held(what, 1, 0, 1, 1);
    clear_and_scan(what);
  endtask

  virtual task body();
    setup_target();
    for (int column = 0; column < BLOCK_COLS; column++) begin
      one_case(column, 2'b00);
      one_case(column, 2'b11);
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// x1: lane 0 loses block lock between packets while a whole SCAN is sent
// -----------------------------------------------------------------------------
class ppr_test_lost_lock_x1 extends ppr_test_stream_error_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    string what = "lock lost between packets";
    setup_target();
    snapshot();

    // Every block with a bad header until the SCAN has gone
    env.ate.bad_sync_lanes[0] = 1'b1;
    for (int i = 0; i < 4000 && env.mons[0].locked; i++) @(posedge vif.ate_clk);
    ppr_log::check(!env.mons[0].locked, "the monitor kept block lock");
    send(scan(0, 1, 4'b0111, 24));
    while (env.ate.busy()) @(posedge vif.ate_clk);
    env.wait_cycles(64);
    env.ate.bad_sync_lanes[0] = 1'b0;
    for (int i = 0; i < 4000 && !env.mons[0].locked; i++) @(posedge vif.ate_clk);
    ppr_log::check(env.mons[0].locked, "the monitor never relocked");
    env.wait_cycles(600);

    // Relocked and held: this SCAN must not update
    send(scan(0, 1, 4'b0111, 16));
    quiet();
    check_held(what, 0, 1, ppr_ref_device::ALIGN_LOSS_WORDS, ppr_ref_device::ALIGN_LOSS_WORDS,
               1'b0);
    clear_and_scan(what);
  endtask
endclass

// -----------------------------------------------------------------------------
// x4: loss of alignment with no packet open
// -----------------------------------------------------------------------------
class ppr_test_align_loss_idle extends ppr_test_stream_error_base;
  function new(string name);
    super.new(name);
    link_lanes = 4;
    max_cycles = 4_000_000;
  endfunction

  virtual task body();
    string              what = "alignment lost between packets";
    int unsigned        repeated                                [$] = '{0, 1, 1, 3};
    int unsigned        bonds;
    bit          [63:0] status;
    setup_target();
    snapshot();

    // A BOND set with a LANE repeated counts as not simultaneous
    env.ate.send_bond(repeated);
    env.wait_cycles(2000);
    bonds = env.mons[1].bond_sets;
    env.ate.send_bond();
    for (int i = 0; i < 20000 && env.mons[1].bond_sets == bonds; i++) @(posedge vif.ate_clk);
    ppr_log::check(env.mons[1].bond_sets > bonds, "no BOND set came back");
    quiet();
    read_status(0, status);
    ppr_log::check(
        status[49] && status[60:57] == 4'b1111, $sformatf(
        "%s: ALIGNED %b, LOCKED %b after the good BOND set", what, status[49], status[60:57]));

    // Aligned again and held: this SCAN must not update
    send(scan(0, 1, 4'b0111, 16));
    quiet();
    check_held(what, 0, 1, ppr_ref_device::ALIGN_LOSS_WORDS, ppr_ref_device::ALIGN_LOSS_WORDS);
    clear_and_scan(what);
  endtask
endclass

// -----------------------------------------------------------------------------
// A raw pattern through a device that is deselected and not in RAW mode
// -----------------------------------------------------------------------------
class ppr_test_raw_deselected extends ppr_test_stream_error_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    bit [63:0] status;
    int unsigned runs;
    setup_target();

    // ID 1 stays configured, and a TARGET naming another ID deselects it
    send(target_pkt(16'h0009));
    quiet();
    snapshot();
    env.ate.send_raw(80 / link_lanes);
    while (env.ate.busy()) @(posedge vif.ate_clk);
    env.wait_cycles(env.path_cycles() + 200);
    quiet();

    runs = env.mons[0].framing_runs - runs_before;
    read_status(0, status);
    ppr_log::check(runs > 0, "the raw pattern held no stray column");
    ppr_log::check(!status[48], "a raw pattern held a deselected device");
    ppr_log::check(model(0).holds == holds_before, "the model entered error hold");
    // A deselected device sends no ERROR word of its own, and passes on the
    // words of E columns of the pattern
    ppr_log::check(
        env.mons[1].error_words - words_before <= env.mons[0].error_words - upstream_before,
        $sformatf(
        "%0d ERROR words from a deselected device for %0d words of E columns received",
        env.mons[1].error_words - words_before,
        env.mons[0].error_words - upstream_before
        ));
    ppr_log::check(
        counter_delta(status, 16) == (runs > 255 ? 255 : runs), $sformatf(
        "FORMAT_ERRORS rose by %0d for %0d runs of stray columns", counter_delta(status, 16), runs
        ));
    ppr_log::check(counter_delta(status, 0) > 0, "no code error counted in the raw pattern");

    // Selected again with no CLEAR: the device acts at once
    send(target_pkt(16'h0001));
    send(scan(0, 1, 4'b0111, 20));
    quiet();
    ppr_log::check(responses(0) == count_before + 2, $sformatf(
                   "%0d of 2 responses after the raw pattern", responses(0) - count_before));
    ppr_log::check(env.banks[0].updates > updates_before, "no update after the raw pattern");
  endtask
endclass
