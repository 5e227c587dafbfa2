// =============================================================================
// tb.sv : scan distribution testbench with behavioural chains
// =============================================================================
`timescale 1ns / 1ps
module tb;
  import ppr_pkg::*;
  import scan_dist_tb_pkg::*;

  localparam longint CORE_PS = 2560;
  localparam int MIN_CHECKS = 200000;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int MAX_MESSAGES = 30;
  localparam real DUTY_TARGET = 0.97;
  localparam longint SHIFT_BUDGET_PS = 6000 * CORE_PS;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         core_clk;
  logic                         core_rst_n;
  regs_t                        regs;
  logic                         chsel_valid;
  chsel_wr_t                    chsel;
  sel_count_t                   sel_count;
  logic                         scan_idle;
  logic                         scan_desc_valid;
  scan_desc_t                   scan_desc;
  logic                         scan_desc_ready;
  logic                         payload_valid;
  colword_t                     payload;
  logic                         payload_ready;
  logic                         job_valid;
  scan_job_t                    job;
  logic                         job_ready;
  logic                         sample;
  logic       [GROUP_CHANS-1:0] sample_expected;
  logic       [GROUP_CHANS-1:0] sample_mask;
  logic                         collect_idle;
  logic       [  NUM_CHANS-1:0] chan_clk;
  logic       [  NUM_CHANS-1:0] chan_scan_in;
  logic       [ NUM_GROUPS-1:0] tile_scan_en;
  logic       [ NUM_GROUPS-1:0] tile_scan_update;
  logic                         shift_active;

  // ---------------------------------------------------------------------------
  // Functional clocks
  // ---------------------------------------------------------------------------
  // Unrelated periods from 600 MHz down and unrelated phases, one per tile
  logic       [ NUM_GROUPS-1:0] func_clk;
  logic       [ NUM_GROUPS-1:0] func_rst_n;
  logic                         capture_done;
  logic                         scan_abandon;
  logic                         capture_timeout;
  logic       [            4:0] timeout_tile;
  bit         [ NUM_GROUPS-1:0] func_stop;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_func_clock
    localparam realtime HALF_PERIOD = 0.8335ns + group * 0.0173ns;
    initial begin
      func_clk[group] = 1'b0;
      #(group * 0.113ns);
      forever #(HALF_PERIOD) if (!func_stop[group]) func_clk[group] = !func_clk[group];
    end
  end

  initial begin
    func_rst_n = '0;
    #20ns func_rst_n = '1;
  end

  ppr_scan_dist u_dut (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .func_clk        (func_clk),
      .func_rst_n      (func_rst_n),
      .regs            (regs),
      .chsel_valid     (chsel_valid),
      .chsel           (chsel),
      .sel_count       (sel_count),
      .scan_idle       (scan_idle),
      .scan_desc_valid (scan_desc_valid),
      .scan_desc       (scan_desc),
      .scan_desc_ready (scan_desc_ready),
      .payload_valid   (payload_valid),
      .payload         (payload),
      .payload_ready   (payload_ready),
      .job_valid       (job_valid),
      .job             (job),
      .job_ready       (job_ready),
      .sample          (sample),
      .sample_expected (sample_expected),
      .sample_mask     (sample_mask),
      .collect_idle    (collect_idle),
      .capture_done    (capture_done),
      .scan_abandon    (scan_abandon),
      .capture_timeout (capture_timeout),
      .timeout_tile    (timeout_tile),
      .chan_clk        (chan_clk),
      .chan_scan_in    (chan_scan_in),
      .tile_scan_en    (tile_scan_en),
      .tile_scan_update(tile_scan_update),
      .shift_active    (shift_active)
  );

  initial begin
    core_clk = 1'b0;
    forever #1.28 core_clk = !core_clk;
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned checks;
  longint      cycle;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_MESSAGES) $error("%0t: %s", $realtime, msg);
  endfunction

  function automatic void check(logic ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

  always @(posedge core_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // Tables and registers as the executor has applied them, and the events
  // that every channel must see, in order.
  entries_t                      m_entry;
  logic        [GROUP_CHANS-1:0] m_bcast;
  byte                           exp_q           [NUM_CHANS] [$];
  scan_job_t                     exp_jobs        [        $];
  scan_txn                       desc_q          [        $];
  colword_t                      beat_q          [        $];
  int                            desc_gap_pct;
  int                            payload_gap_pct;
  int                            job_ready_pct;
  logic                          in_reset;
  longint                        grid_ps;
  int unsigned                   job_remaining   [        $];
  int unsigned                   job_tail        [        $];
  bit                            latency_wait;
  bit                            latency_armed;
  longint                        latency_start;

  // Coverage of the random SCANs
  int unsigned                   stat_scans;
  int unsigned                   stat_group;
  int unsigned                   stat_all;
  int unsigned                   stat_bcast;
  int unsigned                   stat_one_chan;
  int unsigned                   stat_one_shift;
  int unsigned                   stat_no_shift;
  int unsigned                   stat_capture;
  int unsigned                   stat_update;
  int unsigned                   stat_round_set;
  int unsigned                   stat_ilv        [        4];

  function automatic longint scan_ps();
    int unsigned divider;
    divider = regs.divider < 2 ? 2 : regs.divider;
    return CORE_PS * divider;
  endfunction

  // Events of one SCAN on every channel, from the payload layout
  function automatic void expect_scan(scan_txn txn);
    logic [NUM_GROUPS-1:0] tiles;
    tiles = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      tiles[group] = |txn.sel[group*GROUP_CHANS+:GROUP_CHANS];
    end
    // A capture controller gives its whole train
    if (txn.desc.icsu[ICSU_C]) begin
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        for (
            int unsigned pulse = 0; pulse <= (CFG_BUILD.has_capture ? regs.pulses : 0); pulse++
        ) begin
          if (txn.sel[chan]) exp_q[chan].push_back(TOKEN_CAPTURE);
        end
      end
    end
    if (txn.desc.icsu[ICSU_S]) begin
      for (int unsigned shift = 0; shift < txn.desc.cycles; shift++) begin
        foreach (txn.slots[slot]) begin
          byte token;
          token = txn.shift_bit(slot, shift) ? TOKEN_ONE : TOKEN_ZERO;
          if (txn.desc.id == SCAN_ID_BCAST) begin
            for (int group = 0; group < NUM_GROUPS; group++) begin
              if (regs.group_set[group]) exp_q[group*GROUP_CHANS+txn.slots[slot]].push_back(token);
            end
          end else begin
            exp_q[txn.slots[slot]].push_back(token);
          end
        end
      end
    end
    if (txn.desc.icsu[ICSU_U]) begin
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (tiles[chan/GROUP_CHANS]) exp_q[chan].push_back(TOKEN_UPDATE);
      end
    end
  endfunction

  // A SCAN in the layout now in force; padding random unless asked for zeros
  function automatic scan_txn make_scan(logic [7:0] id, logic [3:0] icsu, int unsigned shifts,
                                        int unsigned start_col, bit zero_pad);
    scan_txn     txn;
    int unsigned interleave;
    int unsigned used_bits;
    int unsigned frames;
    txn = new();
    slot_channels(m_entry, m_bcast, id, txn.slots);
    interleave     = 1 << regs.ilv;
    txn.ilv_code   = regs.ilv;
    txn.round_bits = regs.round_bits != 0 ? regs.round_bits : txn.slots.size() * interleave;
    txn.sel        = id_selection(m_entry, m_bcast, regs.group_set, id);
    txn.start_col  = start_col;
    if (!icsu[ICSU_S]) shifts = 0;
    txn.rounds = (shifts + interleave - 1) / interleave;
    used_bits  = txn.rounds * txn.round_bits;
    frames     = (used_bits + COL_BITS - 1) / COL_BITS;
    for (int unsigned col = 0; col < frames; col++) begin
      txn.cols.push_back($urandom());
    end
    if (zero_pad) begin
      for (int unsigned index = used_bits; index < frames * COL_BITS; index++) begin
        txn.cols[index/COL_BITS][index%COL_BITS] = 1'b0;
      end
      for (int unsigned round = 0; round < txn.rounds; round++) begin
        for (
            int unsigned index = txn.slots.size() * interleave; index < txn.round_bits; index++
        ) begin
          txn.cols[(round*txn.round_bits+index)/COL_BITS][(round*txn.round_bits+index)%COL_BITS] = 1'b0;
        end
      end
    end
    txn.desc.id     = id;
    txn.desc.icsu   = icsu;
    txn.desc.frames = FRAMES_BITS'(frames);
    txn.desc.cycles = shifts;
    return txn;
  endfunction

  // Capture outcomes of the SCANs with C, in SCAN order. A done must follow
  // every train edge of its SCAN, and the lost SCAN of the timeout phase
  // must be abandoned.
  typedef struct {
    bit     lost;
    longint edges;
  } outcome_t;

  outcome_t    outcome_q       [$];
  longint      train_edges;
  longint      train_edges_due;
  int unsigned capture_dones;
  int unsigned captures_taken;
  int unsigned outcomes_seen;

  function automatic void expect_outcome(scan_txn txn, bit lost);
    if (!CFG_BUILD.has_capture || !txn.desc.icsu[ICSU_C]) return;
    if (!lost) train_edges_due += longint'($countones(txn.sel)) * (longint'(regs.pulses) + 1);
    outcome_q.push_back('{lost: lost, edges: train_edges_due});
  endfunction

  always @(posedge core_clk) begin
    if (core_rst_n && !in_reset && (capture_done || scan_abandon)) begin
      check(!(capture_done && scan_abandon), "capture done and abandon together");
      outcomes_seen++;
      if (outcome_q.size() == 0) begin
        fail("capture outcome with no SCAN with C outstanding");
      end else begin
        outcome_t head;
        head = outcome_q.pop_front();
        if (capture_done) begin
          capture_dones++;
          check(!head.lost, "capture done for the SCAN that must time out");
          check(train_edges == head.edges, $sformatf(
                "capture done after %0d train edges, want %0d", train_edges, head.edges));
        end else begin
          check(head.lost, "abandon of a SCAN whose tiles all run");
        end
      end
    end
    if (core_rst_n && !in_reset && scan_idle) begin
      check(outcomes_seen == captures_taken, $sformatf(
            "scan_idle with %0d capture outcomes outstanding", captures_taken - outcomes_seen));
    end
  end

  task automatic send_scan(scan_txn txn);
    scan_job_t expected;
    expect_outcome(txn, 1'b0);
    expect_scan(txn);
    expected.desc       = txn.desc;
    expected.sel        = txn.sel;
    expected.ilv        = regs.ilv;
    expected.round_bits = ROUND_BITS_W'(txn.round_bits);
    exp_jobs.push_back(expected);
    desc_q.push_back(txn);
  endtask

  // ---------------------------------------------------------------------------
  // Executor
  // ---------------------------------------------------------------------------
  scan_txn desc_txn;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      scan_desc_valid <= 1'b0;
      desc_txn = null;
    end else begin
      if (scan_desc_valid && scan_desc_ready) begin
        if (CFG_BUILD.has_capture && scan_desc.icsu[ICSU_C]) captures_taken++;
        for (int unsigned index = 0;; index++) begin
          logic done;
          if (desc_txn.cols.size() == 0) break;
          beat_q.push_back(desc_txn.beat(index, done));
          if (done) break;
        end
        desc_txn = null;
        scan_desc_valid <= 1'b0;
      end
      if (desc_txn == null && desc_q.size() != 0 && $urandom_range(99) >= desc_gap_pct) begin
        desc_txn = desc_q.pop_front();
        scan_desc       <= desc_txn.desc;
        scan_desc_valid <= 1'b1;
      end
    end
  end

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      payload_valid <= 1'b0;
    end else begin
      if (latency_wait && payload_valid && payload_ready) begin
        latency_wait  = 1'b0;
        latency_armed = 1'b1;
        latency_start = cycle;
      end
      if (!payload_valid || payload_ready) begin
        if (beat_q.size() != 0 && $urandom_range(99) >= payload_gap_pct) begin
          payload       <= beat_q.pop_front();
          payload_valid <= 1'b1;
        end else begin
          payload_valid <= 1'b0;
        end
      end
    end
  end

  task automatic wait_drained();
    while (desc_q.size() != 0 || desc_txn != null || beat_q.size() != 0 || payload_valid) begin
      @(posedge core_clk);
    end
  endtask

  // Tables and registers change only with scan_idle high, which must mean
  // that every SCAN has left the chains and the collector.
  task automatic wait_idle();
    int pending;
    wait_drained();
    do @(posedge core_clk); while (!scan_idle);
    pending = 0;
    for (int chan = 0; chan < NUM_CHANS; chan++) pending += exp_q[chan].size();
    check(pending == 0 && job_remaining.size() == 0 && exp_jobs.size() == 0, $sformatf(
          "scan_idle with %0d chain events and %0d jobs outstanding", pending, job_remaining.size()
          ));
  endtask

  task automatic write_tables(logic [7:0] group, logic [15:0] entries[$]);
    wait_idle();
    foreach (entries[index]) begin
      chsel_valid <= 1'b1;
      chsel.group <= group + 8'(index);
      chsel.entry <= entries[index];
      if (group == GROUP_BCAST) m_bcast = entries[index];
      else if (group != SCAN_ID_BRIDGE) m_entry[group+index-1] = entries[index];
      @(posedge core_clk);
    end
    chsel_valid <= 1'b0;
  endtask

  task automatic write_regs(regs_t value);
    wait_idle();
    if (value.divider != regs.divider) grid_ps = -1;
    regs <= value;
    @(posedge core_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Collector
  // ---------------------------------------------------------------------------
  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_ready    <= 1'b0;
      collect_idle <= 1'b1;
      job_remaining.delete();
      job_tail.delete();
    end else begin
      if (job_valid && job_ready) begin
        if (exp_jobs.size() == 0) begin
          fail("job without a SCAN");
        end else begin
          scan_job_t expected;
          expected = exp_jobs.pop_front();
          check(job == expected, $sformatf(
                "job id %0h cycles %0d: got sel %0h R %0d I %0d, want sel %0h R %0d I %0d",
                job.desc.id,
                job.desc.cycles,
                job.sel,
                job.round_bits,
                job.ilv,
                expected.sel,
                expected.round_bits,
                expected.ilv
                ));
        end
        job_remaining.push_back(job.desc.icsu[ICSU_S] ? job.desc.cycles : 0);
        job_tail.push_back($urandom_range(6));
      end
      if (sample) begin
        int index;
        index = -1;
        foreach (job_remaining[j]) begin
          if (index < 0 && job_remaining[j] != 0) index = j;
        end
        check(index >= 0, "sample before its job");
        if (index >= 0) job_remaining[index]--;
      end
      while (job_remaining.size() != 0 && job_remaining[0] == 0 && job_tail[0] == 0) begin
        void'(job_remaining.pop_front());
        void'(job_tail.pop_front());
      end
      if (job_remaining.size() != 0 && job_remaining[0] == 0) job_tail[0]--;
      collect_idle <= job_remaining.size() == 0;
      job_ready    <= $urandom_range(99) < job_ready_pct;
    end
  end

  // ---------------------------------------------------------------------------
  // Behavioural chains
  // ---------------------------------------------------------------------------
  longint data_change_ps[ NUM_CHANS];
  longint rise_ps       [ NUM_CHANS];
  longint se_fall_ps    [NUM_GROUPS];
  longint se_rise_ps    [NUM_GROUPS];
  longint se_settle_ps  [NUM_GROUPS];
  longint update_rise_ps[NUM_GROUPS];
  longint capture_edges;

  function automatic void chain_edge(int chan);
    int     group;
    byte    token;
    longint now;
    longint settle;
    if (in_reset) return;
    now    = now_ps();
    group  = chan / GROUP_CHANS;
    settle = se_settle_ps[group];
    check(now - data_change_ps[chan] >= CORE_PS, $sformatf(
          "chan %0d: scan_in changed %0d ps before the edge", chan, now - data_change_ps[chan]));
    // Capture pulses come from the functional clock when the controllers are built
    if (tile_scan_en[group] || !CFG_BUILD.has_capture) begin
      if (grid_ps < 0) grid_ps = now;
      check((now - grid_ps) % scan_ps() == 0, $sformatf(
            "chan %0d: edge off the scan clock grid", chan));
    end
    if (!tile_scan_en[group] && CFG_BUILD.has_capture) begin
      capture_edges++;
      train_edges++;
    end
    if (tile_scan_en[group]) begin
      token = chan_scan_in[chan] ? TOKEN_ONE : TOKEN_ZERO;
      if (se_rise_ps[group] >= 0) begin
        check(now - se_rise_ps[group] >= settle, $sformatf(
              "tile %0d: shift %0d ps after scan enable rose", group + 1, now - se_rise_ps[group]));
      end
    end else begin
      token = TOKEN_CAPTURE;
      check(now - se_fall_ps[group] >= settle, $sformatf(
            "tile %0d: capture %0d ps after scan enable fell", group + 1, now - se_fall_ps[group]));
    end
    rise_ps[chan] = now;
    if (exp_q[chan].size() == 0) begin
      fail($sformatf("chan %0d: unexpected edge (token %0d)", chan, token));
    end else begin
      byte expected;
      expected = exp_q[chan].pop_front();
      check(token == expected, $sformatf(
            "chan %0d: got %0d, want %0d, %0d left", chan, token, expected, exp_q[chan].size()));
    end
  endfunction

  function automatic void chain_data(int chan);
    longint now;
    if (in_reset) return;
    now = now_ps();
    check(!chan_clk[chan], $sformatf("chan %0d: scan_in changed with chan_clk high", chan));
    check(rise_ps[chan] < 0 || now - rise_ps[chan] >= CORE_PS, $sformatf(
          "chan %0d: scan_in changed %0d ps after the edge", chan, now - rise_ps[chan]));
    data_change_ps[chan] = now;
  endfunction

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_chain
    always @(posedge chan_clk[chan]) chain_edge(chan);
    always @(chan_scan_in[chan]) chain_data(chan);
  end

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_tile
    // The settle time in force when scan enable changes applies to it
    always @(tile_scan_en[group]) begin
      if (tile_scan_en[group]) se_rise_ps[group] = now_ps();
      else se_fall_ps[group] = now_ps();
      se_settle_ps[group] = longint'(regs.se_settle) * scan_ps();
    end

    always @(posedge tile_scan_update[group]) begin
      if (!in_reset) begin
        update_rise_ps[group] = now_ps();
        for (int chan = group * GROUP_CHANS; chan < (group + 1) * GROUP_CHANS; chan++) begin
          if (exp_q[chan].size() == 0) begin
            fail($sformatf("tile %0d: unexpected update", group + 1));
            break;
          end else begin
            byte expected;
            expected = exp_q[chan].pop_front();
            check(expected == TOKEN_UPDATE, $sformatf(
                  "chan %0d: got update, want %0d", chan, expected));
          end
        end
      end
    end

    always @(negedge tile_scan_update[group]) begin
      if (!in_reset && update_rise_ps[group] >= 0) begin
        check(now_ps() - update_rise_ps[group] == scan_ps(), $sformatf(
              "tile %0d: update high %0d ps", group + 1, now_ps() - update_rise_ps[group]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample timing and duty
  // ---------------------------------------------------------------------------
  // Every shift edge comes at a sampling edge, and every sampling edge
  // raises a shift edge.
  longint shift_edges;
  bit     measuring;
  longint duty_first;
  longint duty_last;
  longint duty_active;
  longint duty_edges;

  initial begin
    logic sampled_now;
    forever begin
      @(posedge core_clk);
      sampled_now = sample && core_rst_n;
      #0.3;
      if (!in_reset) begin
        logic [NUM_CHANS-1:0] pulses;
        logic                 any_low;
        logic                 any_high;
        pulses   = chan_clk;
        any_low  = 1'b0;
        any_high = 1'b0;
        for (int chan = 0; chan < NUM_CHANS; chan++) begin
          if (pulses[chan]) begin
            if (tile_scan_en[chan/GROUP_CHANS]) any_high = 1'b1;
            else any_low = 1'b1;
          end
        end
        check(!(any_high && any_low), "shift and capture edges in one scan cycle");
        if (any_high) shift_edges++;
        if (any_low && !CFG_BUILD.has_capture) capture_edges++;
        check(any_high == sampled_now, $sformatf(
              "shift edge %0b at sample %0b", any_high, sampled_now));
        if (latency_armed && any_high) begin
          latency_armed = 1'b0;
          $display("first beat to first shift edge: %0d core cycles", cycle - latency_start);
        end
        if (measuring) begin
          if (shift_active) begin
            if (duty_first < 0) duty_first = cycle;
            duty_last = cycle;
            duty_active++;
          end
          if (any_high) duty_edges++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic reset_model();
    m_entry = '0;
    m_bcast = '0;
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      exp_q[chan].delete();
      rise_ps[chan]        = -1;
      data_change_ps[chan] = -1_000_000;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      se_fall_ps[group]     = -1;
      se_rise_ps[group]     = -1;
      se_settle_ps[group]   = 0;
      update_rise_ps[group] = -1;
    end
    exp_jobs.delete();
    desc_q.delete();
    beat_q.delete();
    outcome_q.delete();
    captures_taken  = 0;
    outcomes_seen   = 0;
    train_edges     = 0;
    train_edges_due = 0;
    grid_ps         = -1;
  endtask

  task automatic apply_reset(int unsigned cycles);
    in_reset    = 1'b1;
    core_rst_n  = 1'b0;
    chsel_valid = 1'b0;
    repeat (cycles) @(posedge core_clk);
    check(
        chan_clk == '0 && tile_scan_en == '1 && tile_scan_update == '0 && !job_valid && !scan_desc_ready
          && !payload_ready && !scan_idle && !sample,
        "outputs in reset");
    reset_model();
    regs = REGS_RESET;
    #0.5;
    core_rst_n = 1'b1;
    in_reset   = 1'b0;
  endtask

  // Every expected event seen and the engine quiet
  task automatic finish_phase(string name);
    int pending;
    wait_idle();
    repeat (4) @(posedge core_clk);
    pending = 0;
    for (int chan = 0; chan < NUM_CHANS; chan++) pending += exp_q[chan].size();
    check(pending == 0, $sformatf("%s: %0d chain events missing", name, pending));
    check(exp_jobs.size() == 0, $sformatf("%s: %0d jobs missing", name, exp_jobs.size()));
    check(tile_scan_en == '1 && tile_scan_update == '0, $sformatf("%s: tiles not released", name));
    for (int group = 0; group < NUM_GROUPS; group++) begin
      check(sel_count.group[group] == $countones(m_entry[group]), $sformatf(
            "%s: count of group %0d", name, group + 1));
    end
    check(sel_count.bcast == $countones(m_bcast) && sel_count.all == $countones(m_entry), $sformatf(
          "%s: broadcast or total count", name));
    $display("%s: done at cycle %0d, %0d checks", name, cycle, checks);
  endtask

  function automatic regs_t scan_regs(int unsigned divider, int unsigned ilv,
                                      int unsigned round_bits, logic [NUM_GROUPS-1:0] group_set,
                                      int unsigned se_settle);
    regs_t value;
    value            = REGS_RESET;
    value.divider    = 4'(divider);
    value.ilv        = 2'(ilv);
    value.round_bits = ROUND_BITS_W'(round_bits);
    value.group_set  = group_set;
    value.se_settle  = 4'(se_settle);
    return value;
  endfunction

  // Draft interleave examples, once shift only and once with C and U, the
  // second time back to back so that each CH-SELECT waits for the SCAN before.
  task automatic directed_examples();
    logic    [15:0] entries[$];
    scan_txn        txn;
    logic    [ 3:0] icsu;

    for (int pass = 0; pass < 2; pass++) begin
      icsu = pass == 0 ? 4'b0010 : 4'b0111;
      write_regs(scan_regs(2, 0, 4, '0, 2));

      entries = '{16'b1111};
      write_tables(8'd1, entries);
      txn = make_scan(8'd1, icsu, 3, 3, 1'b1);
      for (int chan = 0; chan < 4; chan++) begin
        for (int shift = 0; shift < 3; shift++) begin
          check(txn.shift_bit(chan, shift) == txn.payload_bit(4 * shift + chan),
                "model: 0b1111 example");
        end
      end
      send_scan(txn);

      entries = '{16'b0111};
      write_tables(8'd1, entries);
      txn = make_scan(8'd1, icsu, 3, 5, 1'b1);
      check(txn.desc.frames == 1 && txn.slots.size() == 3, "model: 0b0111 example layout");
      for (int chan = 0; chan < 3; chan++) begin
        for (int shift = 0; shift < 3; shift++) begin
          check(txn.shift_bit(chan, shift) == txn.payload_bit(4 * shift + chan),
                "model: 0b0111 example");
        end
      end
      send_scan(txn);

      // CH0 of 32 bits and CH3 of 33 bits at interleave 4
      write_regs(scan_regs(2, 2, 0, '0, 2));
      entries = '{16'h0009};
      write_tables(8'd1, entries);
      txn = make_scan(8'd1, pass == 0 ? 4'b0110 : 4'b0111, 32, 0, 1'b1);
      check(txn.desc.frames == 2 && txn.round_bits == 8, "model: 0x0009 example layout");
      for (int shift = 0; shift < 32; shift++) begin
        check(txn.shift_bit(0, shift) == txn.payload_bit(8 * (shift / 4) + shift % 4
              ) && txn.shift_bit(1, shift) == txn.payload_bit(8 * (shift / 4) + 4 + shift % 4),
              "model: 0x0009 example");
      end
      send_scan(txn);
      entries = '{16'h0008};
      write_tables(8'd1, entries);
      txn = make_scan(8'd1, pass == 0 ? 4'b0010 : 4'b0111, 1, 2, 1'b1);
      check(txn.desc.frames == 1 && txn.shift_bit(0, 0) == txn.payload_bit(0),
            "model: 0x0008 example");
      send_scan(txn);
    end
    finish_phase("interleave examples");
  endtask

  // One random layout step: tables, registers or a SCAN
  function automatic logic [15:0] random_entry();
    case ($urandom_range(
        5
    ))
      0: return 16'hFFFF;
      1: return 16'h0001 << $urandom_range(15);
      2: return 16'h0000;
      3: return 16'($urandom()) & 16'($urandom());
      default: return 16'($urandom());
    endcase
  endfunction

  task automatic random_tables();
    logic [15:0] entries[$];
    int          group;
    int          count;
    case ($urandom_range(
        9
    ))
      0: begin
        entries = '{random_entry()};
        write_tables(GROUP_BCAST, entries);
      end
      1: begin
        entries = '{16'($urandom_range(1))};
        write_tables(SCAN_ID_BRIDGE, entries);
      end
      default: begin
        group = $urandom_range(NUM_GROUPS, 1);
        count = $urandom_range(NUM_GROUPS - group + 1, 1);
        for (int index = 0; index < count; index++) entries.push_back(random_entry());
        write_tables(8'(group), entries);
      end
    endcase
  endtask

  task automatic random_regs();
    int unsigned dividers[] = '{0, 1, 2, 2, 2, 3, 4, 7, 15};
    int unsigned settles[] = '{0, 0, 1, 2, 2, 3, 15};
    int unsigned round_bits;
    round_bits = $urandom_range(3) == 0 ? $urandom_range(MAX_ROUND_BITS, 1) : 0;
    write_regs(scan_regs(
               dividers[$urandom_range(
                   dividers.size()-1
               )],
               $urandom_range(
                   3
               ),
               round_bits,
               NUM_GROUPS'($urandom()) & NUM_GROUPS'($urandom()),
               settles[$urandom_range(
                   settles.size()-1)]
               ));
  endtask

  task automatic random_scan(int unsigned max_bits);
    logic [7:0] ids[$];
    logic [7:0] id;
    logic [3:0] icsu;
    int unsigned interleave;
    int unsigned round_bits;
    int unsigned max_shifts;
    int unsigned shifts;
    interleave = 1 << regs.ilv;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (m_entry[group] != 0) ids.push_back(8'(group + 1));
    end
    if (m_entry != 0) ids.push_back(SCAN_ID_ALL);
    if (m_bcast != 0 && regs.group_set != 0) ids.push_back(SCAN_ID_BCAST);
    for (int index = ids.size() - 1; index >= 0; index--) begin
      int count;
      count = slot_count(m_entry, m_bcast, ids[index]);
      if (regs.round_bits != 0 && count * interleave > regs.round_bits) ids.delete(index);
    end
    if (ids.size() == 0) return;
    id = ids[$urandom_range(ids.size()-1)];
    if ($urandom_range(1) == 0) begin
      foreach (ids[index]) begin
        if (ids[index] == SCAN_ID_ALL || (ids[index] == SCAN_ID_BCAST && $urandom_range(1) == 0))
          id = ids[index];
      end
    end
    round_bits = regs.round_bits != 0 ? regs.round_bits :
        slot_count(m_entry, m_bcast, id) * interleave;
    max_shifts = (max_bits / round_bits) * interleave;
    if (max_shifts > SHIFT_BUDGET_PS / scan_ps()) max_shifts = SHIFT_BUDGET_PS / scan_ps();
    if (max_shifts == 0) max_shifts = interleave;
    case ($urandom_range(
        9
    ))
      0: shifts = 1;
      1: shifts = max_shifts;
      2: shifts = $urandom_range(3, 1);
      default: shifts = $urandom_range(max_shifts < 64 ? max_shifts : 64, 1);
    endcase
    icsu = $urandom_range(1) == 0 ? 4'($urandom()) : 4'b0010;
    icsu[ICSU_S] = $urandom_range(7) != 0;
    send_scan(make_scan(id, icsu, shifts, $urandom_range(WORD_COLS - 1), $urandom_range(3) == 0));
    stat_scans++;
    if (id == SCAN_ID_ALL) stat_all++;
    else if (id == SCAN_ID_BCAST) stat_bcast++;
    else stat_group++;
    if (slot_count(m_entry, m_bcast, id) == 1) stat_one_chan++;
    if (icsu[ICSU_S] && shifts == 1) stat_one_shift++;
    if (regs.round_bits != 0) stat_round_set++;
    stat_ilv[regs.ilv]++;
    if (icsu[ICSU_C]) stat_capture++;
    if (icsu[ICSU_U]) stat_update++;
    if (!icsu[ICSU_S]) stat_no_shift++;
  endtask

  task automatic random_step(int unsigned max_bits);
    case ($urandom_range(
        19
    ))
      0, 1: random_tables();
      2, 3: random_regs();
      default: random_scan(max_bits);
    endcase
  endtask

  task automatic random_phase(string name, int unsigned steps, int unsigned max_bits);
    for (int unsigned step = 0; step < steps; step++) random_step(max_bits);
    finish_phase(name);
    $display(
        "%s: %0d SCANs so far: %0d one group, %0d all groups, %0d broadcast, %0d on one channel, %0d of one shift, %0d without shift, %0d with C, %0d with U, %0d with R set, I=1/2/4/8: %0d/%0d/%0d/%0d",
        name, stat_scans, stat_group, stat_all, stat_bcast, stat_one_chan, stat_one_shift,
        stat_no_shift, stat_capture, stat_update, stat_round_set, stat_ilv[0], stat_ilv[1],
        stat_ilv[2], stat_ilv[3]);
  endtask

  // Every channel selected, each interleave with the smallest and the largest
  // round, random capture and update
  task automatic full_width();
    logic [15:0] entries[$];
    int unsigned dividers[] = '{2, 3, 5};
    for (int group = 0; group < NUM_GROUPS; group++) entries.push_back(16'hFFFF);
    write_tables(8'd1, entries);
    for (int unsigned ilv = 0; ilv < 4; ilv++) begin
      for (int unsigned big = 0; big < 2; big++) begin
        write_regs(scan_regs(
                   dividers[$urandom_range(
                       2
                   )],
                   ilv,
                   big ? MAX_ROUND_BITS : 0,
                   NUM_GROUPS'($urandom()),
                   $urandom_range(
                       2)
                   ));
        repeat (3) begin
          send_scan(make_scan(
                    SCAN_ID_ALL,
                    {
                      1'b0, 1'($urandom()), 1'b1, 1'($urandom())
                    },
                    $urandom_range(
                        3 << ilv, 1
                    ),
                    $urandom_range(
                        WORD_COLS - 1
                    ),
                    1'b0
                    ));
        end
      end
    end
    finish_phase("all 512 channels");
  endtask

  // Back-to-back shift-only 1,024-frame SCANs, records packed by column
  task automatic throughput(string name, int unsigned groups, int unsigned scans, bit measure_duty);
    logic   [15:0] entries      [$];
    longint        edges_before;
    longint        span;
    real           duty;
    write_regs(scan_regs(2, 0, 0, '0, 2));
    for (int group = 0; group < NUM_GROUPS; group++)
      entries.push_back(group < groups ? 16'hFFFF : 16'h0000);
    write_tables(8'd1, entries);
    wait_idle();
    desc_gap_pct    = 0;
    payload_gap_pct = 0;
    job_ready_pct   = 100;
    duty_first      = -1;
    duty_last       = -1;
    duty_active     = 0;
    duty_edges      = 0;
    edges_before    = shift_edges;
    measuring       = 1'b1;
    latency_wait    = 1'b1;
    for (int unsigned index = 0; index < scans; index++) begin
      send_scan(make_scan(
                SCAN_ID_ALL,
                4'b0010,
                (MAX_PAYLOAD_FRAMES * COL_BITS) / (groups * GROUP_CHANS),
                (3 + 1027 * index) % WORD_COLS,
                1'b1
                ));
    end
    finish_phase(name);
    measuring = 1'b0;
    span      = duty_last - duty_first + 1;
    duty      = real'(duty_active) / real'(span);
    $display("%s: %0d SCANs, shift_active %0d of %0d cycles, duty %0.2f%%, %0d shift edges", name,
             scans, duty_active, span, 100.0 * duty, duty_edges);
    check(duty_edges * 2 == duty_active, $sformatf("%s: shift_active and shift edges disagree", name
          ));
    if (measure_duty) begin
      check(duty >= DUTY_TARGET, $sformatf("%s: duty %0.2f%% below target", name, 100.0 * duty));
    end else begin
      check(duty_active == span, $sformatf(
            "%s: scan clock stalled for %0d cycles", name, span - duty_active));
    end
  endtask

  // Capture, shift and update in every SCAN, reported only
  // A tile whose functional clock has stopped times out. Its SCAN is
  // abandoned with no edge, no update and no job, its payload is drained,
  // and the SCANs around it run as usual. The trains have three pulses.
  int unsigned abandons;
  logic [4:0] last_timeout_tile;

  always @(posedge core_clk) begin
    if (core_rst_n && !in_reset && scan_abandon) begin
      abandons++;
      last_timeout_tile = timeout_tile;
      check(capture_timeout, "scan_abandon without capture_timeout");
    end
  end

  task automatic capture_timeout_phase();
    regs_t              value;
    logic        [15:0] entries [$];
    int unsigned        earlier;
    scan_txn            lost;
    value                 = scan_regs(3, 1, 0, '0, 1);
    value.capture_timeout = 12'd40;
    value.pulses          = 2'd2;
    value.spacing         = 6'd3;
    write_regs(value);
    for (int group = 0; group < NUM_GROUPS; group++) entries.push_back(random_entry() | 16'h0001);
    write_tables(8'd1, entries);
    wait_idle();
    earlier = abandons;
    send_scan(make_scan(8'd6, 4'b0111, 40, 3, 1'b0));
    wait_idle();
    func_stop[5] = 1'b1;
    lost         = make_scan(8'd6, 4'b0111, 300, 2, 1'b0);
    expect_outcome(lost, 1'b1);
    desc_q.push_back(lost);
    send_scan(make_scan(8'd7, 4'b0111, 25, 1, 1'b0));
    send_scan(make_scan(8'd6, 4'b0011, 20, 5, 1'b0));
    wait_idle();
    check(abandons == earlier + 1 && last_timeout_tile == 5'd5, $sformatf(
          "capture timeout: %0d abandons, tile %0d", abandons - earlier, last_timeout_tile));
    func_stop[5] = 1'b0;
    send_scan(make_scan(8'd6, 4'b1111, 33, 0, 1'b0));
    finish_phase("capture timeout");
    check(abandons == earlier + 1, "abandon with running functional clocks");
  endtask

  task automatic capture_stream(int unsigned scans);
    logic   [15:0] entries[$];
    longint        span;
    write_regs(scan_regs(2, 0, 0, '0, 0));
    for (int group = 0; group < NUM_GROUPS; group++) entries.push_back(16'hFFFF);
    write_tables(8'd1, entries);
    wait_idle();
    duty_first  = -1;
    duty_last   = -1;
    duty_active = 0;
    duty_edges  = 0;
    measuring   = 1'b1;
    for (int unsigned index = 0; index < scans; index++) begin
      send_scan(make_scan(SCAN_ID_ALL, 4'b0111, 64, (3 + 1027 * index) % WORD_COLS, 1'b1));
    end
    finish_phase("capture stream");
    measuring = 1'b0;
    span      = duty_last - duty_first + 1;
    $display("capture stream: 512 channels, D = 2, SE settle 0, C+S+U in every SCAN, duty %0.2f%%",
             100.0 * real'(duty_active) / real'(span));
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    errors          = 0;
    checks          = 0;
    cycle           = 0;
    measuring       = 1'b0;
    latency_wait    = 1'b0;
    latency_armed   = 1'b0;
    shift_edges     = 0;
    capture_edges   = 0;
    desc_gap_pct    = 0;
    payload_gap_pct = 0;
    job_ready_pct   = 100;
    regs            = REGS_RESET;
    chsel_valid     = 1'b0;
    chsel           = '0;
    scan_desc       = '0;
    payload         = '0;
    apply_reset(5);

    directed_examples();

    desc_gap_pct    = 20;
    payload_gap_pct = 30;
    job_ready_pct   = 60;
    full_width();
    random_phase("random small", 300, 512);
    random_phase("random large", 80, MAX_PAYLOAD_FRAMES * COL_BITS);

    // Reset in mid-traffic, then a write and a SCAN in the first cycles after
    fork
      forever random_step(4096);
      begin
        repeat ($urandom_range(3000, 500)) @(posedge core_clk);
        do @(posedge core_clk); while (!shift_active);
      end
    join_any
    disable fork;
    apply_reset(3);
    chsel_valid = 1'b1;
    chsel.group = 8'd7;
    chsel.entry = 16'hA5C3;
    m_entry[6]  = 16'hA5C3;
    @(posedge core_clk);
    chsel_valid <= 1'b0;
    send_scan(make_scan(8'd7, 4'b0111, 5, 1, 1'b0));
    finish_phase("after reset");

    job_ready_pct   = 100;
    desc_gap_pct    = 0;
    payload_gap_pct = 0;
    throughput("duty 512 channels", NUM_GROUPS, 16, 1'b1);
    throughput("no stall 256 channels", NUM_GROUPS / 2, 12, 1'b0);
    capture_stream(8);
    if (CFG_BUILD.has_capture) capture_timeout_phase();

    $display("%0d shift edges, %0d capture edges, %0d capture dones", shift_edges, capture_edges,
             capture_dones);
    if (CFG_BUILD.has_capture) check(capture_dones > 20, "too few capture dones");
    if (errors == 0 && checks >= MIN_CHECKS) begin
      $display("TEST PASSED (%0d checks)", checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
  end

endmodule
