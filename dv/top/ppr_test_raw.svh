// =============================================================================
// ppr_test_raw.svh : RAW loop of one device, alone or in the ring
// =============================================================================

typedef enum {
  RAW_END_COUNT,
  RAW_END_CLEAR,
  RAW_END_TRST
} raw_end_e;

class ppr_test_raw_loop extends ppr_test;
  int unsigned        count                      = 1;
  raw_end_e           ending                     = RAW_END_COUNT;
  int                 dev;
  int unsigned        extra                      = 40;
  int unsigned        fake_count                 = 3;
  int unsigned        trst_sent     [NUM_LANES];
  bit          [63:0] status_before;

  function new(string name);
    super.new(name);
    want_ring  = 1'b0;
    min_checks = 40;
    case (name)
      "raw_clear": ending = RAW_END_CLEAR;
      "raw_trst":  ending = RAW_END_TRST;
      default:     ending = RAW_END_COUNT;
    endcase
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("COUNT=%d", count));
    if (ending != RAW_END_COUNT) count = 0;
    env.noisy_links[0] = 1'b1;
  endfunction

  function int unsigned lanes();
    return env.mons[0].lanes;
  endfunction

  function bit is_link(bit [65:0] raw, bit [7:0] code);
    return raw[1:0] == SYNC_CTRL && raw[9:2] == code;
  endfunction

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  virtual task body();
    dev = env.ndev > 1 ? 1 : 0;
    enumerate();
    target(dev);
    send(chsel(dev, 1, '{16'h00FF, 16'h0F0F}));
    send(scan(dev, 1, 4'b0111, 20));
    quiet();
    read_status(dev, status_before);

    enter_loop();
    if (env.ndev > 1) ring_pattern();
    else single_pattern();
    leave_loop();
    after_loop();
  endtask

  // RAW with random bytes 2 and 3, which RAWR must echo. In x1 a RESET of
  // type TRST right behind it reaches the device long before the switch, so
  // it waits as a record and cannot end the loop.
  task enter_loop();
    ppr_pkt_raw  raw = new(CMD_RAW, count);
    int unsigned seen = env.models[dev].rawr_seen;
    int unsigned waited;
    raw.cols[0] = raw.s_col($urandom(), $urandom());
    send(raw);
    if (ending == RAW_END_TRST && lanes() == 1) send(reset_pkt(RESET_TYPE_TRST));
    for (waited = 0; waited < 20000 && env.models[dev].rawr_seen == seen; waited++)
      @(posedge vif.ate_clk);
    ppr_log::check(env.models[dev].rawr_seen == seen + 1, $sformatf(
                   "D%0d returned no RAWR for RAW count %0d", dev, count));

    // The fill of the RAWR word passes before the capture starts
    env.models[dev].raw_loop_begin();
    // A bonded ring keeps the monitor of the link into the target aligned,
    // so that it still checks what the device before the target forwards
    if (env.ndev == 1 || lanes() == 1) env.mons[dev].drop_alignment();
    env.wait_cycles(8);
    env.mons[dev+1].raw_begin(env.ndev > 1, count, ending == RAW_END_CLEAR);
    if (env.ndev > 1) env.mons[dev].raw_begin(1'b1);
    // An x1 device frames the pattern that follows its loop
    if (env.ndev == 1 && lanes() == 1) begin
      env.mons[dev].raw_begin(1'b1, count, ending == RAW_END_CLEAR);
      env.mons[dev].frame_after_loop = 1'b1;
    end
    ppr_log::note($sformatf("D%0d in RAW mode, count %0d", dev, count));
  endtask

  // ---------------------------------------------------------------------------
  // One device: the ATE's own pattern comes back
  // ---------------------------------------------------------------------------
  task single_pattern();
    int unsigned per_lane = WORD_COLS / BLOCK_COLS / lanes();
    ppr_link_rx  mon = env.mons[dev+1];
    env.ate.raw_start();
    case (ending)
      RAW_END_COUNT: env.ate.send_raw(ceil_div(count + extra, per_lane));
      RAW_END_CLEAR: begin
        env.ate.send_raw(ceil_div(200, per_lane));
        env.ate.send_link(LINK_CLEAR);
        env.ate.send_raw(ceil_div(extra, per_lane));
      end
      default: env.ate.send_raw(ceil_div(600, per_lane));
    endcase
    while (env.ate.busy()) @(posedge vif.ate_clk);

    // After a TAP reset the pattern is link input again, never looped
    if (ending == RAW_END_TRST) begin
      wait_all_looped(env.ate.raw_sent, mon);
      trst();
      env.ate.send_raw(ceil_div(extra, per_lane));
      while (env.ate.busy()) @(posedge vif.ate_clk);
    end
    for (int i = 0; i < 4000 && !mon.raw_all_done(); i++) @(posedge vif.ate_clk);
    ppr_log::check(mon.raw_all_done(), "the loop never ended on every lane");
    env.wait_cycles(300);
    check_loop(env.ate.raw_sent, mon.raw_blocks, "ATE");
    check_extra(env.ate.raw_sent, mon.raw_extra);
  endtask

  // Every block sent has come back, so nothing is in flight
  task wait_all_looped(ref bit [65:0] sent[NUM_LANES][$], input ppr_link_rx mon);
    bit done;
    for (int i = 0; i < 40000 && !done; i++) begin
      @(posedge vif.ate_clk);
      done = 1'b1;
      for (int l = 0; l < lanes(); l++) if (mon.raw_blocks[l].size() < sent[l].size()) done = 1'b0;
    end
    ppr_log::check(done, "the loop did not return every block before trst_n");
    env.wait_cycles(100);
    for (int l = 0; l < lanes(); l++) trst_sent[l] = sent[l].size();
  endtask

  // The waiting records may answer while trst_n is still low, so the
  // capture ends first
  task trst();
    env.mons[dev+1].raw_end_all();
    if (env.mons[dev].frame_after_loop) env.mons[dev].raw_end_all();
    env.models[dev].raw_tap_reset();
    env.jtag[dev].trst(2 * TCK_PERIOD_PS);
  endtask

  // ---------------------------------------------------------------------------
  // Ring: the device before the target drops the random blocks and passes on
  // only packets and link words, which the target loops
  // ---------------------------------------------------------------------------
  task ring_pattern();
    ppr_pkt_raw  fake;
    ppr_link_rx  mon = env.mons[dev+1];
    int unsigned strays = env.mons[dev].stray_cols;
    int unsigned code_errors = env.mons[dev].code_errors;

    // The pattern waits for RAWR at the ATE
    env.wait_cycles(env.path_cycles());
    env.ate.raw_start();
    case (ending)
      RAW_END_COUNT: begin
        for (int i = 0; i < count; i++) begin
          env.ate.send_raw(2);
          env.ate.send_link(LINK_CLEAR);
        end
        env.ate.send_raw(20);
      end
      default: begin
        for (int i = 0; i < fake_count; i++) begin
          env.ate.send_raw(30);
          fake = new(RSP_RAWR, $urandom());
          send(fake);
        end
        env.ate.send_raw(30);
        if (ending == RAW_END_CLEAR) begin
          env.ate.send_link(LINK_CLEAR);
          env.ate.send_raw(30);
        end
      end
    endcase
    while (env.ate.busy()) @(posedge vif.ate_clk);
    env.wait_cycles(env.path_cycles() + 200);
    if (ending == RAW_END_TRST) begin
      wait_all_looped(env.mons[dev].raw_blocks, mon);
      trst();
    end
    check_dropped();
    ppr_log::check(env.mons[dev].stray_cols == strays && env.mons[dev].code_errors == code_errors,
                   $sformatf(
                   "D%0d passed on %0d stray columns and %0d code errors",
                   dev - 1,
                   env.mons[dev].stray_cols - strays,
                   env.mons[dev].code_errors - code_errors
                   ));
    check_loop(env.mons[dev].raw_blocks, mon.raw_blocks, "input");
  endtask

  // Only whole link blocks and packets from the ATE reach the target
  function void check_dropped();
    int unsigned clears;
    int unsigned wanted = ending == RAW_END_COUNT ? count : ending == RAW_END_CLEAR ? 1 : 0;
    for (int k = 0; k < env.mons[dev].raw_blocks[0].size(); k++) begin
      bit [65:0] raw = env.mons[dev].raw_blocks[0][k];
      block_t    blk = block_decode(raw);
      ppr_log::check(!blk.code_err, $sformatf(
                     "D%0d passed on block %0d of the raw pattern, %017h", dev - 1, k, raw));
      if (blk.link == LINK_CLEAR) clears++;
      ppr_log::debug(1, $sformatf("D%0d output block %0d: %017h", dev - 1, k, raw));
    end
    ppr_log::check(clears == wanted, $sformatf(
                   "D%0d passed on %0d CLEAR blocks for %0d", dev - 1, clears, wanted));
  endfunction

  // ---------------------------------------------------------------------------
  // Looped blocks, lane by lane, against what entered the loop
  // ---------------------------------------------------------------------------
  // The looped stream holds the first blocks other than IDLE that entered,
  // in order and bit for bit: COUNT of them, those up to the first CLEAR, or
  // all of them when a TAP reset ends the loop.
  function void check_loop(ref bit [65:0] sent[NUM_LANES][$], ref bit [65:0] got[NUM_LANES][$],
                           input string source);
    for (int l = 0; l < lanes(); l++) begin
      int unsigned expected = trst_sent[l];
      int unsigned looped = 0;
      if (ending == RAW_END_COUNT) expected = count;
      if (ending == RAW_END_CLEAR) begin
        for (int k = 0; k < sent[l].size(); k++) begin
          if (is_link(sent[l][k], BT_CLEAR)) begin
            expected = k + 1;
            break;
          end
        end
      end
      ppr_log::check(
          sent[l].size() >= expected, $sformatf(
          "lane %0d: only %0d blocks entered the loop for %0d", l, sent[l].size(), expected));
      for (int k = 0; k < got[l].size(); k++) begin
        if (k < sent[l].size() && got[l][k] == sent[l][k]) begin
          looped++;
          continue;
        end
        ppr_log::error($sformatf(
                       "lane %0d: looped block %0d is %017h, %s block %017h",
                       l,
                       k,
                       got[l][k],
                       source,
                       k < sent[l].size() ? sent[l][k] : 66'h0
                       ));
        break;
      end
      ppr_log::check(looped == expected, $sformatf(
                     "lane %0d: %0d blocks looped, expected %0d", l, looped, expected));
      ppr_log::note($sformatf("lane %0d: %0d blocks looped of %0d sent", l, looped, sent[l].size()
                    ));
    end
  endfunction

  // Nothing sent after the end of the loop comes back
  function void check_extra(ref bit [65:0] sent[NUM_LANES][$], ref bit [65:0] extra[NUM_LANES][$]);
    for (int l = 0; l < lanes(); l++) begin
      bit [65:0] later[bit [65:0]];
      for (int k = env.mons[dev+1].raw_blocks[l].size(); k < sent[l].size(); k++)
      later[sent[l][k]] = 1'b1;
      for (int k = 0; k < extra[l].size(); k++)
      ppr_log::check(!later.exists(extra[l][k]), $sformatf(
                     "lane %0d: block %017h came back after the loop had ended", l, extra[l][k]));
      ppr_log::note($sformatf("lane %0d: %0d later blocks from the device", l, extra[l].size()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Back to normal: CLEAR set, BOND set, then a SCAN
  // ---------------------------------------------------------------------------
  task leave_loop();
    env.ate.raw_record = 1'b0;
    if (env.mons[dev+1].raw_capture) env.mons[dev+1].raw_stop();
    if (env.ndev > 1 || env.mons[dev].frame_after_loop) env.mons[dev].raw_stop();
    if (env.ndev > 1 && lanes() > 1) env.mons[dev].drop_alignment();
    if (ending != RAW_END_TRST) env.models[dev].raw_end();
  endtask

  task after_loop();
    int unsigned bonds = env.mons[env.last_link()].bond_items;
    int unsigned base_count;
    bit [63:0] status;

    // A bonded target waits for the BOND set, so in the ring the CLEAR that
    // the device before it forwards follows the BOND set
    if (env.ndev > 1 && lanes() > 1) begin
      env.ate.send_bond();
      env.ate.send_link(LINK_CLEAR);
    end else begin
      env.ate.send_link(LINK_CLEAR);
      env.ate.send_bond();
    end
    for (int i = 0; i < 20000 && env.mons[env.last_link()].bond_items == bonds; i++)
      @(posedge vif.ate_clk);
    ppr_log::check(env.mons[env.last_link()].bond_items > bonds, "no BOND set came back after RAW");
    quiet();

    base_count = responses(dev);
    send(scan(dev, 1, 4'b0111, 24));
    send(scan(dev, 2, 4'b0010, 9));
    quiet();
    ppr_log::check(responses(dev) == base_count + 2, $sformatf(
                   "D%0d returned %0d of 2 SCANRs after RAW", dev, responses(dev) - base_count));

    // No device held or unaligned, and D0 counted the pattern's code errors
    for (int d = 0; d < env.ndev; d++) begin
      read_status(d, status);
      ppr_log::check(!status[48], $sformatf("D%0d in error hold after RAW", d));
      ppr_log::check(status[49], $sformatf("D%0d not aligned after RAW", d));
      if (d == 0) ppr_log::check(status[7:0] > 0, "D0 counted no code error in the raw pattern");
      if (d == dev)
        ppr_log::check(status[39:32] == status_before[39:32], $sformatf(
                       "D%0d counted %0d losses of alignment around RAW",
                       d,
                       status[39:32] - status_before[39:32]
                       ));
    end
    // The pattern after the loop of an x1 device is link input, which holds it
    // until the CLEAR
    ppr_log::check(env.models[dev].holds == (env.ndev == 1 && lanes() == 1), $sformatf(
                   "%0d entries into error hold in the RAW test", env.models[dev].holds));
  endtask
endclass
