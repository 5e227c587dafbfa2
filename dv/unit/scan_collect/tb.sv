// =============================================================================
// tb.sv : response collector and response buffer testbench
// =============================================================================
`timescale 1ns / 1ps

module tb;
  import ppr_pkg::*;
  import scan_collect_tb_pkg::*;

  localparam ppr_cfg_t CFG = CFG_BUILD;
  localparam longint MIN_CHECKS = 40000;
  localparam longint WATCHDOG = 600000;
  localparam int unsigned PHASE_LIMIT = 150000;
  localparam int unsigned SHIFT_FIFO = 8;
  localparam int unsigned SLOTS = 3;
  localparam real MIN_DUTY = 0.97;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   core_clk = 1'b0;
  logic   core_rst_n = 1'b1;
  longint cycle = 0;

  initial begin
    #0.05 core_rst_n = 1'b0;
    #0.95;
    forever #1.28 core_clk = ~core_clk;
  end

  always @(posedge core_clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  logic                                             job_valid = 1'b0;
  scan_job_t                                        job = '0;
  logic                                             job_ready;
  logic                                             sample = 1'b0;
  logic      [  NUM_CHANS-1:0]                      chan_scan_out = '0;
  logic                                             collect_wr_valid;
  colword_t                                         collect_wr;
  logic                                             collect_wr_ready;
  logic                                             collect_idle;
  logic                                             released;
  logic                                             buffer_wr_valid;
  logic                                             buffer_wr_ready;
  logic                                             rd_valid;
  colword_t                                         rd;
  logic                                             rd_ready = 1'b0;
  logic      [            1:0]                      complete;
  logic                                             gate_open = 1'b1;
  regs_t                                            regs = REGS_RESET;
  logic      [GROUP_CHANS-1:0]                      sample_expected = '0;
  logic      [GROUP_CHANS-1:0]                      sample_mask = '0;
  logic                                             compare_clear = 1'b0;
  logic      [  NUM_CHANS-1:0]                      cmp_fail;
  logic      [ NUM_GROUPS-1:0][FIRST_FAIL_BITS-1:0] cmp_first_fail;

  ppr_scan_collect #(
      .CFG(CFG)
  ) u_collect (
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
      .released       (released),
      .compare_clear  (compare_clear),
      .cmp_fail       (cmp_fail),
      .cmp_first_fail (cmp_first_fail)
  );

  // The gate withholds the handshake between the two at random. Once the
  // buffer has seen a beat offered, the gate stays open until it is taken.
  assign buffer_wr_valid  = collect_wr_valid && gate_open;
  assign collect_wr_ready = buffer_wr_ready && gate_open;

  ppr_resp_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .wr_valid  (buffer_wr_valid),
      .wr        (collect_wr),
      .wr_ready  (buffer_wr_ready),
      .rd_valid  (rd_valid),
      .rd        (rd),
      .rd_ready  (rd_ready),
      .complete  (complete),
      .released  (released)
  );

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  typedef enum {
    SAMPLE_PACED,
    SAMPLE_DIST
  } sample_mode_e;

  typedef enum {
    READ_GREEDY,
    READ_TX
  } read_mode_e;

  sample_mode_e sample_mode = SAMPLE_PACED;
  read_mode_e read_mode = READ_GREEDY;
  int unsigned gate_percent = 100;
  int unsigned read_percent = 100;
  int unsigned credit_limit = SLOTS;
  int unsigned scan_period = 2;
  int unsigned read_stall = 0;
  int unsigned job_gap = 0;

  // ---------------------------------------------------------------------------
  // Shared state
  // ---------------------------------------------------------------------------
  scan_item present_q[$];  // waiting for the job handshake
  scan_item shift_q[$];  // accepted, shifts to come
  scan_item wr_expect_q[$];  // payload still to leave the collector
  scan_item rd_expect_q[$];  // payload still to leave the buffer
  scan_item dist_q[$];  // payload still to pass the extractor model
  int unsigned held = 0;  // payloads started and not yet read out
  longint first_sample_cycle = -1;
  longint last_sample_cycle = -1;
  longint samples_taken = 0;

  // ---------------------------------------------------------------------------
  // Layout coverage
  // ---------------------------------------------------------------------------
  typedef enum {
    SEEN_GROUP,
    SEEN_ALL,
    SEEN_BCAST,
    SEEN_ONE_CHANNEL,
    SEEN_ALL_CHANNELS,
    SEEN_ILV1,
    SEEN_ILV2,
    SEEN_ILV4,
    SEEN_ILV8,
    SEEN_PADDED,
    SEEN_SHORT_ROUND,
    SEEN_NO_SHIFT,
    SEEN_COUNT
  } seen_e;

  int unsigned seen[SEEN_COUNT];

  function automatic void tally(scan_item s);
    seen[s.target==TARGET_GROUP?SEEN_GROUP : s.target==TARGET_ALL?SEEN_ALL : SEEN_BCAST]++;
    if (!s.shifts) begin
      seen[SEEN_NO_SHIFT]++;
      return;
    end
    if (s.count == 1) seen[SEEN_ONE_CHANNEL]++;
    if (s.count == NUM_CHANS) seen[SEEN_ALL_CHANNELS]++;
    seen[SEEN_ILV1+$clog2(s.interleave)]++;
    if (s.round_bits > s.count * s.interleave) seen[SEEN_PADDED]++;
    if (s.cycles % s.interleave != 0) seen[SEEN_SHORT_ROUND]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Job and sample driver
  // ---------------------------------------------------------------------------
  // In paced mode every SCAN shifts at its own period after its handshake.
  // In distribution mode a model of the distribution side decides: rounds
  // are extracted at one chunk of up to 256 bits per cycle, their planes
  // go into a shift FIFO of eight vectors, and a vector is shifted in every
  // scan cycle of scan_period core cycles. A capture holds the shifts
  // while extraction runs ahead, so shifts then come in a burst.
  int unsigned shift_index = 0;
  longint next_shift = 0;
  int unsigned dist_round = 0;
  int unsigned dist_left = 0;
  bit dist_busy = 1'b0;
  scan_item stage_item;
  int unsigned stage_count = 0;
  scan_item fifo_q[$];
  int unsigned scan_phase = 0;
  int unsigned pause_left = 0;
  bit paused = 1'b0;
  longint gap_until = 0;

  function automatic longint later(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic bit credit_ok();
    return held < credit_limit;
  endfunction

  task automatic drive_sample(scan_item s);
    sample        <= 1'b1;
    chan_scan_out <= #0.1 s.scan_out(shift_index);
    if (shift_index == 0) held++;
    if (first_sample_cycle < 0) first_sample_cycle = cycle;
    last_sample_cycle = cycle;
    samples_taken++;
    shift_index++;
    if (shift_index == s.cycles) begin
      void'(shift_q.pop_front());
      shift_index = 0;
    end
  endtask

  function automatic logic [NUM_CHANS-1:0] noise();
    logic [NUM_CHANS-1:0] v;
    for (int w = 0; w < NUM_CHANS / 32; w++) v[32*w+:32] = $urandom;
    return v;
  endfunction

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_valid <= 1'b0;
      sample    <= 1'b0;
      shift_index = 0;
      next_shift  = 0;
      dist_busy   = 1'b0;
      dist_left   = 0;
      dist_round  = 0;
      stage_count = 0;
      fifo_q.delete();
      pause_left = 0;
      paused     = 1'b0;
    end else begin
      // Job handshake
      if (job_valid && job_ready) begin
        scan_item s;
        s = present_q.pop_front();
        tally(s);
        if (s.shifts) begin
          shift_q.push_back(s);
          wr_expect_q.push_back(s);
          rd_expect_q.push_back(s);
          if (shift_q.size() == 1) next_shift = later(cycle + s.start_delay, last_sample_cycle + 2);
        end
        gap_until = cycle + job_gap;
      end
      if (present_q.size() != 0 && cycle >= gap_until) begin
        job_valid <= 1'b1;
        job       <= present_q[0].job;
      end else begin
        job_valid <= 1'b0;
      end

      // Samples
      // Scan-out changes 100 ps after the core edge, as a chain output
      // follows the channel clock edge that the sampling edge raises.
      sample        <= 1'b0;
      chan_scan_out <= #0.1 noise();
      if (sample_mode == SAMPLE_PACED) begin
        if (shift_q.size() != 0 && cycle >= next_shift && (shift_index != 0 || credit_ok())) begin
          scan_item s;
          s = shift_q[0];
          drive_sample(s);
          if (shift_q.size() != 0 && shift_q[0] != s)
            next_shift = cycle + shift_q[0].start_delay + 2;
          else next_shift = cycle + s.period;
        end
      end else begin
        if (pause_left != 0) begin
          pause_left--;
        end else if (scan_phase == 0 && fifo_q.size() != 0 && shift_q.size() != 0 && fifo_q[0] == shift_q[0]
                     && (shift_index != 0 || credit_ok())) begin
          if (shift_index == 0 && !paused && fifo_q[0].pause != 0) begin
            pause_left = fifo_q[0].pause;
            paused = 1'b1;
          end else begin
            paused = 1'b0;
            drive_sample(fifo_q.pop_front());
          end
        end
        scan_phase = (scan_phase + 1) % scan_period;

        // Plane selection
        if (stage_count != 0 && fifo_q.size() < SHIFT_FIFO) begin
          fifo_q.push_back(stage_item);
          stage_count--;
        end

        // Round extraction
        if (!dist_busy && dist_q.size() != 0) begin
          dist_busy = 1'b1;
          dist_left = (dist_q[0].round_bits + 255) / 256;
        end
        if (dist_busy) begin
          if (dist_left > 1) begin
            dist_left--;
          end else if (stage_count == 0) begin
            scan_item s;
            s = dist_q[0];
            stage_item = s;
            stage_count = s.cycles - dist_round * s.interleave;
            if (stage_count > s.interleave) stage_count = s.interleave;
            dist_round++;
            dist_busy = 1'b0;
            if (dist_round == s.rounds) begin
              void'(dist_q.pop_front());
              dist_round = 0;
            end
          end
        end
      end
    end
  end

  // Coverage of the collector's own limits, for the report
  int unsigned fifo_peak = 0;

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (u_collect.fifo_count > fifo_peak) fifo_peak = u_collect.fifo_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake gate
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin
    gate_open <= ($urandom_range(99) < gate_percent) || (buffer_wr_valid && !buffer_wr_ready);
  end

  // ---------------------------------------------------------------------------
  // Collector output check
  // ---------------------------------------------------------------------------
  int unsigned wr_beat = 0;
  longint      wr_lasts = 0;
  int unsigned wr_stalls_seen = 0;

  function automatic void compare_beat(string where, scan_item s, int unsigned index,
                                       colword_t got);
    colword_t want;
    want = s.beat(index);
    tb_stats::check(
        got.first == want.first && got.last == want.last && got.col_valid == want.col_valid,
        $sformatf(
        "%s: %s beat %0d flags first %0b last %0b cols %b, expected %0b %0b %b",
        where,
        s.describe(),
        index,
        got.first,
        got.last,
        got.col_valid,
        want.first,
        want.last,
        want.col_valid
        ));
    for (int c = 0; c < WORD_COLS; c++) begin
      if (want.col_valid[c]) begin
        tb_stats::check(got.data[32*c+:32] == want.data[32*c+:32], $sformatf(
                        "%s: %s column %0d is %08h, expected %08h",
                        where,
                        s.describe(),
                        index * WORD_COLS + c,
                        got.data[32*c+:32],
                        want.data[32*c+:32]
                        ));
      end
    end
  endfunction

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_beat  = 0;
      wr_lasts = 0;
    end else begin
      if (buffer_wr_valid && !buffer_wr_ready) wr_stalls_seen++;
      if (buffer_wr_valid && buffer_wr_ready) begin
        if (wr_expect_q.size() == 0) begin
          tb_stats::fail("collector wrote a beat with no SCAN expecting it");
        end else begin
          compare_beat("collector", wr_expect_q[0], wr_beat, collect_wr);
          wr_beat++;
          if (collect_wr.last) begin
            tb_stats::check(
                wr_beat == wr_expect_q[0].beats(), $sformatf(
                "collector: %s ended after %0d beats", wr_expect_q[0].describe(), wr_beat));
            void'(wr_expect_q.pop_front());
            wr_beat = 0;
            wr_lasts++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer reader and check
  // ---------------------------------------------------------------------------
  // The greedy reader takes beats at random. The TX reader starts a payload
  // only when complete says one is held, and then reads it to its end.
  int unsigned        rd_beat = 0;
  longint             rd_lasts = 0;
  bit                 tx_open = 1'b0;
  int unsigned        complete_max = 0;
  logic        [31:0] rx_cols          [$];

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_ready <= 1'b0;
      rd_beat  = 0;
      rd_lasts = 0;
      tx_open  = 1'b0;
      rx_cols.delete();
    end else begin
      if (rd_valid && rd_ready) begin
        if (rd_expect_q.size() == 0) begin
          tb_stats::fail("buffer delivered a beat with no SCAN expecting it");
        end else begin
          scan_item s;
          s = rd_expect_q[0];
          compare_beat("buffer", s, rd_beat, rd);
          for (int c = 0; c < WORD_COLS; c++)
          if (rd.col_valid[c]) rx_cols.push_back(rd.data[32*c+:32]);
          rd_beat++;
          if (rd.last) begin
            check_spec_bits(s);
            void'(rd_expect_q.pop_front());
            rd_beat = 0;
            rd_lasts++;
            held--;
            tx_open = 1'b0;
            rx_cols.delete();
          end
        end
      end

      if (read_mode == READ_TX && !tx_open && complete != '0 && !(rd_valid && rd_ready && rd.last)) begin
        tx_open = 1'b1;
      end
      if (read_stall != 0) begin
        rd_ready <= 1'b0;
      end else if (read_mode == READ_TX) begin
        rd_ready <= tx_open && ($urandom_range(99) < read_percent);
      end else begin
        rd_ready <= $urandom_range(99) < read_percent;
      end
    end
  end

  function automatic void check_spec_bits(scan_item s);
    foreach (s.spec_bit[i]) begin
      bit got;
      bit want;
      got  = rx_cols[s.spec_bit[i]/32][s.spec_bit[i]%32];
      want = (s.spec_slot[i] < 0) ? 1'b0 : s.pattern[s.spec_shift[i]*s.count+s.spec_slot[i]];
      tb_stats::check(got == want, $sformatf(
                      "%s: payload bit %0d is %0b, the draft example gives %0b",
                      s.describe(),
                      s.spec_bit[i],
                      got,
                      want
                      ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Complete count and idle
  // ---------------------------------------------------------------------------
  // Checked after each edge. complete counts a payload from the write of
  // its last beat, at most two cycles after its handshake, until that beat
  // is read.
  longint lasts_seen[3];

  always @(negedge core_clk) begin
    if (!core_rst_n) begin
      foreach (lasts_seen[i]) lasts_seen[i] = 0;
    end else begin
      longint upper;
      longint lower;
      lasts_seen[2] = lasts_seen[1];
      lasts_seen[1] = lasts_seen[0];
      lasts_seen[0] = wr_lasts;
      upper = lasts_seen[0] - rd_lasts;
      lower = lasts_seen[2] - rd_lasts;
      tb_stats::check(complete <= upper && complete >= lower, $sformatf(
                      "complete is %0d, expected %0d to %0d", complete, lower, upper));
      if (complete > complete_max) complete_max = complete;
      if (collect_idle)
        tb_stats::check(wr_expect_q.size() == 0, "collector idle with a job outstanding");
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge core_clk);
  endtask

  task automatic run(string phase, scan_item items[$]);
    longint start;
    start = cycle;
    foreach (items[i]) begin
      present_q.push_back(items[i]);
      if (items[i].shifts && sample_mode == SAMPLE_DIST) dist_q.push_back(items[i]);
    end
    while (present_q.size() != 0 || shift_q.size() != 0 || rd_expect_q.size() != 0 || !collect_idle) begin
      @(posedge core_clk);
      if (cycle - start > PHASE_LIMIT) $fatal(1, "phase %s did not finish", phase);
    end
    wait_cycles(4);
    tb_stats::check(collect_idle && complete == '0 && !rd_valid, $sformatf(
                    "%s: buffer or collector not empty", phase));
    $display("phase %s: %0d SCANs in %0d cycles", phase, items.size(), cycle - start);
  endtask

  function automatic scan_item directed_interleave(logic [15:0] entry);
    scan_item s;
    s = new($sformatf("draft example select %04b", entry));
    s.select_group(1, entry);
    s.set_layout(0, 4, 3);
    s.fill_random();
    s.build_expected();
    for (int unsigned k = 0; k < 3; k++) begin
      for (int slot = 0; slot < 4; slot++) begin
        s.spec_bit.push_back(4 * k + slot);
        s.spec_slot.push_back((slot < s.count) ? slot : -1);
        s.spec_shift.push_back(k);
      end
    end
    return s;
  endfunction

  task automatic directed();
    scan_item items  [ $];
    scan_item first;
    scan_item second;
    bit       chain0 [32];
    bit       chain3 [33];

    // Select 0b1111 and 0b0111, data size 4, interleave 1, cycle count 3
    items.push_back(directed_interleave(16'b1111));
    items.push_back(directed_interleave(16'b0111));

    // CH0 of 32 bits and CH3 of 33: 32 shifts on both, then one on CH3
    foreach (chain0[i]) chain0[i] = 1'($urandom);
    foreach (chain3[i]) chain3[i] = 1'($urandom);
    first = new("CH0 and CH3, 32 shifts");
    first.select_group(1, 16'b1001);
    first.set_layout(0, 0, 32);
    first.pattern = new[64];
    for (int k = 0; k < 32; k++) begin
      first.pattern[2*k]   = chain0[k];
      first.pattern[2*k+1] = chain3[k];
      first.spec_bit.push_back(2 * k);
      first.spec_slot.push_back(0);
      first.spec_shift.push_back(k);
      first.spec_bit.push_back(2 * k + 1);
      first.spec_slot.push_back(1);
      first.spec_shift.push_back(k);
    end
    first.build_expected();
    second = new("CH3, last shift");
    second.select_group(1, 16'b1000);
    second.set_layout(0, 0, 1);
    second.pattern = new[1];
    second.pattern[0] = chain3[32];
    second.build_expected();
    second.spec_bit.push_back(0);
    second.spec_slot.push_back(0);
    second.spec_shift.push_back(0);
    items.push_back(first);
    items.push_back(second);
    tb_stats::check(first.frames == 2 && second.frames == 1, "CH0 and CH3 example frame counts");

    foreach (items[i]) items[i].period = 2 + i;
    run("directed", items);
  endtask

  // SCANs without shift cycles and broadcast SCANs come from the random draw
  // alone, which can miss them in a short run, so one of each is sent here
  // between SCANs that shift.
  task automatic rare_kinds();
    scan_source source;
    scan_item   items  [$];
    scan_item   s;
    source = new();
    source.allow_bcast = CFG.has_compare;
    source.no_shift_percent = 0;
    source.chunk_budget = 300;

    s = source.next();
    pace(s, 4);
    items.push_back(s);
    s = new("C and U without shift cycles");
    s.select_group($urandom_range(NUM_GROUPS, 1), scan_source::random_entry());
    s.set_no_shift(2'b11);
    items.push_back(s);
    if (CFG.has_compare) begin
      s = new("broadcast");
      s.select_bcast(32'($urandom) | (32'(1) << $urandom_range(31)), scan_source::random_entry());
      s.set_layout($urandom_range(3), 0, $urandom_range(40, 1));
      s.fill_random();
      s.build_expected();
      pace(s, 4);
      items.push_back(s);
    end
    s = source.next();
    pace(s, 4);
    items.push_back(s);
    run("rare kinds", items);
  endtask

  // A paced SCAN shifts no faster than the distribution side could extract
  // its rounds, one chunk of up to 256 bits per cycle, and with the gate
  // withholding beats, at a third of that.
  function automatic void pace(scan_item s, int unsigned period);
    int unsigned chunks;
    chunks = ((s.round_bits + 255) / 256 + s.interleave - 1) / s.interleave;
    if (gate_percent < 100) chunks = 3 * (chunks + 1);
    s.period = (period < chunks) ? chunks : period;
  endfunction

  task automatic random_paced(string phase, int unsigned count, scan_source source);
    scan_item items[$];
    repeat (count) begin
      scan_item s;
      s = source.next();
      pace(s, $urandom_range(15, 2));
      s.start_delay = $urandom_range(6);
      items.push_back(s);
    end
    run(phase, items);
  endtask

  task automatic random_dist(string phase, int unsigned count, scan_source source);
    scan_item items[$];
    repeat (count) begin
      scan_item s;
      s = source.next();
      s.pause = (s.shifts && s.job.desc.icsu[ICSU_C]) ? $urandom_range(40) : 0;
      items.push_back(s);
    end
    run(phase, items);
  endtask

  task automatic full_rate();
    scan_item items[$];
    real      duty;
    for (int i = 0; i < 16; i++) begin
      scan_item s;
      s = new($sformatf("512 channels %0d", i));
      s.select_all('1);
      if (i < 12) s.set_layout(0, 0, 64);
      else s.set_layout(3, 0, 64);
      s.fill_random();
      s.build_expected();
      items.push_back(s);
    end
    first_sample_cycle = -1;
    samples_taken = 0;
    run("full rate", items);
    duty = real'(samples_taken * scan_period) / real'(last_sample_cycle - first_sample_cycle + scan_period);
    $display("full rate: %0d shifts, scan duty %0.4f", samples_taken, duty);
    tb_stats::check(duty >= MIN_DUTY, $sformatf(
                    "scan duty %0.4f below %0.2f at 512 channels", duty, MIN_DUTY));
  endtask

  // Large rounds leave long after their shifts. SCANs with small rounds
  // follow them at full rate, and short last rounds of large ones make the
  // collector hold the next job.
  function automatic scan_item custom(string name, logic [NUM_CHANS-1:0] sel, int unsigned ilv,
                                      int unsigned round, int unsigned shift_count);
    scan_item s;
    s = new(name);
    s.select_all(sel);
    s.set_layout(ilv, round, shift_count);
    s.fill_random();
    s.build_expected();
    return s;
  endfunction

  task automatic tails();
    scan_item                 items [$];
    logic     [NUM_CHANS-1:0] one;
    logic     [NUM_CHANS-1:0] group;
    one = '0;
    one[$urandom_range(NUM_CHANS-1)] = 1'b1;
    group = '0;
    group[GROUP_CHANS*$urandom_range(NUM_GROUPS-1)+:GROUP_CHANS] = '1;
    for (int i = 0; i < 3; i++) begin
      items.push_back(custom("512 channels, I 8, whole rounds", '1, 3, 0, 64));
      items.push_back(custom("one channel", one, 0, 0, 40));
      items.push_back(custom("512 channels, I 8, short last round", '1, 3, 0, 57));
      items.push_back(custom("one group, I 2", group, 1, 0, 33));
      items.push_back(custom("one channel, padded to 4096", one, 0, 4096, 5));
      items.push_back(custom("one group, I 1", group, 0, 0, 30));
    end
    foreach (items[i]) if (i % 4 == 1) items[i].pause = 40;

    // Without the hold the whole shift FIFO of padded rounds would be ahead
    // of the packer when the long SCAN behind it starts.
    items.push_back(custom("one channel, padded to 4096, after a capture", one, 0, 4096, 24));
    items[items.size()-1].pause = 40;
    items.push_back(custom("one group, I 1, long", group, 0, 0, 200));
    run("tails", items);
  endtask

  // Padded rounds and short last rounds leave slower than they fill. SCANs
  // in such layouts follow each other with every scan cycle a shift, as
  // long as the distribution model keeps up with its extraction, which
  // every layout here does at one round per I scan cycles or better.
  task automatic padded_gap();
    scan_item items[$];
    logic [NUM_CHANS-1:0] sel;
    longint span;
    longint missed;
    int unsigned layouts[4][3] = '{'{3, 1024, 57}, '{2, 768, 29}, '{1, 768, 33}, '{3, 512, 9}};
    sel = '0;
    for (int g = 0; g < 4; g++) sel[GROUP_CHANS*$urandom_range(NUM_GROUPS-1)+:GROUP_CHANS] = '1;
    if ($countones(sel) < 32) sel[GROUP_CHANS-1:0] = '1;
    for (int i = 0; i < 12; i++) begin
      int unsigned pick;
      int unsigned cycles;
      pick   = i % 4;
      cycles = layouts[pick][2] + 8 * $urandom_range(3);
      items.push_back(custom(
                      $sformatf(
                          "padded, I %0d, R %0d", 1 << layouts[pick][0], layouts[pick][1]
                      ),
                      sel,
                      layouts[pick][0],
                      layouts[pick][1],
                      cycles
                      ));
    end
    items[0].pause = 40;
    first_sample_cycle = -1;
    samples_taken = 0;
    run("padded back to back", items);
    span   = last_sample_cycle - first_sample_cycle + scan_period;
    missed = span / scan_period - samples_taken;
    $display("padded back to back: %0d shifts over %0d scan cycles, %0d without a shift",
             samples_taken, span / scan_period, missed);
    tb_stats::check(missed == 0, $sformatf(
                    "padded back to back: %0d scan cycles without a shift", missed));
  endtask

  // Payloads pile up while the reader stops, until the slot limit holds the
  // collector back.
  task automatic buffer_full();
    scan_source source;
    scan_item   items  [$];
    source = new();
    source.tiny = 1'b1;
    source.allow_bcast = CFG.has_compare;
    source.no_shift_percent = 0;
    source.padded_percent = 0;
    for (int i = 0; i < 24; i++) begin
      scan_item s;
      s = source.next();
      pace(s, 2);
      items.push_back(s);
    end
    credit_limit = SLOTS + 1;
    fork
      run("buffer full", items);
      begin
        for (int i = 0; i < 6; i++) begin
          read_stall = 1;
          wait_cycles(300);
          read_stall = 0;
          wait_cycles(40);
        end
      end
    join
    credit_limit = SLOTS;
    tb_stats::check(complete_max == SLOTS, $sformatf(
                    "complete reached %0d, not %0d", complete_max, SLOTS));
  endtask

  // Reset in the middle of traffic, then a job in the first cycle after it
  task automatic reset_in_traffic(scan_source source);
    scan_item items[$];
    repeat (12) begin
      scan_item s;
      s = source.next();
      pace(s, $urandom_range(6, 2));
      items.push_back(s);
    end
    foreach (items[i]) present_q.push_back(items[i]);
    wait_cycles($urandom_range(900, 300));
    @(negedge core_clk);
    core_rst_n = 1'b0;
    present_q.delete();
    shift_q.delete();
    wr_expect_q.delete();
    rd_expect_q.delete();
    dist_q.delete();
    held = 0;
    @(negedge core_clk);
    tb_stats::check(
        !job_ready && !buffer_wr_ready && !collect_wr_valid && !rd_valid && complete == '0,
        "a port is open in reset");
    wait_cycles(3);

    // The first SCAN after reset is offered in the first cycle.
    items.delete();
    repeat (10) begin
      scan_item s;
      s = source.next();
      pace(s, $urandom_range(6, 2));
      s.start_delay = 0;
      items.push_back(s);
    end
    @(negedge core_clk);
    core_rst_n = 1'b1;
    #0.1;
    tb_stats::check(job_ready && buffer_wr_ready && !rd_valid && complete == '0 && collect_idle,
                    "state after reset");
    present_q.push_back(items[0]);
    job_valid = 1'b1;
    job = items[0].job;
    items.delete(0);
    run("after reset", items);
  endtask

  // A reset while the collector sets up a changed selection, then a SCAN of
  // the same selection first after the release. The setup that the reset cut
  // short must run again.
  task automatic reset_in_setup();
    scan_item    items [$];
    scan_item    earlier;
    scan_item    cut;
    scan_item    again;
    logic [15:0] entry;
    entry   = scan_source::random_entry();

    // Another selection set up to its end
    earlier = new("selection before a reset in setup");
    earlier.select_all('1);
    earlier.set_layout(0, 0, 4);
    earlier.fill_random();
    earlier.build_expected();
    items.push_back(earlier);
    run("selection before a reset in setup", items);

    // Reset in the first cycle of the setup of the new selection
    cut = new("selection cut by a reset");
    cut.select_group(3, entry);
    cut.set_layout(0, 0, 6);
    cut.fill_random();
    cut.build_expected();
    present_q.push_back(cut);
    wait (u_collect.setup_busy === 1'b1);
    @(negedge core_clk);
    core_rst_n = 1'b0;
    present_q.delete();
    shift_q.delete();
    wr_expect_q.delete();
    rd_expect_q.delete();
    dist_q.delete();
    held = 0;
    wait_cycles(3);
    @(negedge core_clk);
    core_rst_n = 1'b1;

    again = new("same selection after a reset in setup");
    again.select_group(3, entry);
    again.set_layout(0, 0, 6);
    again.fill_random();
    again.build_expected();
    items.delete();
    items.push_back(again);
    run("same selection after a reset in setup", items);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    scan_source source;
    source = new();
    source.allow_bcast = CFG.has_compare;
    source.cycle_cap = 700;

    @(negedge core_clk);
    @(negedge core_clk);
    core_rst_n = 1'b1;
    wait_cycles(2);

    directed();
    rare_kinds();

    gate_percent = 70;
    read_percent = 60;
    source.chunk_budget = 300;
    random_paced("random paced", 50, source);

    gate_percent = 100;
    read_mode = READ_TX;
    read_percent = 100;
    sample_mode = SAMPLE_DIST;
    source.chunk_budget = 1200;
    random_dist("random distribution", 50, source);

    full_rate();
    tails();
    padded_gap();

    sample_mode = SAMPLE_PACED;
    read_mode = READ_GREEDY;
    read_percent = 80;
    buffer_full();

    gate_percent = 80;
    job_gap = 3;
    source.chunk_budget = 300;
    reset_in_traffic(source);
    reset_in_setup();

    for (int i = 0; i < SEEN_COUNT; i++) begin
      automatic seen_e kind = seen_e'(i);
      if (kind != SEEN_BCAST || CFG.has_compare) begin
        tb_stats::check(seen[i] != 0, $sformatf("no SCAN of kind %s", kind.name()));
      end
    end
    $display("sample FIFO peak %0d", fifo_peak);
    $display("checks %0d, errors %0d, collector stalls seen %0d", tb_stats::checks,
             tb_stats::errors, wr_stalls_seen);
    if (tb_stats::errors == 0 && tb_stats::checks >= MIN_CHECKS) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors, %0d checks", tb_stats::errors, tb_stats::checks);
    end
  end

endmodule
