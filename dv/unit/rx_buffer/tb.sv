// =============================================================================
// tb.sv : RX buffer testbench
// =============================================================================
`timescale 1ns / 1ps
module tb;
  import ppr_pkg::*;
  import rx_buffer_tb_pkg::*;

  localparam ppr_cfg_t CFG = CFG_BUILD;
  localparam int unsigned BUFFER_WORDS = 32'(CFG.rx_buffer_words);
  localparam int unsigned REACTION_CYCLES = 469;
  localparam int unsigned MIN_CHECKS = 200000;
  localparam int unsigned WATCHDOG_CYCLES = 1500000;
  // Columns that can sit between the store and the output: the prefetch and
  // its output stage as whole beats, the parser window and the chunk FIFO
  localparam int unsigned HELD_COLS = (32'(CFG.prefetch_words) + 3) * WORD_COLS + 16 + 4 * WORD_COLS;

  typedef enum {
    READ_RANDOM,
    READ_ALWAYS,
    READ_STALL
  } read_mode_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic             core_clk;
  logic             core_rst_n;
  logic             rec_wr_valid;
  rec_wr_t          rec_wr;
  verdict_t         verdict;
  logic             rec_valid;
  rec_beat_t        rec;
  logic             rec_ready;
  logic             xoff;
  logic             overflow;
  logic             record_overflow;
  logic      [10:0] free_words;

  initial begin
    core_clk = 1'b0;
    forever #1.28 core_clk = !core_clk;
  end

  ppr_rx_buffer #(
      .CFG(CFG)
  ) u_dut (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .rec_wr_valid   (rec_wr_valid),
      .rec_wr         (rec_wr),
      .verdict        (verdict),
      .rec_valid      (rec_valid),
      .rec            (rec),
      .rec_ready      (rec_ready),
      .xoff           (xoff),
      .overflow       (overflow),
      .record_overflow(record_overflow),
      .free_words     (free_words)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  rxb_link     link;
  int unsigned errors;
  int unsigned checks;
  longint      cycle;
  read_mode_e  read_mode;
  bit          obey_xoff;
  int unsigned reaction;
  bit          check_lower;
  bit          check_link;
  bit          relaxed;
  bit          xoff_hist             [REACTION_CYCLES+1];
  longint      pending_cols;
  longint      words_sent;
  int unsigned delivered_entries;
  int unsigned overflow_count;
  int unsigned record_overflow_count;
  bit          write_hist            [                3];
  int unsigned replaced;
  int unsigned xoff_rises;
  int unsigned xon_falls;
  int unsigned blocked_cycles;
  int unsigned max_used;
  bit          xoff_prev;
  longint      pending_hist          [                6];
  bit          count_bank;
  longint      bank_writes;
  longint      bank_reads;
  longint      count_cycles;
  longint      pending_high;
  longint      pending_low;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%0t: %s", $time, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Link driver
  // ---------------------------------------------------------------------------
  // The ATE stops sending REACTION cycles after it sees XOFF when it obeys.
  bit send_allowed;

  always_comb begin
    send_allowed = !obey_xoff || !xoff_hist[reaction];
  end

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      rec_wr_valid <= 1'b0;
      rec_wr       <= '0;
      verdict      <= '0;
    end else begin
      for (int i = REACTION_CYCLES; i > 0; i--) xoff_hist[i] = xoff_hist[i-1];
      xoff_hist[0] = xoff;
      if (send_allowed && link.words.size() != 0) begin
        automatic word_stim_t w = link.words.pop_front();
        rec_wr_valid <= w.valid;
        rec_wr       <= w.wr;
        verdict      <= w.verdict;
        pending_cols += w.pending_delta;
        words_sent++;
      end else begin
        if (link.words.size() != 0) blocked_cycles++;
        rec_wr_valid <= 1'b0;
        rec_wr       <= '0;
        verdict      <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reader and scoreboard
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      rec_ready <= 1'b0;
    end else begin
      case (read_mode)
        READ_ALWAYS: rec_ready <= 1'b1;
        READ_STALL:  rec_ready <= 1'b0;
        default:     rec_ready <= ($urandom_range(0, 99) < 70);
      endcase
    end
  end

  function automatic bit first_beat_matches(exp_beat_t exp);
    if (!exp.first || exp.kind != rec.kind) return 1'b0;
    for (int c = 0; c < WORD_COLS; c++) begin
      if (c < exp.cols && rec.beat.data[c*COL_BITS+:COL_BITS] != exp.data[c*COL_BITS+:COL_BITS])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void drop_expected_entry();
    int unsigned entry = link.beats[0].entry;
    if (link.beats[0].kind == REC_PACKET) replaced++;
    while (link.beats.size() != 0 && link.beats[0].entry == entry) void'(link.beats.pop_front());
    delivered_entries = entry + 1;
  endfunction

  task automatic compare_beat();
    exp_beat_t exp;
    if (link.beats.size() == 0) begin
      check(1'b0, "beat with nothing expected");
      return;
    end

    // After overflows a record may be missing or replaced by a FAIL marker,
    // while everything that arrives must be a whole expected record in order
    if (relaxed && rec.beat.first) begin
      if (rec.kind == REC_FAIL && link.beats[0].kind != REC_FAIL) begin
        checks++;
        return;
      end
      while (link.beats.size() != 0 && !first_beat_matches(link.beats[0])) drop_expected_entry();
      if (link.beats.size() == 0) begin
        check(1'b0, $sformatf("%s beat matches no expected record", rec.kind.name()));
        return;
      end
    end
    exp = link.beats[0];

    void'(link.beats.pop_front());
    check(rec.kind == exp.kind, $sformatf(
          "kind %s, expected %s (entry %0d)", rec.kind.name(), exp.kind.name(), exp.entry));
    check(rec.beat.first == exp.first && rec.beat.last == exp.last, $sformatf(
          "first/last %b%b, expected %b%b (entry %0d)",
          rec.beat.first,
          rec.beat.last,
          exp.first,
          exp.last,
          exp.entry
          ));
    check(rec.beat.col_valid == WORD_COLS'((1 << exp.cols) - 1), $sformatf(
          "col_valid %b, expected %0d columns (entry %0d)", rec.beat.col_valid, exp.cols, exp.entry
          ));
    for (int c = 0; c < WORD_COLS; c++) begin
      if (c < exp.cols) begin
        check(rec.beat.data[c*COL_BITS+:COL_BITS] == exp.data[c*COL_BITS+:COL_BITS], $sformatf(
              "column %0d data %h, expected %h (entry %0d)",
              c,
              rec.beat.data[c*COL_BITS+:COL_BITS],
              exp.data[c*COL_BITS+:COL_BITS],
              exp.entry
              ));
      end
    end
    pending_cols -= (exp.kind == REC_PACKET) ? exp.cols : 1;
    if (exp.last) delivered_entries = exp.entry + 1;
  endtask

  always @(posedge core_clk) begin
    if (core_rst_n && rec_valid && rec_ready) compare_beat();
  end

  // ---------------------------------------------------------------------------
  // Level, flow state and overflow checks
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin
    if (core_rst_n) begin
      int unsigned used;
      longint      link_pending;
      bit          expected_xoff;
      cycle++;
      used = BUFFER_WORDS - 32'(free_words);

      // The store sees a word a few cycles after the driver, so the bounds
      // take the pending count over the last cycles
      for (int i = $size(pending_hist) - 1; i > 0; i--) pending_hist[i] = pending_hist[i-1];
      pending_hist[0] = pending_cols;
      pending_high    = pending_cols;
      pending_low     = pending_cols;
      foreach (pending_hist[i]) begin
        if (pending_hist[i] > pending_high) pending_high = pending_hist[i];
        if (pending_hist[i] < pending_low) pending_low = pending_hist[i];
      end
      if (used > max_used) max_used = used;

      // Flow levels with hysteresis
      expected_xoff = (32'(free_words) < 32'(CFG.xoff_free_words)) ? 1'b1 :
          (32'(free_words) >= 32'(CFG.xon_free_words)) ? 1'b0 : xoff_prev;
      check(xoff == expected_xoff, $sformatf("xoff %b at %0d free words", xoff, free_words));
      if (xoff && !xoff_prev) xoff_rises++;
      if (!xoff && xoff_prev) xon_falls++;
      xoff_prev = xoff;

      // Space in use against the columns still owed to the reader
      if (!relaxed) begin
        check(longint'(used) <= (pending_high + 7) / 8 + 1, $sformatf(
              "%0d words in use for %0d pending columns", used, pending_high));
      end
      if (check_lower) begin
        check(
            longint'(used) + 3 >= (pending_low - longint'(HELD_COLS) - longint'(2 * WORD_COLS)) / 8,
            $sformatf("%0d words in use for %0d pending columns", used, pending_low));
      end

      // Space in use against the link columns from the oldest pending record
      if (check_link && delivered_entries < link.entries.size()) begin
        link_pending = words_sent * WORD_COLS - link.entries[delivered_entries].link_start;
        if (link_pending < 0) link_pending = 0;
        check(longint'(used) <= (link_pending + 7) / 8 + 1, $sformatf(
              "%0d words in use for %0d link columns", used, link_pending));
      end

      // Store bandwidth, read from the bank ports
      if (count_bank) begin
        count_cycles++;
        bank_writes += u_dut.u_banks.wr_valid[0] + u_dut.u_banks.wr_valid[1];
        bank_reads += u_dut.u_banks.rd_grant;
      end

      if (overflow) begin
        overflow_count++;
        check(free_words <= 11'd4, $sformatf("overflow with %0d free words", free_words));
      end

      // The record overflow flag follows its record write by two cycles
      if (record_overflow) begin
        record_overflow_count++;
        check(write_hist[1], "record overflow without a write two cycles before");
      end
      write_hist[2] = write_hist[1];
      write_hist[1] = write_hist[0];
      write_hist[0] = rec_wr_valid || verdict.valid != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase helpers
  // ---------------------------------------------------------------------------
  task automatic wait_drain(string name);
    longint start = cycle;
    int unsigned quiet = 0;
    while (link.words.size() != 0 || (link.beats.size() != 0 && !(relaxed && quiet > 200))) begin
      @(posedge core_clk);
      quiet = rec_valid ? 0 : quiet + 1;
      if (cycle - start > 400000) $fatal(1, "phase %s does not drain", name);
    end
    while (relaxed && link.beats.size() != 0) drop_expected_entry();
    if (relaxed) pending_cols = 0;
    repeat (40) @(posedge core_clk);
    check(rec_valid == 1'b0, $sformatf("%s: beat left after drain", name));
    check(32'(free_words) == BUFFER_WORDS, $sformatf(
          "%s: %0d free words after drain", name, free_words));
    check(pending_cols == 0, $sformatf("%s: %0d columns pending after drain", name, pending_cols));
    $display("phase %s done at cycle %0d, checks %0d, errors %0d, xoff %0d/%0d, max used %0d words",
             name, cycle, checks, errors, xoff_rises, xon_falls, max_used);
  endtask

  function automatic verdict_e pick_verdict(int unsigned fail_percent);
    return ($urandom_range(0, 99) < fail_percent) ? VERDICT_FAIL : VERDICT_GOOD;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  initial begin
    longint start;
    int unsigned overflow_before;
    errors                = 0;
    checks                = 0;
    cycle                 = 0;
    pending_cols          = 0;
    words_sent            = 0;
    delivered_entries     = 0;
    overflow_count        = 0;
    record_overflow_count = 0;
    foreach (write_hist[i]) write_hist[i] = 1'b0;
    replaced       = 0;
    xoff_rises     = 0;
    xon_falls      = 0;
    blocked_cycles = 0;
    max_used       = 0;
    xoff_prev      = 1'b0;
    foreach (xoff_hist[i]) xoff_hist[i] = 1'b0;
    foreach (pending_hist[i]) pending_hist[i] = 0;
    link        = new();
    read_mode   = READ_RANDOM;
    obey_xoff   = 1'b1;
    reaction    = REACTION_CYCLES;
    check_lower = 1'b1;
    check_link  = 1'b0;
    relaxed     = 1'b0;
    count_bank  = 1'b0;

    core_rst_n  = 1'b0;
    repeat (5) @(posedge core_clk);
    core_rst_n = 1'b1;
    repeat (2) @(posedge core_clk);

    // Random mix with markers, drops and forwarded packets
    for (int i = 0; i < 400; i++) begin
      automatic int unsigned pick = $urandom_range(0, 99);
      if (pick < 8) begin
        link.add_clear($urandom_range(0, 2) == 0, make_random(40));
      end else if (pick < 18) begin
        link.add_packet(make_random(40), 1'b0, VERDICT_GOOD, $urandom_range(0, 6));
      end else begin
        link.add_packet(make_random(200), 1'b1, pick_verdict(20), $urandom_range(0, 6));
      end
    end
    link.finish();
    wait_drain("random");

    // Failed records between good ones, and two ends in one word
    check_link = 1'b1;
    for (int i = 0; i < 300; i++) begin
      link.add_packet(make_scan($urandom_range(5, 40)), 1'b1, pick_verdict(40));
      link.add_packet(make_short(CMD_RESET), 1'b1, pick_verdict(40));
    end
    link.finish();
    wait_drain("reclaim");
    check(link.two_ends >= 20, $sformatf("only %0d words with two ends", link.two_ends));

    // 32 back-to-back CH-SELECT records
    read_mode = READ_ALWAYS;
    for (int i = 0; i < 32; i++) link.add_packet(make_chselect(32), 1'b1, VERDICT_GOOD);
    link.finish();
    wait_drain("chselect32");

    // Back-to-back 1,024-frame SCAN records
    start = cycle;
    for (int i = 0; i < 1000; i++)
    link.add_packet(make_scan(MAX_PAYLOAD_FRAMES), 1'b1, VERDICT_GOOD);
    link.finish();
    wait_drain("scan1024");
    $display("scan1024: %0d cycles for 1000 records, %0.2f cycles each", cycle - start,
             real'(cycle - start) / 1000.0);
    check(overflow_count == 0, "overflow in the 1,024-frame SCAN stream");

    // Minimum-size records with the reader stalled
    read_mode      = READ_STALL;
    blocked_cycles = 0;
    for (int i = 0; i < 4000; i++) link.add_packet(make_short(CMD_CONFIG), 1'b1, VERDICT_GOOD);
    link.finish();
    while (blocked_cycles < 3000) @(posedge core_clk);
    check(xoff == 1'b1, "no XOFF with the reader stalled");
    $display("minimum records: %0d words in use with the reader stalled, %0d records left to send",
             max_used, link.words.size());
    read_mode = READ_ALWAYS;
    wait_drain("minimum");
    check(overflow_count == 0, "overflow with minimum records and XOFF obeyed");

    // 6-frame SCAN records back to back, level against the link
    for (int i = 0; i < 3000; i++) link.add_packet(make_scan(6), 1'b1, VERDICT_GOOD);
    link.finish();
    wait_drain("scan6");
    check(overflow_count == 0, "overflow with 6-frame SCANs and XOFF obeyed");

    // Write bandwidth: short records arrive at full rate while the reader
    // streams a backlog at one word per cycle
    read_mode = READ_STALL;
    obey_xoff = 1'b0;
    for (int i = 0; i < 9; i++) link.add_packet(make_scan(MAX_PAYLOAD_FRAMES), 1'b1, VERDICT_GOOD);
    link.finish();
    while (link.words.size() != 0) @(posedge core_clk);
    repeat (100) @(posedge core_clk);
    for (int i = 0; i < 400; i++) link.add_packet(make_chselect(8), 1'b1, VERDICT_GOOD);
    link.finish();
    read_mode = READ_ALWAYS;
    repeat (20) @(posedge core_clk);
    bank_writes  = 0;
    bank_reads   = 0;
    count_cycles = 0;
    count_bank   = 1'b1;
    repeat (300) @(posedge core_clk);
    count_bank = 1'b0;
    $display("bandwidth: %0.2f word writes and %0.2f word reads per cycle",
             real'(bank_writes) / count_cycles, real'(bank_reads) / count_cycles);
    check(bank_writes >= count_cycles * 5 / 4, "less than 1.25 word writes per cycle");
    check(bank_reads >= count_cycles * 19 / 20, "reads starved by writes");
    obey_xoff = 1'b1;
    wait_drain("bandwidth");

    // Overflow: the reader stalls and XOFF is ignored
    check_lower     = 1'b0;
    check_link      = 1'b0;
    relaxed         = 1'b1;
    read_mode       = READ_STALL;
    obey_xoff       = 1'b0;
    overflow_before = overflow_count;
    for (int i = 0; i < 200; i++) link.add_packet(make_random(1024), 1'b1, pick_verdict(10));
    link.finish();
    while (link.words.size() != 0) @(posedge core_clk);
    repeat (20) @(posedge core_clk);
    read_mode = READ_ALWAYS;
    obey_xoff = 1'b1;
    wait_drain("overflow");
    check(overflow_count - overflow_before >= 3, $sformatf(
          "only %0d overflows", overflow_count - overflow_before));
    check(replaced >= 1 && replaced <= overflow_count, $sformatf(
          "%0d records lost for %0d overflows", replaced, overflow_count));
    check(record_overflow_count >= 1 && record_overflow_count <= overflow_count, $sformatf(
          "%0d record overflow cycles for %0d overflows", record_overflow_count, overflow_count));

    // Coverage of the flow levels
    check(xoff_rises >= 3 && xon_falls >= 3, $sformatf(
          "XOFF %0d and XON %0d transitions", xoff_rises, xon_falls));

    $display("checks %0d, errors %0d, overflows %0d, replaced %0d", checks, errors, overflow_count,
             replaced);
    if (errors == 0 && checks >= MIN_CHECKS) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors, %0d checks (minimum %0d)", errors, checks, MIN_CHECKS);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge core_clk);
    $fatal(1, "watchdog: test hangs");
  end

endmodule
