// =============================================================================
// tb.sv : framer and CRC check against the reference model
// =============================================================================
module tb;
  import ppr_pkg::*;
  import framer_tb_pkg::*;

  localparam int unsigned RANDOM_PACKETS = 2500;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned DRAIN_CYCLES = 400;
  localparam int unsigned MIN_CHECKS = 20000;
  localparam int unsigned MAX_CYCLES = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and framer
  // ---------------------------------------------------------------------------
  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  wstream_t       ws;
  logic           ws_break;
  logic           ws_loss;
  frm_t           frm;
  logic     [1:0] frm_stray;
  logic           frm_loss;
  logic           crc_error;
  logic           frame_error;

  always #1.28 clk = ~clk;

  ppr_framer dut (
      .core_clk   (clk),
      .core_rst_n (rst_n),
      .ws         (ws),
      .ws_break   (ws_break),
      .ws_loss    (ws_loss),
      .frm        (frm),
      .frm_stray  (frm_stray),
      .frm_loss   (frm_loss),
      .crc_error  (crc_error),
      .frame_error(frame_error)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  framer_stim    stim;
  framer_model   model;
  packet_monitor seen;
  int unsigned   errors = 0;
  int unsigned   checks = 0;
  int unsigned   out_count = 0;
  int unsigned   crc_pulses = 0;
  int unsigned   frame_pulses = 0;
  int unsigned   cycle = 0;
  int unsigned   drive_cycle[$];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic void compare_beat(out_beat_t got, int unsigned got_cycle);
    out_beat_t exp;
    string     where;
    if (out_count >= model.beats.size()) begin
      check(0, $sformatf(
            "cycle %0d: output beat %0d beyond the %0d expected",
            got_cycle,
            out_count,
            model.beats.size()
            ));
      return;
    end
    exp   = model.beats[out_count];
    where = $sformatf("beat %0d (input beat %0d)", out_count, model.beat_of[out_count]);
    check(got_cycle == drive_cycle[model.beat_of[out_count]] + LATENCY, $sformatf(
          "%s: latency %0d", where, got_cycle - drive_cycle[model.beat_of[out_count]]));
    check(got.valid == exp.valid && got.evt == exp.evt && got.abort == exp.abort, $sformatf(
          "%s: valid %b evt %s abort %b, expected %b %s %b",
          where,
          got.valid,
          got.evt.name(),
          got.abort,
          exp.valid,
          exp.evt.name(),
          exp.abort
          ));
    check(got.stray == exp.stray && got.loss == exp.loss, $sformatf(
          "%s: framing errors outside %b loss %b, expected %b %b",
          where,
          got.stray,
          got.loss,
          exp.stray,
          exp.loss
          ));
    if (exp.valid) begin
      check(got.word == exp.word, $sformatf("%s: word differs", where));
      check(got.pkt == exp.pkt && got.body == exp.body, $sformatf(
            "%s: pkt %b body %b, expected %b %b", where, got.pkt, got.body, exp.pkt, exp.body));
      check(
          got.sop == exp.sop && (!exp.sop || got.sop_col == exp.sop_col), $sformatf(
          "%s: sop %b at %0d, expected %b at %0d", where, got.sop, got.sop_col, exp.sop, exp.sop_col
          ));
      check(got.over == exp.over && (!exp.over || got.over_col == exp.over_col), $sformatf(
            "%s: over %b at %0d, expected %b at %0d",
            where,
            got.over,
            got.over_col,
            exp.over,
            exp.over_col
            ));
      check(got.eop == exp.eop, $sformatf("%s: eop %b, expected %b", where, got.eop, exp.eop));
      for (int unsigned e = 0; e < 2; e++) begin
        if (exp.eop[e]) begin
          check(got.eop_col[e] == exp.eop_col[e] && got.eop_good[e] == exp.eop_good[e], $sformatf(
                "%s: end %0d at %0d good %b, expected at %0d good %b",
                where,
                e,
                got.eop_col[e],
                got.eop_good[e],
                exp.eop_col[e],
                exp.eop_good[e]
                ));
        end
      end
    end
    out_count++;
  endfunction

  function automatic void compare_packets();
    check(seen.packets.size() == model.packets.size(), $sformatf(
          "%0d packets seen, %0d expected", seen.packets.size(), model.packets.size()));
    for (int unsigned p = 0; p < seen.packets.size() && p < model.packets.size(); p++) begin
      packet_t got = seen.packets[p];
      packet_t exp = model.packets[p];
      check(got == exp, $sformatf(
            "packet %0d: start %0d stop %0d by T %b good %b cols %0d, expected %0d %0d %b %b %0d",
            p,
            got.start,
            got.stop,
            got.closed_by_end,
            got.good,
            got.cols,
            exp.start,
            exp.stop,
            exp.closed_by_end,
            exp.good,
            exp.cols
            ));
    end
  endfunction

  function automatic void check_cover(int unsigned count, int unsigned minimum, string what);
    $display("  %s: %0d", what, count);
    check(count >= minimum, $sformatf(
          "coverage: %s seen %0d times, at least %0d needed", what, count, minimum));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and run
  // ---------------------------------------------------------------------------
  initial begin
    stim  = new();
    model = new();
    seen  = new();

    stim.add_directed();
    stim.make_beats(0, 0, 0, 0);
    stim.add_cut(LINK_CLEAR, 1'b0);
    stim.add_cut(LINK_NONE, 1'b1);
    stim.add_cut(LINK_CLEAR, 1'b1);
    stim.add_cut(LINK_XOFF, 1'b0);
    stim.add_cut(LINK_NONE, 1'b1, 1'b1);
    stim.add_gap_break(1'b1);
    stim.add_gap_break(1'b0);
    stim.add_cut_at_seven(1'b0);
    stim.add_cut_at_seven(1'b1);
    stim.add_reset();
    for (int unsigned p = 0; p < RANDOM_PACKETS; p++) begin
      stim.add_random_packet();
      if (p % 50 == 49) stim.make_beats(3, 3, 3, 25);
      if (p == RANDOM_PACKETS / 2) stim.add_reset();
    end
    stim.space_for_start(0);
    stim.pad_to_word();
    stim.make_beats(3, 3, 3, 25);
    foreach (stim.beats[i]) model.step(stim.beats[i], i);

    ws       = '0;
    ws_break = 1'b0;
    ws_loss  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    foreach (stim.beats[i]) begin
      @(negedge clk);
      rst_n = !stim.beats[i].rst;
      if (stim.beats[i].rst) seen.open = 0;
      ws.valid = stim.beats[i].valid;
      ws.word  = stim.beats[i].word;
      ws.evt   = stim.beats[i].evt;
      ws_break = stim.beats[i].brk;
      ws_loss  = stim.beats[i].loss;
      drive_cycle.push_back(cycle);
    end
    @(negedge clk);
    ws       = '0;
    ws_break = 1'b0;
    ws_loss  = 1'b0;
    repeat (DRAIN_CYCLES) @(negedge clk);

    check(out_count == model.beats.size(), $sformatf(
          "%0d output beats, %0d expected", out_count, model.beats.size()));
    compare_packets();
    check(crc_pulses == model.crc_errors, $sformatf(
          "%0d crc_error pulses, %0d expected", crc_pulses, model.crc_errors));
    check(frame_pulses == model.frame_errors, $sformatf(
          "%0d frame_error pulses, %0d expected", frame_pulses, model.frame_errors));

    $display("framer: %0d input beats, %0d output beats, %0d packets", stim.beats.size(),
             out_count, seen.packets.size());
    check_cover(model.good_packets, 500, "good packets");
    check_cover(model.longest_good, MAX_PACKET_COLS, "longest good packet");
    check_cover(model.crc_failed, 20, "CRC failures");
    check_cover(stim.injected_last_payload, 20, "last payload column corrupted");
    check_cover(model.data_failed, 10, "E or P column failures");
    check_cover(model.start_inside, 10, "starts inside a packet");
    check_cover(model.rejected_inside, 10, "rejected starts inside");
    check_cover(model.rejected_outside, 10, "rejected starts outside");
    check_cover(model.rejected_same_word, 10, "second start in a word");
    check_cover(model.rejected_at_seven, 2, "starts seven columns apart");
    check_cover(model.end_outside, 10, "ends outside a packet");
    check_cover(model.data_outside, 10, "D columns outside a packet");
    check_cover(model.stray_before, 20, "framing errors outside ahead of an S or alone");
    check_cover(model.stray_behind, 5, "framing errors outside behind a packet of the word");
    check_cover(model.rest_dropped, 100, "dropped columns of a cut or lost packet");
    check_cover(stim.lost_starts, 20, "packets with a lost S");
    check_cover(model.losses, 5, "losses of alignment");
    check_cover(model.losses_outside, 2, "losses of alignment outside a packet");
    check_cover(model.oversize, 5, "oversize packets");
    check_cover(model.oversize_good_crc, 2, "oversize packets with a good CRC");
    check_cover(model.oversize_start_inside, 1, "oversize packets ended by an S");
    check_cover(model.longest_oversize, 3 * MAX_PACKET_COLS, "longest oversize packet");
    check_cover(model.clear_aborts, 3, "packets cut by CLEAR");
    check_cover(model.break_aborts, 3, "packets cut by a break");
    check_cover(model.two_ends, 20, "words with two ends");
    check_cover(model.end_at_first_col, 20, "ends in column 0");
    check_cover(stim.event_with_word, 20, "events with a word");
    check_cover(model.resets, 2, "core resets");

    if (errors == 0 && checks >= MIN_CHECKS) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n) begin
      out_beat_t got;
      crc_pulses += 32'(crc_error);
      frame_pulses += 32'(frame_error);
      if (frm.valid || frm.evt != LINK_NONE || frm.abort || frm_loss) begin
        got.stray    = frm_stray;
        got.loss     = frm_loss;
        got.valid    = frm.valid;
        got.word     = frm.word;
        got.evt      = frm.evt;
        got.abort    = frm.abort;
        got.pkt      = frm.pkt;
        got.body     = frm.body;
        got.sop      = frm.sop;
        got.sop_col  = frm.sop_col;
        got.over     = frm.over;
        got.over_col = frm.over_col;
        got.eop      = frm.eop;
        got.eop_col  = frm.eop_col;
        got.eop_good = frm.eop_good;
        compare_beat(got, cycle);
        seen.step(got);
      end
    end
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  end

endmodule
