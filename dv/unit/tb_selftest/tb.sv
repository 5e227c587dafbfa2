// =============================================================================
// tb.sv : self-test of the testbench classes without a device
// =============================================================================
module tb;
  import ppr_pkg::*;
  import ppr_tb_pkg::*;

  // zlib's CRC-32 over DPI-C, against which the testbench's own is checked
  import "DPI-C" ppr_crc32_col = function int unsigned zlib_crc32_col(
    input int unsigned crc,
    input int unsigned col,
    input int          n);
  import "DPI-C" ppr_crc32_byte = function int unsigned zlib_crc32_byte(
    input int unsigned  crc,
    input byte unsigned b);

  localparam int unsigned MIN_CHECKS = 2000;

  ppr_tb_ctrl_if #(.DEVICES(NUM_DEVICES)) ctrl ();

  logic                   clk;
  logic                   ref_clk;
  bit                     run_ref;
  longint unsigned        cycles;
  longint unsigned        ref_cycles;

  ppr_ate_tx              ate;
  ppr_lane                lane;
  ppr_link_rx             rx;
  ppr_collect             sink;
  logic            [65:0] wire_word;
  logic            [65:0] ate_word;

  ppr_tb_clock #(
      .PERIOD_PS(CORE_PERIOD_PS)
  ) u_clock (
      .enable  (1'b1),
      .ppm     (ctrl.ppm[0]),
      .phase_ps(0.0),
      .clk     (clk)
  );

  ppr_tb_clock #(
      .PERIOD_PS(CORE_PERIOD_PS)
  ) u_ref_clock (
      .enable  (run_ref),
      .ppm     (ctrl.ppm[1]),
      .phase_ps(0.0),
      .clk     (ref_clk)
  );

  always @(posedge clk) begin
    bit [NUM_LANES-1:0][65:0] blocks;
    cycles++;
    if (watchdog_hit()) $fatal(1, "TEST FAILED: watchdog");
    if (rx != null) begin
      rx.push_word(wire_word);
      wire_word <= lane.tick(ate_word);
      blocks = ate.tick();
      ate_word <= blocks[0];
    end
  end

  always @(posedge ref_clk) ref_cycles++;

  function automatic bit watchdog_hit();
    return cycles > 3_000_000;
  endfunction

  // ---------------------------------------------------------------------------
  // CRC against zlib's check value and zlib itself
  // ---------------------------------------------------------------------------
  task automatic check_crc();
    int unsigned  crc;
    ppr_pkt_ident pkt;
    int unsigned  by_byte = 0;
    int unsigned  ours = 0;
    int unsigned  zlib = 0;
    int unsigned  mismatches = 0;

    crc = ppr_crc32_col(0, 32'h3433_3231, 4);
    crc = ppr_crc32_col(crc, 32'h3837_3635, 4);
    crc = ppr_crc32_col(crc, 32'h0000_0039, 1);
    ppr_log::check(crc == 32'hCBF4_3926, $sformatf("CRC of 123456789 is %08h", crc));

    pkt = new(CMD_CONFIG, 16'h1234);
    for (int i = 0; i < 4; i++) by_byte = ppr_crc32_byte(by_byte, pkt.get_byte(i));
    ppr_log::check(pkt.crc() == by_byte, "column CRC differs from byte CRC");
    ppr_log::check(pkt.cols[0] == 32'h3412_01FB, $sformatf("CONFIG S column %08h", pkt.cols[0]));

    // Random columns of 1 to 4 bytes, then single bytes, on running values
    for (int i = 0; i < 20000; i++) begin
      int unsigned col = $urandom();
      int          n = $urandom_range(4, 1);
      ours = ppr_crc32_col(ours, col, n);
      zlib = zlib_crc32_col(zlib, col, n);
      if (ours != zlib) mismatches++;
      ours = ppr_crc32_byte(ours, col[31:24]);
      zlib = zlib_crc32_byte(zlib, col[31:24]);
      if (ours != zlib) mismatches++;
    end
    ppr_log::check(mismatches == 0, $sformatf("%0d CRC values differ from zlib", mismatches));
  endtask

  // ---------------------------------------------------------------------------
  // Block table and scrambler
  // ---------------------------------------------------------------------------
  function automatic col_t random_col(col_kind_e kind);
    case (kind)
      COL_D: return make_col(COL_D, $urandom());
      COL_S:
      return make_col(
          COL_S, {$urandom_range(255), $urandom_range(255), 8'($urandom_range(255)), CHAR_SOP}
      );
      default:
      return make_col(kind, kind == COL_T ? COL_DATA_T : kind == COL_P ? COL_DATA_P : COL_DATA_E);
    endcase
  endfunction

  task automatic check_codec();
    col_kind_e kinds[5] = '{COL_D, COL_S, COL_T, COL_P, COL_E};
    link_e links[4] = '{LINK_IDLE, LINK_XOFF, LINK_XON, LINK_CLEAR};
    ppr_scrambler scrambler = new({$urandom(), $urandom()});
    ppr_scrambler descrambler = new('0);

    for (int n = 0; n < 200; n++) begin
      foreach (kinds[a])
      foreach (kinds[b]) begin
        col_t col0 = random_col(kinds[a]);
        col_t col1 = random_col(kinds[b]);
        block_t blk;
        block_t back;
        bit [65:0] line;
        if (!block_encodable(col0, col1)) continue;
        blk  = column_block(col0, col1);
        line = descrambler.descramble(scrambler.scramble(block_encode(blk)));
        back = block_decode(line);
        if (n > 0)
          ppr_log::check(
              back == blk, $sformatf(
              "block %s %s does not round-trip", kind_name(col0.kind), kind_name(col1.kind)));
      end
    end

    // Vector scrambler against the serial form of the polynomial
    begin
      ppr_scrambler vector = new('0);
      bit [57:0]    serial = '0;
      for (int n = 0; n < 300; n++) begin
        bit [65:0] raw = {$urandom(), $urandom(), 2'($urandom())};
        bit [65:0] line = vector.scramble(raw);
        bit [65:0] expected = raw;
        for (int i = 2; i < 66; i++) begin
          expected[i] = raw[i] ^ serial[38] ^ serial[57];
          serial      = {serial[56:0], expected[i]};
        end
        ppr_log::check(line == expected, $sformatf(
                       "scrambled block %0d differs from the serial form", n));
      end
    end
    foreach (links[i]) begin
      block_t back = block_decode(block_encode(link_block(links[i])));
      ppr_log::check(back.link == links[i] && !back.code_err, "link block does not round-trip");
    end
    begin
      bit [65:0] line = block_encode(column_block(random_col(COL_D), random_col(COL_D)));
      block_t    back;
      line[1:0] = 2'b00;
      back = block_decode(line);
      ppr_log::check(back.code_err && back.col[0].kind == COL_E && back.col[1].kind == COL_E,
                     "00 header not a code error");
      line = block_encode(column_block(random_col(COL_T), random_col(COL_P)));
      line[2+8+:8] = 8'h55;
      back = block_decode(line);
      ppr_log::check(back.code_err && back.col[0].kind == COL_E && back.col[1].kind == COL_P,
                     "a bad character does not make its own column E");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Field checks of section 4.2
  // ---------------------------------------------------------------------------
  task automatic check_fields();
    ppr_cfg_t     cfg = CFG_DEFAULT;
    ppr_cfg_t     lean = CFG_LEAN;
    ppr_pkt_ident ident;
    ppr_pkt_reset reset;
    ppr_pkt_chsel chsel;
    ppr_pkt_scan  scan;
    ppr_pkt_raw   raw;
    ppr_pkt       parsed;

    ident = new(CMD_CONFIG, 16'h0000);
    ppr_log::check(!ident.format_ok(cfg), "CONFIG with ID 0 accepted");
    ident = new(CMD_CONFIG, 16'h0002);
    ppr_log::check(ident.format_ok(cfg), "CONFIG rejected");
    ident.cols.push_back(0);
    ppr_log::check(!ident.format_ok(cfg), "CONFIG with a column after S accepted");
    reset = new(CMD_RESET, 16'h0002);
    ppr_log::check(!reset.format_ok(cfg), "RESET type 2 accepted");
    raw = new(CMD_RAW, 5);
    ppr_log::check(raw.format_ok(cfg) && !raw.format_ok(lean), "RAW build check wrong");

    for (int n = 1; n <= 4; n++) begin
      bit [15:0] entries[$];
      repeat (n) entries.push_back(16'($urandom()));
      chsel = ppr_pkt_chsel::make(3, entries);
      ppr_log::check(chsel.cols.size() == ppr_pkt_chsel::cols_for(n) && chsel.format_ok(cfg),
                     $sformatf("CH-SELECT with %0d entries rejected", n));
      parsed = ppr_pkt::parse(chsel.cols);
      ppr_log::check(parsed.same(chsel) && parsed.name() == chsel.name(),
                     "CH-SELECT does not parse back");
    end
    chsel = ppr_pkt_chsel::make(31, '{16'h1, 16'h2, 16'h3});
    ppr_log::check(!chsel.format_ok(cfg), "CH-SELECT past group 32 accepted");
    chsel = ppr_pkt_chsel::make(GROUP_BCAST, '{16'h00FF});
    ppr_log::check(chsel.format_ok(cfg) && !chsel.format_ok(lean),
                   "broadcast entry build check wrong");

    scan = ppr_pkt_scan::make(8'h05, 4'b0111, 100, 13);
    ppr_log::check(scan.format_ok(cfg), "SCAN rejected");
    ppr_log::check(scan.cols[1] == 32'h0D00_0000 && scan.cols[2] == 32'h6400_0000,
                   "SCAN fields not most significant byte first");
    scan = ppr_pkt_scan::make(8'h05, 4'b0101, 3, 0);
    ppr_log::check(!scan.format_ok(cfg), "SCAN with S = 0 and non-zero cycles accepted");
    scan = ppr_pkt_scan::make(8'h05, 4'b0100, 0, 0);
    ppr_log::check(scan.format_ok(cfg), "capture-only SCAN rejected");
    scan = ppr_pkt_scan::make(8'h21, 4'b0010, 1, 1);
    ppr_log::check(!scan.format_ok(cfg), "SCAN to ID 33 accepted");
    scan = ppr_pkt_scan::make(SCAN_ID_BCAST, 4'b0010, 1, 1);
    ppr_log::check(scan.format_ok(cfg) && !scan.format_ok(lean),
                   "broadcast SCAN build check wrong");
    scan = ppr_pkt_scan::make(8'h01, 4'b0010, 1, 1);
    scan.cols.push_back(0);
    ppr_log::check(!scan.format_ok(cfg), "SCAN with a wrong length accepted");
  endtask

  // ---------------------------------------------------------------------------
  // Reference model on the draft's interleave examples
  // ---------------------------------------------------------------------------
  function automatic ppr_ref_device fresh_model();
    ppr_scan_sb    sb = new(0);
    ppr_ref_device model = new(0, sb);
    foreach (model.chains[c]) begin
      model.chains[c].resize(40);
      model.chains[c].randomize_cells();
    end
    return model;
  endfunction

  // Channel c of group 1 must get exactly the payload bits listed, in order
  task automatic expect_bits(ppr_ref_device model, int unsigned chan, int unsigned bits[$],
                             ppr_pkt_scan scan, string label);
    ppr_log::check(model.sb.ops[chan].size() == bits.size(), $sformatf(
                   "%s: channel %0d has %0d shifts, expected %0d",
                   label,
                   chan,
                   model.sb.ops[chan].size(),
                   bits.size()
                   ));
    foreach (bits[k]) begin
      if (k >= model.sb.ops[chan].size()) break;
      ppr_log::check(model.sb.ops[chan][k].value == scan.get_bit(bits[k]), $sformatf(
                     "%s: channel %0d shift %0d is not payload bit %0d", label, chan, k, bits[k]));
    end
  endtask

  task automatic run_example(bit [15:0] sel, int unsigned round_bits, int unsigned ilv_log2,
                             int unsigned cycles, int unsigned frames, output ppr_ref_device model,
                             output ppr_pkt_scan scan);
    model = fresh_model();
    model.entry[1] = sel;
    model.round_bits = round_bits;
    model.ilv_log2 = ilv_log2;
    ppr_log::check(
        model.frames_for(1, 1'b1, cycles) == frames, $sformatf(
        "layout of %04b: FRAMES %0d, expected %0d", sel, model.frames_for(1, 1'b1, cycles), frames
        ));
    scan = ppr_pkt_scan::make(1, 4'b0010, cycles, frames);
    model.exec_scan(scan);
  endtask

  task automatic check_examples();
    ppr_ref_device model;
    ppr_pkt_scan   scan;
    int unsigned   bits  [$];
    ppr_pkt_scan   resp;

    // 0b1111, data size 4, interleave 1, cycle count 3
    run_example(16'b1111, 0, 0, 3, 1, model, scan);
    for (int j = 0; j < 4; j++) begin
      bits = '{j, 4 + j, 8 + j};
      expect_bits(model, j, bits, scan, "0b1111");
    end

    // 0b0111, data size 4: bits 3, 7 and 11 are padding
    run_example(16'b0111, 4, 0, 3, 1, model, scan);
    for (int j = 0; j < 3; j++) begin
      bits = '{j, 4 + j, 8 + j};
      expect_bits(model, j, bits, scan, "0b0111");
    end
    $cast(resp, model.resp_q[0]);
    ppr_log::check(resp.get_bit(3) == 0 && resp.get_bit(7) == 0 && resp.get_bit(11) == 0,
                   "0b0111: SCANR padding not zero");

    // CH0 of 32 bits and CH3 of 33 bits at interleave 4 and 8 (the draft's slides)
    for (int ilv_log2 = 2; ilv_log2 <= 3; ilv_log2++) begin
      int unsigned ilv = 1 << ilv_log2;
      run_example(16'b1001, 0, ilv_log2, 32, 2, model, scan);
      for (int c = 0; c < 2; c++) begin
        bits.delete();
        for (int k = 0; k < 32; k++) bits.push_back((k / ilv) * 2 * ilv + c * ilv + k % ilv);
        expect_bits(model, c == 0 ? 0 : 3, bits, scan, $sformatf("CH0/CH3 at interleave %0d", ilv));
      end
      model.entry[1] = 16'b1000;
      ppr_log::check(model.frames_for(1, 1'b1, 1) == 1, "second SCAN of CH3 is not one frame");
      scan = ppr_pkt_scan::make(1, 4'b0011, 1, 1);
      model.exec_scan(scan);
      ppr_log::check(model.sb.ops[3].size() == 33 && model.sb.ops[3][32].value == scan.get_bit(0),
                     "CH3 last bit does not come from the low bit of the only slot");
    end

    // Interleave 2 and a short last round
    run_example(16'b0011, 0, 1, 5, 1, model, scan);
    bits = '{0, 1, 4, 5, 8};
    expect_bits(model, 0, bits, scan, "interleave 2");
    bits = '{2, 3, 6, 7, 10};
    expect_bits(model, 1, bits, scan, "interleave 2");
  endtask

  // ---------------------------------------------------------------------------
  // Chain semantics and SCANR prediction
  // ---------------------------------------------------------------------------
  task automatic check_chain();
    ppr_chain chain = new(5);
    bit       outs           [$];
    foreach (chain.cells[i]) chain.cells[i] = 0;
    chain.set(4, 1'b1);
    ppr_log::check(chain.scan_out() == 1'b1, "scan_out is not the last cell");
    chain.shift(1'b1);
    ppr_log::check(chain.get(0) == 1'b1 && chain.scan_out() == 1'b0,
                   "shift does not enter at cell 0");
    chain.capture();
    ppr_log::check(chain.get(0) == 1'b0 && chain.get(1) == 1'b1, "capture is not the inverse");
    for (int i = 0; i < 5; i++) begin
      outs.push_back(chain.scan_out());
      chain.shift(i[0]);
    end
    ppr_log::check(outs.size() == 5 && outs[3] == 1'b1 && outs[4] == 1'b0, "shift-out order wrong");
  endtask

  // ---------------------------------------------------------------------------
  // ATE to lane to receiver, with skew, slips and bit errors
  // ---------------------------------------------------------------------------
  function automatic ppr_pkt random_packet();
    ppr_pkt_ident ident;
    ppr_pkt_reset reset;
    ppr_pkt_chsel chsel;
    ppr_pkt_raw   raw;
    bit [15:0]    entries[$];
    case ($urandom_range(
        5
    ))
      0: begin
        ident = new($urandom_range(1) ? CMD_CONFIG : RSP_TARGETR, 16'($urandom()));
        return ident;
      end
      1: begin
        reset = new(CMD_RESET, 16'($urandom_range(1)));
        return reset;
      end
      2: begin
        repeat ($urandom_range(16, 1)) entries.push_back(16'($urandom()));
        chsel = ppr_pkt_chsel::make($urandom_range(32, 1), entries);
        return chsel;
      end
      3: begin
        raw = new(CMD_RAW, $urandom());
        return raw;
      end
      default: return ppr_pkt_scan::make($urandom_range(32), 4'b0010, 100, $urandom_range(1024));
    endcase
  endfunction

  // With retimes the lane delay changes by whole blocks at run time, which
  // must add or remove IDLE blocks only
  task automatic loopback(int unsigned packets, bit slips, bit errors, bit retimes = 1'b0);
    ppr_pkt sent[$];
    int unsigned start_good;
    int unsigned changed = lane.idles_repeated + lane.idles_dropped;
    int unsigned lock_losses = rx.lock_losses;
    ate.idle_period = retimes ? 12 : ATE_IDLE_BLOCKS;
    sink.items.delete();
    rx.clear_stats();
    for (int i = 0; i < packets; i++) begin
      ppr_pkt pkt = random_packet();
      sent.push_back(pkt);
      if (errors && i % 7 == 3) ate.send(pkt, 32'h0000_0100);
      else ate.send(pkt, 0, -1, $urandom_range(3) == 0 ? $urandom_range(7) : -1);
      if (i % 11 == 5) ate.send_link(LINK_CLEAR);
      if (i % 13 == 6) ate.send_bond();
    end
    while (ate.busy()) begin
      @(posedge clk);
      if (slips && $urandom_range(2000) == 0) lane.slip($urandom_range(1) ? 1 : -1);
      if (retimes && $urandom_range(300) == 0) lane.retime($urandom_range(20));
    end
    // After a relock the x1 words start anywhere until the next link word
    if (slips) ate.send_link(LINK_CLEAR);
    repeat (400) @(posedge clk);
    if (retimes) begin
      ppr_log::check(lane.idles_repeated + lane.idles_dropped > changed + 20, $sformatf(
                     "only %0d IDLE blocks repeated or dropped",
                     lane.idles_repeated + lane.idles_dropped - changed
                     ));
      ppr_log::check(rx.lock_losses == lock_losses, "block lock lost while the lane was retimed");
    end

    // Without slips every packet arrives in order, failed ones flagged
    if (!slips) begin
      int unsigned k = 0;
      foreach (sink.items[i]) begin
        if (sink.items[i].kind != RX_PKT) continue;
        if (k < sent.size()) begin
          bit [31:0] data[$];
          sink.items[i].record(data);
          ppr_log::check(data == sent[k].cols, $sformatf("packet %0d differs after the link", k));
          ppr_log::check(sink.items[i].good == !(errors && k % 7 == 3), $sformatf(
                         "packet %0d CRC verdict wrong", k));
        end
        k++;
      end
      ppr_log::check(k == sent.size(), $sformatf("%0d of %0d packets received", k, sent.size()));
      ppr_log::check(rx.code_errors == 0, "code errors on a clean loop");
    end else begin
      ppr_log::check(rx.locks > 1, "slips did not cause a relock");
      ppr_log::check(sink.good_packets() > packets / 2, $sformatf(
                     "only %0d good packets with slips", sink.good_packets()));
    end
    ppr_log::check(ate.max_idle_gap < ATE_IDLE_BLOCKS, "ATE IDLE rate broken");
  endtask

  // ---------------------------------------------------------------------------
  // Clock offsets
  // ---------------------------------------------------------------------------
  task automatic check_ppm();
    longint unsigned start;
    longint unsigned ref_start;
    real             measured;
    real             expected;
    repeat (10) @(posedge clk);
    start     = cycles;
    ref_start = ref_cycles;
    repeat (200000) @(posedge clk);
    measured = (real'(cycles - start) / real'(ref_cycles - ref_start) - 1.0) * 1.0e6;
    expected = (ctrl.ppm[0] - ctrl.ppm[1]);
    ppr_log::measure("selftest_clock_offset", measured, "ppm");
    ppr_log::check(measured > expected - 10.0 && measured < expected + 10.0, $sformatf(
                   "clock offset %0.1f ppm, expected %0.1f", measured, expected));
  endtask

  initial begin
    ctrl.ppm[0] = 100.0;
    ctrl.ppm[1] = -100.0;
    run_ref     = 1'b1;
    cycles      = 0;
    wire_word   = '0;
    ate_word    = '0;

    check_crc();
    check_codec();
    check_fields();
    check_examples();
    check_chain();

    ate = new();
    lane = new("loop");
    rx = new("loop", 0);
    sink = new();
    rx.sink = sink;
    lane.skew_blocks = 5;
    lane.offset_bits = 17;
    repeat (300) @(posedge clk);
    ppr_log::check(rx.locked, "no block lock on IDLE");
    loopback(120, 1'b0, 1'b0);
    loopback(60, 1'b0, 1'b1);
    lane.skew_blocks = 64;
    lane.offset_bits = 65;
    repeat (300) @(posedge clk);
    loopback(60, 1'b0, 1'b0);
    loopback(80, 1'b1, 1'b0);
    loopback(80, 1'b0, 1'b0, 1'b1);
    check_ppm();

    if (ppr_log::errors == 0 && ppr_log::checks >= MIN_CHECKS) begin
      $display("TEST PASSED selftest: %0d checks", ppr_log::checks);
    end else begin
      $display("TEST FAILED selftest: %0d errors, %0d checks", ppr_log::errors, ppr_log::checks);
      $fatal(1, "selftest failed");
    end
    $finish;
  end

endmodule
