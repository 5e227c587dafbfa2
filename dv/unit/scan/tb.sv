// =============================================================================
// tb.sv : scan distribution, collection and response buffer together
// =============================================================================
`timescale 1ns / 1ps
module tb;
  import ppr_pkg::*;
  import scan_tb_pkg::*;

  localparam ppr_cfg_t CFG = CFG_BUILD;
  localparam longint CORE_PS = 2560;
  localparam longint MIN_CHECKS = 200000;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int MAX_MESSAGES = 40;
  localparam int unsigned MODEL_BUDGET = 40_000;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  logic                                              core_clk;
  logic                                              core_rst_n;
  regs_t                                             regs;
  logic                                              chsel_valid;
  chsel_wr_t                                         chsel;
  sel_count_t                                        sel_count;
  logic                                              scan_idle;
  logic                                              scan_desc_valid;
  scan_desc_t                                        scan_desc;
  logic                                              scan_desc_ready;
  logic                                              payload_valid;
  colword_t                                          payload;
  logic                                              payload_ready;
  logic                                              job_valid;
  scan_job_t                                         job;
  logic                                              job_ready;
  logic                                              sample;
  logic       [GROUP_CHANS-1:0]                      sample_expected;
  logic       [GROUP_CHANS-1:0]                      sample_mask;
  logic                                              collect_idle;
  logic       [  NUM_CHANS-1:0]                      chan_clk;
  logic       [  NUM_CHANS-1:0]                      chan_scan_in;
  logic       [  NUM_CHANS-1:0]                      chan_scan_out;
  logic       [ NUM_GROUPS-1:0]                      tile_scan_en;
  logic       [ NUM_GROUPS-1:0]                      tile_scan_update;
  logic                                              shift_active;
  logic                                              collect_wr_valid;
  colword_t                                          collect_wr;
  logic                                              collect_wr_ready;
  logic                                              pay_valid;
  colword_t                                          pay;
  logic                                              pay_ready;
  logic       [            1:0]                      pay_complete;
  logic                                              pay_released;
  logic                                              compare_clear;
  logic       [  NUM_CHANS-1:0]                      cmp_fail;
  logic       [ NUM_GROUPS-1:0][FIRST_FAIL_BITS-1:0] cmp_first_fail;

  // ---------------------------------------------------------------------------
  // Functional clocks
  // ---------------------------------------------------------------------------
  // Unrelated periods from 600 MHz down and unrelated phases, one per tile
  logic       [ NUM_GROUPS-1:0]                      func_clk;
  logic       [ NUM_GROUPS-1:0]                      func_rst_n;
  logic                                              capture_done;
  logic                                              scan_abandon;
  logic                                              capture_timeout;
  logic       [            4:0]                      timeout_tile;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_func_clock
    localparam realtime HALF_PERIOD = 0.8335ns + group * 0.0173ns;
    initial begin
      func_clk[group] = 1'b0;
      #(group * 0.113ns);
      forever #(HALF_PERIOD) func_clk[group] = !func_clk[group];
    end
  end

  initial begin
    func_rst_n = '0;
    #20ns func_rst_n = '1;
  end

  ppr_scan_dist #(
      .CFG(CFG)
  ) u_scan_dist (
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

  ppr_scan_collect #(
      .CFG(CFG)
  ) u_scan_collect (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .regs           (regs),
      .job_valid      (job_valid),
      .job            (job),
      .job_ready      (job_ready),
      .sample         (sample),
      .chan_scan_out  (chan_scan_out),
      .sample_expected(sample_expected),
      .sample_mask    (sample_mask),
      .wr_valid       (collect_wr_valid),
      .wr             (collect_wr),
      .wr_ready       (collect_wr_ready),
      .collect_idle   (collect_idle),
      .released       (pay_released),
      .compare_clear  (compare_clear),
      .cmp_fail       (cmp_fail),
      .cmp_first_fail (cmp_first_fail)
  );

  ppr_resp_buffer #(
      .CFG(CFG)
  ) u_resp_buffer (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .wr_valid  (collect_wr_valid),
      .wr        (collect_wr),
      .wr_ready  (collect_wr_ready),
      .rd_valid  (pay_valid),
      .rd        (pay),
      .rd_ready  (pay_ready),
      .complete  (pay_complete),
      .released  (pay_released)
  );

  initial begin
    core_clk = 1'b0;
    forever #1.28 core_clk = !core_clk;
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int unsigned errors;
  longint      checks;
  longint      cycle;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_MESSAGES) $error("%0t: %s", $realtime, msg);
  endfunction

  function automatic void check(logic ok, string msg);
    checks++;
    if (ok !== 1'b1) fail(msg);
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
  // Tables, registers and chains as the SCANs issued so far leave them, and
  // the events every channel and tile must still see, in order.
  entries_t                      m_entry;
  logic        [GROUP_CHANS-1:0] m_bcast;
  scan_chain                     model_chain     [ NUM_CHANS];
  int                            exp_q           [ NUM_CHANS] [$];
  scan_chain                     exp_latch       [ NUM_CHANS] [$];
  scan_txn                       desc_q          [         $];
  scan_txn                       resp_q          [         $];
  colword_t                      beat_q          [         $];
  string                         scan_name       [         $];
  logic        [   COL_BITS-1:0] got_cols        [int]        [$];
  bit                            keep_cols       [int];
  int unsigned                   scan_count;
  int unsigned                   resp_expected;
  int unsigned                   resp_written;
  int                            desc_gap_pct;
  int                            payload_gap_pct;
  int                            read_pct;
  bit                            read_stall;
  logic                          in_reset;
  longint                        grid_ps;

  // Compare results as the reference chains give them
  bit                            m_fail          [ NUM_CHANS];
  bit                            m_found         [NUM_GROUPS];
  int unsigned                   m_first         [NUM_GROUPS];
  int unsigned                   stat_compared   [         3];
  longint                        stat_misses;
  int unsigned                   cmp_flip_pct;
  int unsigned                   cmp_unmask_pct;

  // Coverage
  int unsigned                   stat_group;
  int unsigned                   stat_all;
  int unsigned                   stat_bcast;
  int unsigned                   stat_one_chan;
  int unsigned                   stat_full_width;
  int unsigned                   stat_one_shift;
  int unsigned                   stat_no_shift;
  int unsigned                   stat_capture;
  int unsigned                   stat_update;
  int unsigned                   stat_round_set;
  int unsigned                   stat_max_frames;
  int unsigned                   stat_ilv        [         4];
  longint                        job_holds;
  longint                        write_holds;
  int unsigned                   complete_max;

  function automatic longint scan_ps();
    return CORE_PS * longint'(regs.divider < 2 ? 2 : regs.divider);
  endfunction

  function automatic int token(int unsigned scan, int event_kind);
    return int'(scan) * 4 + event_kind;
  endfunction

  function automatic string token_text(int value);
    string kinds[4] = '{"shift 0", "shift 1", "capture", "update"};
    if (value < 0) return "none";
    return $sformatf("%s of %s", kinds[value%4], scan_name[value/4]);
  endfunction

  // ---------------------------------------------------------------------------
  // Compare model
  // ---------------------------------------------------------------------------
  // Tile against tile compares each channel with the same channel of the
  // reference tile. Expected and mask takes the reference tile's scan-out as
  // the expected data, inverted where the SCAN asks for a fault, and writes
  // it with the mask into the payload before the payload is sent.
  function automatic void compare_miss(int unsigned chan, int unsigned shift);
    int unsigned group;
    group = chan / GROUP_CHANS;
    stat_misses++;
    m_fail[chan] = 1'b1;
    if (!m_found[group]) begin
      m_found[group] = 1'b1;
      m_first[group] = shift;
    end
  endfunction

  function automatic void compare_shift(scan_txn txn, int unsigned shift, bit outs[int]);
    bit expected[int];
    bit mask[int];
    foreach (txn.slots[slot]) begin
      int key;
      key = int'(shift * GROUP_CHANS + slot);
      expected[slot] = outs[txn.slots[slot]];
      mask[slot] = 1'b1;
      if (txn.compare == 2) begin
        if (txn.flip.exists(key) || $urandom_range(99) < txn.flip_pct)
          expected[slot] = !expected[slot];
        if (txn.unmask.exists(key) || $urandom_range(99) < txn.unmask_pct) mask[slot] = 1'b0;
        txn.set_payload_bit(txn.payload_index(slot, shift, 1), expected[slot]);
        txn.set_payload_bit(txn.payload_index(slot, shift, 2), mask[slot]);
      end
    end
    foreach (txn.chans[index]) begin
      int unsigned chan;
      int unsigned slot;
      chan = txn.chans[index];
      slot = txn.chan_slot[index];
      if (mask[slot] && outs[chan] != expected[slot]) compare_miss(chan, shift);
    end
  endfunction

  function automatic void compare_clear_model();
    foreach (m_fail[chan]) m_fail[chan] = 1'b0;
    foreach (m_found[group]) begin
      m_found[group] = 1'b0;
      m_first[group] = 0;
    end
  endfunction

  // Every flag and first failing shift against the model, with the engine idle
  function automatic void check_compare(string name);
    int unsigned differ;
    differ = 0;
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      if (cmp_fail[chan] !== m_fail[chan]) begin
        differ++;
        if (differ <= 4) begin
          fail($sformatf(
               "%s: fail flag of chan %0d is %b, want %b", name, chan, cmp_fail[chan], m_fail[chan]
               ));
        end
      end
    end
    checks++;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic [FIRST_FAIL_BITS-1:0] want;
      want = m_found[group] ? FIRST_FAIL_BITS'(m_first[group]) : '1;
      check(cmp_first_fail[group] === want, $sformatf(
            "%s: first failing shift of tile %0d is %0h, want %0h",
            name,
            group + 1,
            cmp_first_fail[group],
            want
            ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected events of one SCAN
  // ---------------------------------------------------------------------------
  // The reference chains run the SCAN: capture inverts every selected chain,
  // each shift returns the bit at scan-out and takes the payload bit of its
  // slot, and update latches every chain of a participating tile. The
  // samples of the slot channels form the SCANR payload.
  function automatic void expect_scan(scan_txn txn);
    txn.index = scan_count++;
    scan_name.push_back(txn.describe());
    if (txn.desc.icsu[ICSU_C]) begin
      foreach (txn.chans[index]) begin
        exp_q[txn.chans[index]].push_back(token(txn.index, EVENT_CAPTURE));
        model_chain[txn.chans[index]].invert();
      end
    end
    for (int unsigned shift = 0; shift < txn.desc.cycles; shift++) begin
      bit outs[int];
      foreach (txn.chans[index]) begin
        int unsigned chan;
        int unsigned slot;
        bit          data_in;
        bit          data_out;
        chan       = txn.chans[index];
        slot       = txn.chan_slot[index];
        data_in    = txn.shift_bit(slot, shift);
        data_out   = model_chain[chan].shift(data_in);
        outs[chan] = data_out;
        exp_q[chan].push_back(token(txn.index, data_in ? EVENT_ONE : EVENT_ZERO));
        if (chan == txn.slots[slot]) txn.set_response_bit(slot, shift, data_out);
      end
      if (txn.compare != 0) compare_shift(txn, shift, outs);
    end
    if (txn.compare != 0) stat_compared[txn.compare]++;
    if (txn.desc.icsu[ICSU_U]) begin
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (txn.tiles[chan/GROUP_CHANS]) begin
          exp_q[chan].push_back(token(txn.index, EVENT_UPDATE));
          exp_latch[chan].push_back(model_chain[chan].clone());
        end
      end
    end
    if (txn.desc.cycles != 0) begin
      resp_q.push_back(txn);
      resp_expected++;
    end
    desc_q.push_back(txn);
  endfunction

  function automatic scan_txn make_scan(logic [7:0] id, logic [3:0] icsu, int unsigned shifts,
                                        int unsigned start_col, bit zero_pad);
    scan_txn txn;
    txn = new();
    txn.select(m_entry, m_bcast, regs.group_set, id);
    txn.build(id, icsu, shifts, regs.ilv, regs.round_bits, start_col, zero_pad,
              CFG.has_compare ? regs.compare_mode : 0);
    txn.flip_pct   = cmp_flip_pct;
    txn.unmask_pct = cmp_unmask_pct;
    return txn;
  endfunction

  function automatic void tally(scan_txn txn);
    if (txn.desc.id == SCAN_ID_ALL) stat_all++;
    else if (txn.desc.id == SCAN_ID_BCAST) stat_bcast++;
    else stat_group++;
    if (txn.slots.size() == 1) stat_one_chan++;
    if (txn.chans.size() == NUM_CHANS) stat_full_width++;
    if (txn.desc.icsu[ICSU_C]) stat_capture++;
    if (txn.desc.icsu[ICSU_U]) stat_update++;
    if (txn.desc.cycles == 0) begin
      stat_no_shift++;
      return;
    end
    if (txn.desc.cycles == 1) stat_one_shift++;
    if (regs.round_bits != 0) stat_round_set++;
    if (txn.desc.frames == MAX_PAYLOAD_FRAMES) stat_max_frames++;
    stat_ilv[regs.ilv]++;
  endfunction

  function automatic void send_scan(scan_txn txn);
    tally(txn);
    expect_scan(txn);
  endfunction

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
        for (int unsigned index = 0;; index++) begin
          bit done;
          if (desc_txn.cols.size() == 0) break;
          beat_q.push_back(desc_txn.payload_beat(index, done));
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
    end else if (!payload_valid || payload_ready) begin
      if (beat_q.size() != 0 && $urandom_range(99) >= payload_gap_pct) begin
        payload       <= beat_q.pop_front();
        payload_valid <= 1'b1;
      end else begin
        payload_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response reader
  // ---------------------------------------------------------------------------
  int unsigned rd_beat;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pay_ready <= 1'b0;
      rd_beat = 0;
    end else begin
      if (pay_valid && pay_ready) begin
        if (resp_q.size() == 0) begin
          fail("response buffer delivered a beat with no SCAN expecting it");
        end else begin
          scan_txn  txn;
          colword_t want;
          txn  = resp_q[0];
          want = txn.response_beat(rd_beat);
          check(pay.first == want.first && pay.last == want.last && pay.col_valid == want.col_valid,
                $sformatf(
                "%s: response beat %0d first %0b last %0b cols %b, want %0b %0b %b",
                txn.describe(),
                rd_beat,
                pay.first,
                pay.last,
                pay.col_valid,
                want.first,
                want.last,
                want.col_valid
                ));
          for (int col = 0; col < WORD_COLS; col++) begin
            if (!want.col_valid[col]) continue;
            check(pay.data[col*COL_BITS+:COL_BITS] == want.data[col*COL_BITS+:COL_BITS], $sformatf(
                  "%s: response column %0d is %08h, want %08h",
                  txn.describe(),
                  rd_beat * WORD_COLS + col,
                  pay.data[col*COL_BITS+:COL_BITS],
                  want.data[col*COL_BITS+:COL_BITS]
                  ));
            if (keep_cols.exists(txn.index))
              got_cols[txn.index].push_back(pay.data[col*COL_BITS+:COL_BITS]);
          end
          rd_beat++;
          if (pay.last || rd_beat == txn.response_beats()) begin
            check(pay.last && rd_beat == txn.response_beats(), $sformatf(
                  "%s: response ended after %0d beats, want %0d",
                  txn.describe(),
                  rd_beat,
                  txn.response_beats()
                  ));
            void'(resp_q.pop_front());
            rd_beat = 0;
          end
        end
      end
      pay_ready <= !read_stall && $urandom_range(99) < read_pct;
    end
  end

  // Collector writes and back-pressure
  int unsigned sample_fifo_peak;

  always @(posedge core_clk) begin
    if (core_rst_n && !in_reset) begin
      if (u_scan_collect.fifo_count > sample_fifo_peak)
        sample_fifo_peak = u_scan_collect.fifo_count;
      if (collect_wr_valid && collect_wr_ready && collect_wr.last) resp_written++;
      if (collect_wr_valid && !collect_wr_ready) write_holds++;
      if (job_valid && !job_ready) job_holds++;
      if (pay_complete > complete_max) complete_max = pay_complete;
    end
  end

  // ---------------------------------------------------------------------------
  // Behavioural chains
  // ---------------------------------------------------------------------------
  // A chain flop samples scan enable and scan-in at the rising chan_clk and
  // its output follows 100 ps later, so an edge and a change of scan enable
  // in one time step act as on silicon.
  scan_chain                  chain         [ NUM_CHANS];
  longint                     data_change_ps[ NUM_CHANS];
  longint                     rise_ps       [ NUM_CHANS];
  logic      [NUM_GROUPS-1:0] scan_en_held;
  longint                     se_fall_ps    [NUM_GROUPS];
  longint                     se_rise_ps    [NUM_GROUPS];
  longint                     se_settle_ps  [NUM_GROUPS];
  longint                     update_rise_ps[NUM_GROUPS];
  longint                     shift_edges;
  longint                     capture_edges;
  int                         watch_chan;
  longint                     watch_ps      [         $];

  function automatic void chain_edge(int chan, logic shift_en, logic data_in);
    int     group;
    int     got;
    longint now;
    if (in_reset) return;
    now   = now_ps();
    group = chan / GROUP_CHANS;
    check(now - data_change_ps[chan] >= CORE_PS, $sformatf(
          "chan %0d: scan_in changed %0d ps before the edge", chan, now - data_change_ps[chan]));
    // Capture pulses come from the functional clock when the controllers are built
    if (shift_en || !CFG.has_capture) begin
      if (grid_ps < 0) grid_ps = now;
      check((now - grid_ps) % scan_ps() == 0, $sformatf(
            "chan %0d: edge %0d ps off the scan clock grid", chan, (now - grid_ps) % scan_ps()));
    end
    if (shift_en) begin
      got = data_in ? EVENT_ONE : EVENT_ZERO;
      shift_edges++;
      if (chan == watch_chan) watch_ps.push_back(now);
      if (se_rise_ps[group] >= 0) begin
        check(now - se_rise_ps[group] >= se_settle_ps[group], $sformatf(
              "tile %0d: shift %0d ps after scan enable rose", group + 1, now - se_rise_ps[group]));
      end
    end else begin
      got = EVENT_CAPTURE;
      capture_edges++;
      check(now - se_fall_ps[group] >= se_settle_ps[group], $sformatf(
            "tile %0d: capture %0d ps after scan enable fell", group + 1, now - se_fall_ps[group]));
    end
    rise_ps[chan] = now;
    if (exp_q[chan].size() == 0) begin
      fail($sformatf(
           "chan %0d: %s edge with no event expected",
           chan,
           got == EVENT_CAPTURE ? "capture" : "shift"
           ));
    end else begin
      int want;
      want = exp_q[chan].pop_front();
      check(got == want % 4, $sformatf(
            "chan %0d: edge gave %0d, want %s (%0d events left)",
            chan,
            got,
            token_text(
                want
            ),
            exp_q[chan].size()
            ));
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

  // Scan enable may fall only for a tile whose next edge is a capture,
  // possibly behind the update of the SCAN before.
  function automatic bit capture_next(int group);
    for (int chan = group * GROUP_CHANS; chan < (group + 1) * GROUP_CHANS; chan++) begin
      foreach (exp_q[chan][index]) begin
        if (exp_q[chan][index] % 4 == EVENT_CAPTURE) return 1'b1;
        if (exp_q[chan][index] % 4 != EVENT_UPDATE) break;
      end
    end
    return 1'b0;
  endfunction

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_chain
    always @(posedge chan_clk[chan]) begin
      logic shift_en;
      logic data_in;
      shift_en = scan_en_held[chan/GROUP_CHANS];
      data_in  = chan_scan_in[chan];
      chain_edge(chan, shift_en, data_in);
      #0.1;
      if (shift_en) void'(chain[chan].shift(data_in));
      else chain[chan].invert();
      chan_scan_out[chan] = chain[chan].head();
    end

    always @(chan_scan_in[chan]) chain_data(chan);
  end

  // Update latches and scan enable per tile
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_tile
    always @(tile_scan_en[group]) begin
      if (tile_scan_en[group]) se_rise_ps[group] = now_ps();
      else se_fall_ps[group] = now_ps();
      se_settle_ps[group] = longint'(regs.se_settle) * scan_ps();
      if (!tile_scan_en[group] && !in_reset) begin
        check(capture_next(group), $sformatf(
              "tile %0d: scan enable fell with no capture due", group + 1));
      end
      scan_en_held[group] <= #0.01 tile_scan_en[group];
    end

    always @(posedge tile_scan_update[group]) begin
      if (!in_reset) begin
        update_rise_ps[group] = now_ps();
        for (int chan = group * GROUP_CHANS; chan < (group + 1) * GROUP_CHANS; chan++) begin
          if (exp_q[chan].size() == 0) begin
            fail($sformatf("tile %0d: update with no event expected", group + 1));
            break;
          end else begin
            int want;
            want = exp_q[chan].pop_front();
            check(want % 4 == EVENT_UPDATE, $sformatf(
                  "chan %0d: update, want %s", chan, token_text(want)));
            if (want % 4 == EVENT_UPDATE) begin
              scan_chain latched;
              latched = exp_latch[chan].pop_front();
              check(chain[chan].same(latched), $sformatf(
                    "chan %0d: update of %s latched %s, want %s",
                    chan,
                    scan_name[want/4],
                    chain[chan].image(),
                    latched.image()
                    ));
            end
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
  // Tables, registers and chains
  // ---------------------------------------------------------------------------
  task automatic wait_drained();
    while (desc_q.size() != 0 || desc_txn != null || beat_q.size() != 0 || payload_valid) begin
      @(posedge core_clk);
    end
  endtask

  // scan_idle high must mean that every SCAN has left the chains and the
  // collector.
  task automatic wait_idle();
    int pending;
    wait_drained();
    do @(posedge core_clk); while (!scan_idle);
    pending = 0;
    for (int chan = 0; chan < NUM_CHANS; chan++) pending += exp_q[chan].size();
    check(pending == 0 && resp_written == resp_expected, $sformatf(
          "scan_idle with %0d chain events and %0d payloads outstanding",
          pending,
          resp_expected - resp_written
          ));
  endtask

  task automatic write_tables(logic [7:0] group, logic [15:0] entries[$]);
    wait_idle();
    foreach (entries[index]) begin
      chsel_valid <= 1'b1;
      chsel.group <= group + 8'(index);
      chsel.entry <= entries[index];
      if (group == GROUP_BCAST) m_bcast = entries[index];
      else m_entry[group+index-1] = entries[index];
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

  function automatic regs_t scan_regs(int unsigned divider, int unsigned ilv,
                                      int unsigned round_bits, logic [NUM_GROUPS-1:0] group_set,
                                      int unsigned se_settle);
    regs_t value;
    value              = REGS_RESET;
    value.divider      = 4'(divider);
    value.ilv          = 2'(ilv);
    value.round_bits   = ROUND_BITS_W'(round_bits);
    value.group_set    = group_set;
    value.se_settle    = 4'(se_settle);
    value.compare_mode = regs.compare_mode;
    return value;
  endfunction

  // A MODE write clears the results, as the register file does
  task automatic write_mode(int unsigned mode);
    wait_idle();
    regs.compare_mode <= 2'(mode);
    compare_clear     <= 1'b1;
    @(posedge core_clk);
    compare_clear <= 1'b0;
    compare_clear_model();
    @(posedge core_clk);
  endtask

  // A new chain of the given length with random content, only while idle
  task automatic set_chain(int chan, int unsigned length);
    wait_idle();
    chain[chan]         = new(length);
    model_chain[chan]   = chain[chan].clone();
    chan_scan_out[chan] = chain[chan].head();
  endtask

  function automatic int unsigned random_length();
    case ($urandom_range(
        9
    ))
      0: return 1;
      1: return $urandom_range(300, 100);
      default: return $urandom_range(64, 2);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Phase end
  // ---------------------------------------------------------------------------
  // Every event seen, every payload read, and every chain as the model says
  task automatic finish_phase(string name);
    int pending;
    int latches;
    int differ;
    read_stall = 1'b0;
    wait_idle();
    while (resp_q.size() != 0) @(posedge core_clk);
    repeat (8) @(posedge core_clk);
    pending = 0;
    latches = 0;
    differ  = 0;
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      pending += exp_q[chan].size();
      latches += exp_latch[chan].size();
      if (!chain[chan].same(model_chain[chan])) begin
        differ++;
        if (differ <= 4) begin
          fail($sformatf(
               "%s: chan %0d holds %s, want %s",
               name,
               chan,
               chain[chan].image(),
               model_chain[chan].image()
               ));
        end
      end
    end
    check(pending == 0 && latches == 0, $sformatf(
          "%s: %0d chain events and %0d updates missing", name, pending, latches));
    check(differ == 0, $sformatf("%s: %0d chains differ from the model", name, differ));
    check(tile_scan_en == '1 && tile_scan_update == '0, $sformatf("%s: tiles not released", name));
    check(!pay_valid && pay_complete == '0 && collect_idle, $sformatf(
          "%s: response buffer or collector not empty", name));
    check_compare(name);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      check(sel_count.group[group] == $countones(m_entry[group]), $sformatf(
            "%s: count of group %0d", name, group + 1));
    end
    check(sel_count.bcast == $countones(m_bcast) && sel_count.all == $countones(m_entry), $sformatf(
          "%s: broadcast or total count", name));
    $display("%s: done at cycle %0d, %0d SCANs, %0d checks, %0d errors", name, cycle, scan_count,
             checks, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Draft examples
  // ---------------------------------------------------------------------------
  // Select 0b1111 and 0b0111 with round size 4, interleave 1 and 3 cycles,
  // then CH0 of 32 bits and CH3 of 33 bits as 32 cycles on 0x0009 and one on
  // 0x0008. The first pass shifts only and is checked against the bits the
  // draft names. The second sets C and U and sends each SCAN twice back to
  // back.
  task automatic draft_examples();
    logic    [15:0] entries   [$];
    scan_txn        txn;
    scan_txn        first;
    scan_txn        second;
    scan_txn        select_txn[2];
    bit             prior     [2] [4][$];
    bit             start0    [$];
    bit             start3    [$];
    logic    [ 3:0] icsu;

    for (int pass = 0; pass < 2; pass++) begin
      icsu = pass == 0 ? 4'b0010 : 4'b0111;
      for (int chan = 0; chan < 4; chan++) set_chain(chan, $urandom_range(12, 4));
      write_regs(scan_regs(2, 0, 4, '0, 2));

      // 0b1111 and 0b0111
      for (int example = 0; example < 2; example++) begin
        entries = '{example == 0 ? 16'b1111 : 16'b0111};
        write_tables(8'd1, entries);
        for (int chan = 0; chan < 4; chan++) prior[example][chan] = chain[chan].bits;
        repeat (pass + 1) begin
          txn = make_scan(8'd1, icsu, 3, 3 + 2 * example, 1'b1);
          check(txn.desc.frames == 1 && txn.round_bits == 4 && txn.slots.size() == 4 - example,
                "model: layout of the select example");
          for (int chan = 0; chan < 4 - example; chan++) begin
            for (int shift = 0; shift < 3; shift++) begin
              check(txn.layout_index(chan, shift) == 4 * shift + chan,
                    "model: payload bit of the select example");
            end
          end
          if (pass == 0) begin
            keep_cols[scan_count] = 1'b1;
            select_txn[example]   = txn;
          end
          send_scan(txn);
        end
        wait_idle();

        // Channel c + 1 of the draft takes bits c, c + 4 and c + 8
        if (pass != 0) continue;
        for (int chan = 0; chan < 4 - example; chan++) begin
          int unsigned length;
          length = chain[chan].bits.size();
          for (int shift = 0; shift < 3; shift++) begin
            check(chain[chan].bits[length-3+shift] == txn.payload_bit(4 * shift + chan), $sformatf(
                  "draft select %04b: chan %0d did not take payload bit %0d as shift %0d",
                  example == 0 ? 4'b1111 : 4'b0111,
                  chan,
                  4 * shift + chan,
                  shift
                  ));
          end
        end
      end

      // CH0 of 32 bits and CH3 of 33 bits
      write_regs(scan_regs(2, 0, 0, '0, 2));
      set_chain(0, 32);
      set_chain(3, 33);
      start0  = chain[0].bits;
      start3  = chain[3].bits;
      entries = '{16'h0009};
      write_tables(8'd1, entries);
      first = make_scan(8'd1, icsu, 32, 0, 1'b1);
      check(first.desc.frames == 2 && first.round_bits == 2, "model: layout of the 0x0009 SCAN");
      keep_cols[scan_count] = 1'b1;
      send_scan(first);
      entries = '{16'h0008};
      write_tables(8'd1, entries);
      second = make_scan(8'd1, icsu, 1, 2, 1'b1);
      check(second.desc.frames == 1 && second.round_bits == 1, "model: layout of the 0x0008 SCAN");
      keep_cols[scan_count] = 1'b1;
      send_scan(second);
      finish_phase(pass == 0 ? "draft examples, shift only" : "draft examples, C and U");
      if (pass != 0) continue;

      // SCANR bits of the select examples from the chains before each SCAN
      for (int example = 0; example < 2; example++) begin
        logic [COL_BITS-1:0] col;
        col = got_cols[select_txn[example].index].size() == 1 ?
            got_cols[select_txn[example].index][0] : 'x;
        for (int shift = 0; shift < 3; shift++) begin
          for (int slot = 0; slot < 4; slot++) begin
            logic want;
            want = slot < 4 - example ? prior[example][slot][shift] : 1'b0;
            check(col[4*shift+slot] === want, $sformatf(
                  "draft select %04b: SCANR bit %0d is %b, want %b",
                  example == 0 ? 4'b1111 : 4'b0111,
                  4 * shift + slot,
                  col[4*shift+slot],
                  want
                  ));
          end
        end
      end

      // Both chains read out whole and loaded whole
      check(got_cols[first.index].size() == 2 && got_cols[second.index].size() == 1,
            "draft CH0/CH3: SCANR column counts");
      if (got_cols[first.index].size() == 2 && got_cols[second.index].size() == 1) begin
        for (int shift = 0; shift < 32; shift++) begin
          check(
              got_cols[first.index][shift/16][2*(shift%16)] == start0[shift] &&
                got_cols[first.index][shift/16][2*(shift%16)+1] == start3[shift],
              $sformatf(
              "draft CH0/CH3: SCANR bits %0d and %0d are not bit %0d of the chains",
              2 * shift,
              2 * shift + 1,
              shift
              ));
        end
        check(got_cols[second.index][0] == {31'd0, start3[32]},
              "draft CH0/CH3: second SCANR is not the last bit of CH3");
      end
      for (int shift = 0; shift < 32; shift++) begin
        check(chain[0].bits[shift] == first.payload_bit(2 * shift
              ) && chain[3].bits[shift] == first.payload_bit(2 * shift + 1), $sformatf(
              "draft CH0/CH3: chain bit %0d not loaded from the 0x0009 payload", shift));
      end
      check(chain[3].bits[32] == second.payload_bit(0),
            "draft CH0/CH3: last bit of CH3 not loaded from the 0x0008 payload");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back SCANs
  // ---------------------------------------------------------------------------
  // Shift-only SCANs on one group follow each other with no gap, so the
  // watched channel shifts on every scan cycle from the first edge to the
  // last. SCANs with C and U are only reported.
  task automatic back_to_back(string name, int unsigned scans, int unsigned min_shifts,
                              int unsigned max_shifts, logic [3:0] icsu, bit gapless,
                              int unsigned divider, int unsigned ilv, logic [15:0] entry,
                              int unsigned round_bits = 0);
    logic        [15:0] entries[$];
    int unsigned        group;
    int unsigned        total;
    int unsigned        gaps;
    longint             period;
    longint             widest;
    group   = $urandom_range(NUM_GROUPS, 1);
    entries = '{entry};
    write_regs(scan_regs(divider, ilv, round_bits, regs.group_set, 2));
    write_tables(8'(group), entries);
    wait_idle();
    for (int chan = 0; chan < GROUP_CHANS; chan++) begin
      if (entries[0][chan]) watch_chan = (group - 1) * GROUP_CHANS + chan;
    end
    watch_ps.delete();
    total = 0;
    for (int unsigned index = 0; index < scans; index++) begin
      scan_txn txn;
      txn = make_scan(
          8'(group),
          icsu,
          $urandom_range(
              max_shifts, min_shifts
          ),
          $urandom_range(
              WORD_COLS - 1
          ),
          1'b0
      );
      total += txn.desc.cycles;
      send_scan(txn);
    end
    finish_phase(name);
    period = scan_ps();
    gaps   = 0;
    widest = period;
    for (int index = 1; index < watch_ps.size(); index++) begin
      if (watch_ps[index] - watch_ps[index-1] != period) gaps++;
      if (watch_ps[index] - watch_ps[index-1] > widest)
        widest = watch_ps[index] - watch_ps[index-1];
    end
    check(watch_ps.size() == total, $sformatf(
          "%s: watched channel shifted %0d times, want %0d", name, watch_ps.size(), total));
    if (gapless) begin
      check(gaps == 0, $sformatf(
            "%s: %0d gaps between shift edges, edges up to %0d core cycles apart",
            name,
            gaps,
            widest / CORE_PS
            ));
    end
    $display(
        "%s: %0d SCANs, D %0d, I %0d, N %0d, R %0d, %0d shifts, %0d gaps, widest %0d core cycles",
        name, scans, divider, 1 << ilv, $countones(entry), round_bits, total, gaps,
        widest / CORE_PS);
    watch_chan = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Every channel
  // ---------------------------------------------------------------------------
  // All 512 channels by 0xFF and by broadcast to every tile, each interleave
  // with the smallest and the largest round, then one SCAN of 1,024 frames.
  task automatic full_width();
    logic [15:0] entries[$];
    for (int group = 0; group < NUM_GROUPS; group++) entries.push_back(16'hFFFF);
    write_tables(8'd1, entries);
    entries = '{16'hFFFF};
    write_tables(GROUP_BCAST, entries);
    for (int unsigned ilv = 0; ilv < 4; ilv++) begin
      for (int unsigned big = 0; big < 2; big++) begin
        write_regs(scan_regs(
                   $urandom_range(3, 2), ilv, big ? MAX_ROUND_BITS : 0, '1, $urandom_range(3, 1)));
        repeat (2) begin
          send_scan(make_scan(
                    $urandom_range(
                        3
                    ) == 0 ? SCAN_ID_BCAST : SCAN_ID_ALL,
                    {
                      1'b0, 1'($urandom()), 1'b1, 1'($urandom())
                    },
                    $urandom_range(
                        1
                    ) ? 1 : $urandom_range(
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
    write_regs(scan_regs(2, 0, 0, '1, 2));
    send_scan(make_scan(SCAN_ID_ALL, 4'b0010, MAX_PAYLOAD_FRAMES * COL_BITS / NUM_CHANS, 5, 1'b0));
    finish_phase("all 512 channels");
  endtask

  // ---------------------------------------------------------------------------
  // Random steps
  // ---------------------------------------------------------------------------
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
    if ($urandom_range(4) == 0) begin
      entries = '{random_entry()};
      write_tables(GROUP_BCAST, entries);
    end else begin
      group = $urandom_range(NUM_GROUPS, 1);
      count = $urandom_range(1) ? 1 : $urandom_range(NUM_GROUPS - group + 1, 1);
      for (int index = 0; index < count; index++) entries.push_back(random_entry());
      write_tables(8'(group), entries);
    end
  endtask

  task automatic random_regs();
    int unsigned dividers[] = '{2, 2, 2, 3, 4, 5, 7};
    int unsigned round_bits;
    logic [NUM_GROUPS-1:0] group_set;
    round_bits = $urandom_range(2) == 0 ? $urandom_range(MAX_ROUND_BITS, 1) : 0;
    if ($urandom_range(1) && round_bits > 64) round_bits = $urandom_range(64, 1);
    group_set = $urandom_range(1) ? NUM_GROUPS'($urandom()) & NUM_GROUPS'($urandom()) :
        NUM_GROUPS'(1) << $urandom_range(NUM_GROUPS - 1);
    write_regs(scan_regs(
               dividers[$urandom_range(
                   dividers.size()-1
               )],
               $urandom_range(
                   3
               ),
               round_bits,
               group_set,
               $urandom_range(
                   3, 1)
               ));
  endtask

  task automatic random_chains();
    repeat ($urandom_range(8, 1)) set_chain($urandom_range(NUM_CHANS - 1), random_length());
  endtask

  // A SCAN on a target that the layout in force allows
  task automatic random_scan(int unsigned max_bits, int unsigned max_shifts_cap);
    logic        [7:0] ids        [$];
    logic        [7:0] id;
    logic        [3:0] icsu;
    scan_txn           probe;
    int unsigned       interleave;
    int unsigned       round_bits;
    int unsigned       max_shifts;
    int unsigned       shifts;
    interleave = 1 << regs.ilv;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (m_entry[group] != 0) ids.push_back(8'(group + 1));
    end
    if (m_entry != 0) ids.push_back(SCAN_ID_ALL);
    if (m_bcast != 0 && regs.group_set != 0) ids.push_back(SCAN_ID_BCAST);
    for (int index = ids.size() - 1; index >= 0; index--) begin
      probe = new();
      probe.select(m_entry, m_bcast, regs.group_set, ids[index]);
      if (regs.round_bits != 0 && probe.slots.size() * interleave > regs.round_bits)
        ids.delete(index);
    end
    if (ids.size() == 0) return;
    id = ids[$urandom_range(ids.size()-1)];
    if ($urandom_range(2) == 0) begin
      foreach (ids[index])
      if (ids[index] == SCAN_ID_ALL || ids[index] == SCAN_ID_BCAST) id = ids[index];
    end
    probe = new();
    probe.select(m_entry, m_bcast, regs.group_set, id);
    round_bits = regs.round_bits != 0 ? regs.round_bits : probe.slots.size() * interleave;
    max_shifts = (max_bits / round_bits) * interleave;
    if (max_shifts > max_shifts_cap) max_shifts = max_shifts_cap;
    if (max_shifts > MODEL_BUDGET / probe.chans.size())
      max_shifts = MODEL_BUDGET / probe.chans.size();
    if (max_shifts == 0) max_shifts = 1;
    case ($urandom_range(
        9
    ))
      0: shifts = 1;
      1: shifts = max_shifts;
      2: shifts = $urandom_range(3, 1);
      default: shifts = $urandom_range(max_shifts < 64 ? max_shifts : 64, 1);
    endcase
    icsu = $urandom_range(1) == 0 ? 4'($urandom()) & 4'b0111 : 4'b0010;
    icsu[ICSU_S] = $urandom_range(7) != 0;
    send_scan(make_scan(id, icsu, shifts, $urandom_range(WORD_COLS - 1), $urandom_range(3) == 0));
  endtask

  task automatic random_step(int unsigned max_bits, int unsigned max_shifts_cap);
    case ($urandom_range(
        19
    ))
      0, 1: random_tables();
      2: begin
        random_regs();
        if (CFG.has_compare && $urandom_range(2) == 0) write_mode($urandom_range(3));
      end
      3: random_chains();
      default: random_scan(max_bits, max_shifts_cap);
    endcase
  endtask

  task automatic random_phase(string name, int unsigned steps, int unsigned max_bits,
                              int unsigned max_shifts_cap);
    for (int unsigned step = 0; step < steps; step++) random_step(max_bits, max_shifts_cap);
    finish_phase(name);
  endtask

  // ---------------------------------------------------------------------------
  // Broadcast compare
  // ---------------------------------------------------------------------------
  // Every broadcast channel starts with the same content in every tile, so
  // only the faults placed in one tile's chain can make a tile differ.
  task automatic mirror_chains(int unsigned length);
    scan_chain base;
    wait_idle();
    for (int chan = 0; chan < GROUP_CHANS; chan++) begin
      base = new(length);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        chain[group*GROUP_CHANS+chan]         = base.clone();
        model_chain[group*GROUP_CHANS+chan]   = base.clone();
        chan_scan_out[group*GROUP_CHANS+chan] = base.head();
      end
    end
  endtask

  // A fault at index k of a chain leaves it at shift k of the next SCAN
  task automatic place_fault(int unsigned group, int unsigned chan, int unsigned index);
    wait_idle();
    chain[group*GROUP_CHANS+chan].bits[index] ^= 1'b1;
    model_chain[group*GROUP_CHANS+chan].bits[index] ^= 1'b1;
    chan_scan_out[group*GROUP_CHANS+chan] = chain[group*GROUP_CHANS+chan].head();
  endtask

  function automatic void expect_first(string name, int unsigned group, int shift);
    logic [FIRST_FAIL_BITS-1:0] want;
    want = shift < 0 ? '1 : FIRST_FAIL_BITS'(shift);
    check(m_found[group] == (shift >= 0) && (shift < 0 || m_first[group] == shift), $sformatf(
          "%s: model gives tile %0d first fail %0d, the fault says %0d",
          name,
          group + 1,
          m_found[group] ? int'(m_first[group]) : -1,
          shift
          ));
    check(cmp_first_fail[group] === want, $sformatf(
          "%s: tile %0d first failing shift %0h, want %0h",
          name,
          group + 1,
          cmp_first_fail[group],
          want
          ));
  endfunction

  task automatic compare_directed();
    logic        [NUM_GROUPS-1:0] tiles;
    logic        [          15:0] entries      [$];
    int unsigned                  ref_tile;
    int unsigned                  tile_a;
    int unsigned                  tile_b;
    int unsigned                  chan_a;
    int unsigned                  chan_b;
    scan_txn                      txn;
    int unsigned                  masked_shift;

    // Five tiles, every channel
    tiles = '0;
    while ($countones(tiles) < 5) tiles[$urandom_range(NUM_GROUPS-1)] = 1'b1;
    ref_tile = 0;
    for (int group = NUM_GROUPS - 1; group >= 0; group--) if (tiles[group]) ref_tile = group;
    tile_a = ref_tile;
    while (tile_a == ref_tile || !tiles[tile_a]) tile_a = $urandom_range(NUM_GROUPS - 1);
    tile_b = tile_a;
    while (tile_b == ref_tile || tile_b == tile_a || !tiles[tile_b])
      tile_b = $urandom_range(NUM_GROUPS - 1);
    chan_a  = $urandom_range(GROUP_CHANS - 1);
    chan_b  = $urandom_range(GROUP_CHANS - 1);
    entries = '{16'hFFFF};
    write_tables(GROUP_BCAST, entries);
    write_regs(scan_regs(2, 0, 0, tiles, 2));

    // Tile against tile: faults in two tiles, the earlier one of tile b first
    write_mode(1);
    check_compare("compare cleared");
    mirror_chains(40);
    place_fault(tile_a, chan_a, 11);
    place_fault(tile_b, chan_b, 23);
    place_fault(tile_b, (chan_b + 5) % GROUP_CHANS, 7);
    send_scan(make_scan(SCAN_ID_BCAST, 4'b0010, 48, $urandom_range(WORD_COLS - 1), 1'b0));
    finish_phase("tile against tile, faults in two tiles");
    expect_first("tile against tile", tile_a, 11);
    expect_first("tile against tile", tile_b, 7);
    expect_first("tile against tile", ref_tile, -1);
    check(cmp_fail[tile_a*GROUP_CHANS+chan_a] === 1'b1 && $countones(cmp_fail) == 3,
          "tile against tile: fail flags of the three faults");

    // A later SCAN with an earlier failing shift leaves the first one
    mirror_chains(40);
    place_fault(tile_a, chan_a, 3);
    send_scan(make_scan(SCAN_ID_BCAST, 4'b0111, 20, 0, 1'b0));
    finish_phase("first failing shift kept across SCANs");
    expect_first("first failing shift kept", tile_a, 11);

    // Fault in the reference tile: every other tile fails on that channel
    write_mode(1);
    check_compare("MODE rewritten");
    mirror_chains(32);
    place_fault(ref_tile, chan_a, 17);
    send_scan(make_scan(SCAN_ID_BCAST, 4'b0010, 32, 3, 1'b0));
    finish_phase("fault in the reference tile");
    for (int group = 0; group < NUM_GROUPS; group++) begin
      expect_first("fault in the reference tile", group,
                   tiles[group] && group != ref_tile ? 17 : -1);
    end
    check($countones(cmp_fail) == 4, "fault in the reference tile: four channels flagged");

    // No fault, no flag; compare off leaves the results alone
    write_mode(1);
    mirror_chains(24);
    send_scan(make_scan(SCAN_ID_BCAST, 4'b0010, 30, 1, 1'b0));
    finish_phase("tile against tile, no fault");
    check(cmp_fail == '0 && cmp_first_fail == '1, "tile against tile without a fault flags");
    write_mode(0);
    mirror_chains(24);
    place_fault(tile_a, chan_a, 2);
    send_scan(make_scan(SCAN_ID_BCAST, 4'b0010, 30, 1, 1'b0));
    finish_phase("compare off");
    check(cmp_fail == '0 && cmp_first_fail == '1, "compare off flags");

    // Expected and mask: a masked fault and an unmasked one
    write_mode(2);
    mirror_chains(40);
    masked_shift = 9;
    place_fault(tile_a, chan_a, masked_shift);
    place_fault(tile_b, chan_b, 21);
    txn = make_scan(SCAN_ID_BCAST, 4'b0010, 40, 2, 1'b1);
    txn.flip_pct = 0;
    txn.unmask_pct = 0;
    txn.unmask[masked_shift*GROUP_CHANS+chan_a] = 1'b1;
    send_scan(txn);
    finish_phase("expected and mask, masked fault");
    expect_first("masked fault", tile_a, -1);
    expect_first("unmasked fault", tile_b, 21);
    expect_first("expected and mask, reference", ref_tile, -1);

    // An expected bit inverted fails the channel in every tile
    write_mode(2);
    mirror_chains(40);
    txn = make_scan(SCAN_ID_BCAST, 4'b0010, 40, 5, 1'b0);
    txn.flip_pct = 0;
    txn.unmask_pct = 0;
    txn.flip[13*GROUP_CHANS+chan_b] = 1'b1;
    send_scan(txn);
    finish_phase("expected and mask, expected bit inverted");
    for (int group = 0; group < NUM_GROUPS; group++) begin
      expect_first("expected bit inverted", group, tiles[group] ? 13 : -1);
    end

    // Every interleave, unpadded and padded, with random faults and masks
    for (int unsigned ilv = 0; ilv < 4; ilv++) begin
      for (int unsigned padded = 0; padded < 2; padded++) begin
        int unsigned round_bits;
        entries = '{random_entry() | 16'h0001};
        write_tables(GROUP_BCAST, entries);
        round_bits = padded ? $countones(entries[0]) * (1 << ilv) + $urandom_range(300, 1) : 0;
        write_regs(scan_regs(2, ilv, round_bits, tiles, 2));
        write_mode(2);
        mirror_chains($urandom_range(60, 8));
        repeat (3) begin
          place_fault(tile_a, $urandom_range(GROUP_CHANS - 1), $urandom_range(7));
          place_fault(tile_b, $urandom_range(GROUP_CHANS - 1), $urandom_range(7));
          txn = make_scan(
              SCAN_ID_BCAST,
              {
                1'b0, 1'($urandom()), 1'b1, 1'($urandom())
              },
              $urandom_range(
                  70, 1
              ),
              $urandom_range(
                  WORD_COLS - 1
              ),
              $urandom_range(
                  1)
          );
          txn.flip_pct = 1;
          txn.unmask_pct = 30;
          send_scan(txn);
        end
        finish_phase($sformatf("expected and mask, I %0d, R %0d", 1 << ilv, round_bits));
      end
    end
    write_mode(0);
  endtask

  // Shift-only broadcast SCANs on 32 tiles x 16 channels at D = 2 keep every
  // scan cycle a shift with compare on, as without it.
  task automatic compare_duty(int unsigned mode, int unsigned ilv, bit gapless);
    logic        [15:0] entries[$];
    int unsigned        total;
    int unsigned        gaps;
    longint             widest;
    entries = '{16'hFFFF};
    write_tables(GROUP_BCAST, entries);
    write_regs(scan_regs(2, ilv, 0, '1, 2));
    write_mode(mode);
    mirror_chains(30);
    place_fault(NUM_GROUPS - 1, 4, 6);
    watch_chan = (NUM_GROUPS - 1) * GROUP_CHANS + 9;
    watch_ps.delete();
    total = 0;
    for (int index = 0; index < 8; index++) begin
      scan_txn txn;
      txn = make_scan(SCAN_ID_BCAST, 4'b0010, $urandom_range(200, 40),
                      $urandom_range(WORD_COLS - 1), 1'b0);
      txn.flip_pct = 0;
      txn.unmask_pct = 10;
      total += txn.desc.cycles;
      send_scan(txn);
    end
    finish_phase($sformatf("compare duty, mode %0d, I %0d", mode, 1 << ilv));
    gaps   = 0;
    widest = scan_ps();
    for (int index = 1; index < watch_ps.size(); index++) begin
      if (watch_ps[index] - watch_ps[index-1] != scan_ps()) gaps++;
      if (watch_ps[index] - watch_ps[index-1] > widest)
        widest = watch_ps[index] - watch_ps[index-1];
    end
    check(watch_ps.size() == total, "compare duty: shift count of the watched channel");
    $display(
        "compare duty, mode %0d, I %0d: %0d shifts, duty %0.4f, %0d gaps, widest %0d core cycles",
        mode, 1 << ilv, total,
        real'(total * scan_ps()) / real'(watch_ps[$] - watch_ps[0] + scan_ps()), gaps,
        widest / CORE_PS);
    if (gapless) begin
      check(gaps == 0, $sformatf("compare duty, mode %0d, I %0d: %0d gaps", mode, 1 << ilv, gaps));
    end
    watch_chan = -1;
    write_mode(0);
  endtask

  // ---------------------------------------------------------------------------
  // Full response buffer
  // ---------------------------------------------------------------------------
  // The reader stops for long stretches, so payloads pile up in the buffer
  // and the engine must wait with its scan clock paused. Nothing may be lost.
  task automatic buffer_full(string name, int unsigned scans, int unsigned stalls);
    logic   [15:0] entries            [$];
    longint        job_holds_before;
    longint        write_holds_before;
    for (int group = 0; group < 4; group++) entries.push_back(random_entry() | 16'h0001);
    write_tables(8'($urandom_range(NUM_GROUPS - 3, 1)), entries);
    write_regs(scan_regs(2, $urandom_range(3), 0, regs.group_set, 1));
    job_holds_before   = job_holds;
    write_holds_before = write_holds;
    fork
      begin
        for (int unsigned index = 0; index < scans; index++) begin
          random_scan(4096, 200);
        end
      end
      begin
        repeat (stalls) begin
          read_stall = 1'b1;
          repeat ($urandom_range(2500, 800)) @(posedge core_clk);
          read_stall = 1'b0;
          repeat ($urandom_range(200, 20)) @(posedge core_clk);
        end
      end
    join
    finish_phase(name);
    $display("%s: job held %0d cycles, payload write held %0d cycles, complete peak %0d", name,
             job_holds - job_holds_before, write_holds - write_holds_before, complete_max);
    check(job_holds - job_holds_before + write_holds - write_holds_before > 0, $sformatf(
          "%s: the engine never had to wait for the response buffer", name));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic apply_reset(int unsigned cycles);
    in_reset    = 1'b1;
    core_rst_n  = 1'b0;
    chsel_valid = 1'b0;
    repeat (cycles) @(posedge core_clk);
    check(
        chan_clk == '0 && tile_scan_en == '1 && tile_scan_update == '0 && !job_valid
          && !scan_desc_ready && !payload_ready && !pay_valid,
        "outputs in reset");
    m_entry = '0;
    m_bcast = '0;
    compare_clear_model();
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      exp_q[chan].delete();
      exp_latch[chan].delete();
      rise_ps[chan]        = -1;
      data_change_ps[chan] = -1_000_000;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      se_fall_ps[group]     = -1;
      se_rise_ps[group]     = -1;
      se_settle_ps[group]   = 0;
      update_rise_ps[group] = -1;
    end
    regs    = REGS_RESET;
    grid_ps = -1;
    #0.5;
    core_rst_n = 1'b1;
    in_reset   = 1'b0;
  endtask

  initial begin
    errors           = 0;
    checks           = 0;
    cycle            = 0;
    scan_count       = 0;
    resp_expected    = 0;
    resp_written     = 0;
    desc_gap_pct     = 0;
    payload_gap_pct  = 0;
    read_pct         = 100;
    read_stall       = 1'b0;
    watch_chan       = -1;
    shift_edges      = 0;
    capture_edges    = 0;
    job_holds        = 0;
    write_holds      = 0;
    complete_max     = 0;
    scan_en_held     = '1;
    regs             = REGS_RESET;
    compare_clear    = 1'b0;
    cmp_flip_pct     = 0;
    cmp_unmask_pct   = 0;
    stat_misses      = 0;
    sample_fifo_peak = 0;
    chsel            = '0;
    scan_desc        = '0;
    payload          = '0;
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      chain[chan]         = new(random_length());
      model_chain[chan]   = chain[chan].clone();
      chan_scan_out[chan] = chain[chan].head();
    end
    apply_reset(5);

    draft_examples();

    back_to_back("back to back, shift only", 10, 4, 64, 4'b0010, 1'b1, 2, $urandom_range(3),
                 16'($urandom()) | 16'h0100);
    back_to_back("back to back, one shift each", 8, 1, 1, 4'b0010, 1'b1, 2, 0, 16'h0001);
    back_to_back("back to back, two shifts each", 8, 2, 2, 4'b0010, 1'b1, 2, 0, 16'h0001);
    back_to_back("back to back, C and U", 6, 1, 40, 4'b0111, 1'b0, 2, $urandom_range(3),
                 16'($urandom()) | 16'h0002);

    // Padded rounds and short last rounds that the extraction keeps up with
    back_to_back("back to back, I 8, padded to 1024", 10, 9, 90, 4'b0010, 1'b1, 2, 3, 16'hFFFF,
                 1024);
    back_to_back("back to back, I 4, padded to 768", 10, 5, 60, 4'b0010, 1'b1, 2, 2,
                 16'($urandom()) | 16'h0010, 768);
    back_to_back("back to back, I 1, padded to 768, D 4", 10, 3, 40, 4'b0010, 1'b1, 4, 0,
                 16'($urandom()) | 16'h0001, 768);

    if (CFG.has_compare) begin
      compare_directed();
      compare_duty(1, 0, 1'b1);
      compare_duty(1, 3, 1'b1);
      compare_duty(2, 0, 1'b1);
      compare_duty(2, 1, 1'b1);
      compare_duty(2, 2, 1'b1);
      compare_duty(2, 3, 1'b1);
    end
    cmp_flip_pct    = 2;
    cmp_unmask_pct  = 20;

    desc_gap_pct    = 20;
    payload_gap_pct = 30;
    read_pct        = 70;
    full_width();
    random_phase("random small", 200, 512, 64);
    random_phase("random large", 40, MAX_PAYLOAD_FRAMES * COL_BITS, 256);

    read_pct = 90;
    buffer_full("response buffer full", 40, 4);

    desc_gap_pct    = 0;
    payload_gap_pct = 0;
    read_pct        = 50;
    random_phase("random at full rate", 150, 2048, 64);

    check(stat_group != 0 && stat_all != 0 && stat_bcast != 0, "a target kind was never used");
    check(
        stat_one_chan != 0 && stat_full_width != 0 && stat_one_shift != 0 && stat_no_shift != 0
          && stat_capture != 0 && stat_update != 0 && stat_round_set != 0 && stat_max_frames != 0,
        "a layout case was never used");
    check(stat_ilv[0] != 0 && stat_ilv[1] != 0 && stat_ilv[2] != 0 && stat_ilv[3] != 0,
          "an interleave was never used");
    check(!CFG.has_compare || (stat_compared[1] != 0 && stat_compared[2] != 0 && stat_misses != 0),
          "a compare mode was never used");
    $display("compared SCANs: %0d tile against tile, %0d expected and mask, %0d mismatches",
             stat_compared[1], stat_compared[2], stat_misses);
    $display("collector sample FIFO peak %0d", sample_fifo_peak);
    $display(
        "%0d SCANs: %0d one group, %0d all groups, %0d broadcast, %0d on one slot, %0d on 512 channels, %0d of one shift, %0d without shift, %0d with C, %0d with U, %0d with R set, %0d of 1,024 frames, I=1/2/4/8: %0d/%0d/%0d/%0d",
        scan_count, stat_group, stat_all, stat_bcast, stat_one_chan, stat_full_width,
        stat_one_shift, stat_no_shift, stat_capture, stat_update, stat_round_set, stat_max_frames,
        stat_ilv[0], stat_ilv[1], stat_ilv[2], stat_ilv[3]);

    $display("%0d shift edges, %0d capture edges", shift_edges, capture_edges);
    if (errors == 0 && checks >= MIN_CHECKS) begin
      $display("TEST PASSED (%0d checks)", checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
  end

endmodule
