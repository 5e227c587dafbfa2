// =============================================================================
// tb.sv : bridge controller testbench
// =============================================================================
module tb;
  import ppr_pkg::*;

  localparam ppr_cfg_t CFG = CFG_DEFAULT;
  localparam realtime CORE_PERIOD = 2.56;
  localparam realtime TCK_PERIOD = 40.0;

  // ---------------------------------------------------------------------------
  // Clocks and design
  // ---------------------------------------------------------------------------
  logic core_clk = 1'b0;
  logic tck = 1'b0;
  logic core_rst_n;

  always #(CORE_PERIOD / 2.0) core_clk = !core_clk;
  always #(TCK_PERIOD / 2.0) tck = !tck;

  logic                                              job_valid;
  scan_job_t                                         job;
  logic                                              job_ready;
  logic                                              pay_valid;
  colword_t                                          pay;
  logic                                              pay_ready;
  logic                                              wr_valid;
  colword_t                                          wr;
  logic                                              wr_ready;
  logic                                              idle;
  logic                                              tms_reset;
  reg_words_t                                        words;
  reg_words_t                                        pin_words;
  logic       [STATUS_BITS-1:0]                      status;
  logic       [STATUS_BITS-1:0]                      status_snap;
  cmp_snap_t                                         compare_snap;
  logic       [  NUM_CHANS-1:0]                      cmp_fail;
  logic       [ NUM_GROUPS-1:0][FIRST_FAIL_BITS-1:0] cmp_first_fail;
  logic                                              reg_wr_valid;
  reg_wr_t                                           reg_wr;
  regs_t                                             regs;
  logic                                              compare_clear;
  logic                                              reg_apply_req;

  ppr_bridge #(
      .CFG   (CFG),
      .job_t (scan_job_t),
      .beat_t(colword_t)
  ) u_bridge (
      .core_clk    (core_clk),
      .core_rst_n  (core_rst_n),
      .job_valid   (job_valid),
      .job         (job),
      .job_ready   (job_ready),
      .pay_valid   (pay_valid),
      .pay         (pay),
      .pay_ready   (pay_ready),
      .wr_valid    (wr_valid),
      .wr          (wr),
      .wr_ready    (wr_ready),
      .idle        (idle),
      .tms_reset   (tms_reset),
      .words       (words),
      .status      (status_snap),
      .compare     (compare_snap),
      .reg_wr_valid(reg_wr_valid),
      .reg_wr      (reg_wr)
  );

  ppr_regs u_regs (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .tck            (tck),
      .tap_rst_n      (1'b1),
      .trst_n         (1'b1),
      .trst_request   (1'b0),
      .pin_wr_valid   (1'b0),
      .pin_wr         ('0),
      .snap_hold      (1'b0),
      .pin_words      (pin_words),
      .bridge_wr_valid(reg_wr_valid),
      .bridge_wr      (reg_wr),
      .regs           (regs),
      .words          (words),
      .compare_clear  (compare_clear),
      .reg_apply_req  (reg_apply_req),
      .reg_apply_grant(reg_apply_req),
      .status         (status),
      .cmp_fail       (cmp_fail),
      .cmp_first_fail (cmp_first_fail),
      .status_snap    (status_snap),
      .compare_snap   (compare_snap)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference registers
  // ---------------------------------------------------------------------------
  // The data register is a queue of bits, bit 0 at the TDO end. Capture
  // loads the register's current value, and update writes its low bits.
  logic       [IR_BITS-1:0] model_ir;
  bit                       model_dr      [$];
  bit                       model_ir_shift[$];
  reg_words_t               model_words;

  function automatic int length_of(logic [IR_BITS-1:0] code);
    unique case (code)
      IR_IDCODE, IR_SCAN, IR_GROUP, IR_CAPTURE: return 32;
      IR_LINK:    return LINK_BITS;
      IR_STATUS:  return STATUS_BITS;
      IR_COMPARE: return COMPARE_BITS;
      default:    return 1;
    endcase
  endfunction

  function automatic logic [DR_MAX_BITS-1:0] value_of(logic [IR_BITS-1:0] code);
    unique case (code)
      IR_IDCODE:  return DR_MAX_BITS'(CFG.idcode);
      IR_LINK:    return DR_MAX_BITS'(model_words[REG_LINK]);
      IR_SCAN:    return DR_MAX_BITS'(model_words[REG_SCAN]);
      IR_GROUP:   return DR_MAX_BITS'(model_words[REG_GROUP]);
      IR_CAPTURE: return DR_MAX_BITS'(model_words[REG_CAPTURE]);
      IR_STATUS:  return DR_MAX_BITS'(status);
      IR_COMPARE: return {cmp_first_fail, cmp_fail, model_words[REG_COMPARE]};
      default:    return '0;
    endcase
  endfunction

  function automatic int sel_of(logic [IR_BITS-1:0] code);
    unique case (code)
      IR_LINK:    return REG_LINK;
      IR_SCAN:    return REG_SCAN;
      IR_GROUP:   return REG_GROUP;
      IR_CAPTURE: return REG_CAPTURE;
      IR_COMPARE: return REG_COMPARE;
      default:    return -1;
    endcase
  endfunction

  function automatic void model_capture(bit ir_scan);
    if (ir_scan) begin
      model_ir_shift = {1'b1, 1'b0, 1'b0, 1'b0};
    end else begin
      logic [DR_MAX_BITS-1:0] value = value_of(model_ir);
      model_dr.delete();
      for (int index = 0; index < length_of(model_ir); index++) model_dr.push_back(value[index]);
    end
  endfunction

  function automatic bit model_shift(bit ir_scan, bit tdi_bit);
    bit out;
    if (ir_scan) begin
      out = model_ir_shift.pop_front();
      model_ir_shift.push_back(tdi_bit);
    end else begin
      out = model_dr.pop_front();
      model_dr.push_back(tdi_bit);
    end
    return out;
  endfunction

  function automatic void model_update(bit ir_scan);
    if (ir_scan) begin
      for (int index = 0; index < IR_BITS; index++) model_ir[index] = model_ir_shift[index];
    end else if (sel_of(model_ir) >= 0) begin
      logic [REG_WORD_BITS-1:0] value = '0;
      for (int index = 0; index < REG_WORD_BITS && index < model_dr.size(); index++) begin
        value[index] = model_dr[index];
      end
      model_words[sel_of(model_ir)] = value & REG_WRITE_MASK[sel_of(model_ir)];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // SCAN driver
  // ---------------------------------------------------------------------------
  // The payload is laid out as for one channel, rounds of R bits with the
  // slot in the low I bits. The first beat starts at a random column, as the
  // header columns of a record take the columns before it.
  int unsigned ready_percent = 70;

  task automatic run_scan(input bit ir_scan, input bit do_capture, input bit do_update,
                          input int cycles, input bit tdi_bits[$], input logic [1:0] ilv,
                          input int round_bits, output bit tdo_bits[$]);
    int       slot_bits;
    int       round_size;
    int       rounds;
    int       frames;
    bit       stream     [$];
    bit       returned   [$];
    int       first_col;
    int       col;
    int       beats_seen;
    colword_t beat;
    bit       done;
    slot_bits  = 1 << ilv;
    round_size = (round_bits == 0) ? slot_bits : round_bits;
    rounds     = (cycles + slot_bits - 1) / slot_bits;
    frames     = (cycles == 0) ? 0 : (rounds * round_size + 31) / 32;
    for (int index = 0; index < frames * 32; index++) stream.push_back(1'b0);
    for (int shift = 0; shift < cycles; shift++) begin
      stream[(shift/slot_bits)*round_size+shift%slot_bits] = tdi_bits[shift];
    end

    @(negedge core_clk);
    job             = '0;
    job.desc.id     = SCAN_ID_BRIDGE;
    job.desc.icsu   = {ir_scan, do_capture, cycles != 0, do_update};
    job.desc.frames = FRAMES_BITS'(frames);
    job.desc.cycles = cycles;
    job.ilv         = ilv;
    job.round_bits  = ROUND_BITS_W'(round_bits);
    job_valid       = 1'b1;
    do @(posedge core_clk); while (!job_ready);
    @(negedge core_clk);
    job_valid = 1'b0;

    fork
      begin
        first_col = $urandom_range(0, WORD_COLS - 1);
        col       = 0;
        while (col < frames) begin
          beat       = '0;
          beat.first = col == 0;
          for (
              int slot = (col == 0) ? first_col : 0; slot < WORD_COLS && col < frames; slot++
          ) begin
            beat.col_valid[slot] = 1'b1;
            for (int bit_index = 0; bit_index < 32; bit_index++) begin
              beat.data[slot*32+bit_index] = stream[col*32+bit_index];
            end
            col++;
          end
          beat.last = col == frames;
          pay       = beat;
          pay_valid = 1'b1;
          do @(posedge core_clk); while (!pay_ready);
          @(negedge core_clk);
          pay_valid = 1'b0;
          repeat ($urandom_range(0, 2)) @(negedge core_clk);
        end
      end
      begin
        beats_seen = 0;
        done       = frames == 0;
        while (!done) begin
          @(posedge core_clk);
          if (wr_valid && wr_ready) begin
            check(wr.first == (beats_seen == 0), "first flag of a SCANR beat");
            beats_seen++;
            for (int slot = 0; slot < WORD_COLS; slot++) begin
              if (wr.col_valid[slot]) begin
                for (int bit_index = 0; bit_index < 32; bit_index++)
                returned.push_back(wr.data[slot*32+bit_index]);
              end
            end
            if (wr.last) done = 1'b1;
          end
        end
      end
    join
    wait (idle);

    check(returned.size() == frames * 32, $sformatf(
          "SCANR payload %0d bits, expected %0d", returned.size(), frames * 32));
    tdo_bits.delete();
    for (int shift = 0; shift < cycles; shift++) begin
      tdo_bits.push_back(returned[(shift/slot_bits)*round_size+shift%slot_bits]);
      returned[(shift/slot_bits)*round_size+shift%slot_bits] = 1'b0;
    end
    for (int index = 0; index < returned.size(); index++) begin
      if (returned[index]) begin
        check(1'b0, $sformatf("padding bit %0d of the SCANR payload is set", index));
        break;
      end
    end
  endtask

  always @(negedge core_clk) wr_ready = ($urandom_range(0, 99) < ready_percent);

  // A whole scan through the model: capture, shift, update
  task automatic model_scan(input bit ir_scan, input bit do_capture, input bit do_update,
                            input bit tdi_bits[$], output bit expected[$]);
    expected.delete();
    if (do_capture) model_capture(ir_scan);
    foreach (tdi_bits[index]) expected.push_back(model_shift(ir_scan, tdi_bits[index]));
    if (do_update) model_update(ir_scan);
  endtask

  task automatic compare_bits(input bit got[$], input bit expected[$], input string what);
    bit same = got.size() == expected.size();
    foreach (expected[index]) if (same && got[index] != expected[index]) same = 1'b0;
    check(same, $sformatf("%s: TDO differs from the model", what));
  endtask

  task automatic scan(input bit ir_scan, input bit do_capture, input bit do_update,
                      input bit tdi_bits[$], input string what);
    bit got[$];
    bit expected[$];
    logic [1:0] ilv;
    int round_bits;
    ilv        = 2'($urandom_range(0, 3));
    round_bits = ($urandom_range(0, 1) == 0) ? 0 : (1 << ilv) + $urandom_range(0, 40);
    // Keep the payload within FRAMES of 1,024
    if ((tdi_bits.size() + (1 << ilv) - 1) / (1 << ilv) * (round_bits == 0 ? (1 << ilv) : round_bits)
        > MAX_PAYLOAD_FRAMES * COL_BITS) begin
      round_bits = 0;
    end
    run_scan(ir_scan, do_capture, do_update, tdi_bits.size(), tdi_bits, ilv, round_bits, got);
    model_scan(ir_scan, do_capture, do_update, tdi_bits, expected);
    compare_bits(got, expected, what);
  endtask

  function automatic void bits_of(logic [DR_MAX_BITS-1:0] value, int width, output bit bits[$]);
    bits.delete();
    for (int index = 0; index < width; index++) bits.push_back(value[index]);
  endfunction

  task automatic select(logic [IR_BITS-1:0] code);
    bit bits[$];
    bits_of(DR_MAX_BITS'(code), IR_BITS, bits);
    scan(1'b1, 1'b1, 1'b1, bits, $sformatf("IR scan of %h", code));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    bit bits[$];
    bit first_part[$];
    bit second_part[$];
    logic [DR_MAX_BITS-1:0] value;
    logic [IR_BITS-1:0] writable_codes[5];
    logic [IR_BITS-1:0] bypass_codes[4];
    writable_codes = '{IR_LINK, IR_SCAN, IR_GROUP, IR_CAPTURE, IR_COMPARE};
    bypass_codes   = '{4'h0, 4'h8, 4'hC, 4'hF};

    core_rst_n     = 1'b0;
    job_valid      = 1'b0;
    job            = '0;
    pay_valid      = 1'b0;
    pay            = '0;
    tms_reset      = 1'b0;
    status         = {$urandom(), $urandom()};
    cmp_fail       = '0;
    cmp_first_fail = '1;
    for (int chan = 0; chan < NUM_CHANS; chan++) cmp_fail[chan] = 1'($urandom());
    for (int group = 0; group < NUM_GROUPS; group++) cmp_first_fail[group] = $urandom();
    model_ir    = IR_IDCODE;
    model_words = REG_WORDS_RESET;
    #30;
    core_rst_n = 1'b1;
    repeat (40) @(posedge core_clk);

    // IDCODE after reset, with a DR scan alone
    bits_of('0, 32, bits);
    scan(1'b0, 1'b1, 1'b1, bits, "IDCODE after reset");

    // Every writable register written and read back, whole and in two parts
    for (int round = 0; round < 4; round++) begin
      foreach (writable_codes[index]) begin
        logic [IR_BITS-1:0] code;
        code = writable_codes[index];
        select(code);
        value = {$urandom(), $urandom()};
        value[DR_MAX_BITS-1:64] = value_of(code) >> 64;
        bits_of(value, length_of(code), bits);
        if (round % 2 == 0) begin
          scan(1'b0, 1'b1, 1'b1, bits, $sformatf("write of %h", code));
        end else begin
          // Capture and shift the first part, park in Pause, then finish
          first_part  = bits[0:bits.size()/3];
          second_part = bits[bits.size()/3+1:$];
          scan(1'b0, 1'b1, 1'b0, first_part, $sformatf("first part of %h", code));
          check(u_bridge.state == TAP_PAUSE_DR, "parked in Pause-DR");
          scan(1'b0, 1'b0, 1'b1, second_part, $sformatf("second part of %h", code));
        end
        repeat (2) @(posedge core_clk);
        check(words == model_words, $sformatf("core registers after the write of %h", code));
        bits_of(value, length_of(code), bits);
        scan(1'b0, 1'b1, 1'b1, bits, $sformatf("read back of %h", code));
      end
    end

    // STATUS and COMPARE snapshots
    select(IR_STATUS);
    bits_of('0, STATUS_BITS, bits);
    scan(1'b0, 1'b1, 1'b1, bits, "STATUS");
    select(IR_COMPARE);
    bits_of(DR_MAX_BITS'(model_words[REG_COMPARE]), COMPARE_BITS, bits);
    scan(1'b0, 1'b1, 1'b1, bits, "COMPARE");

    // BYPASS for unlisted codes
    foreach (bypass_codes[index]) begin
      select(bypass_codes[index]);
      bits_of({$urandom(), $urandom()}, 40, bits);
      scan(1'b0, 1'b1, 1'b1, bits, "BYPASS");
    end

    // Capture and update alone, then RESET of type TMS
    select(IR_SCAN);
    bits.delete();
    scan(1'b0, 1'b1, 1'b1, bits, "capture and update without shift");
    check(u_bridge.state == TAP_IDLE, "back in Run-Test/Idle");
    @(negedge core_clk);
    tms_reset = 1'b1;
    @(negedge core_clk);
    tms_reset = 1'b0;
    model_ir  = IR_IDCODE;
    check(u_bridge.state == TAP_RESET, "RESET of type TMS reaches Test-Logic-Reset");
    bits_of('0, 32, bits);
    scan(1'b0, 1'b1, 1'b1, bits, "IDCODE after RESET of type TMS");

    repeat (20) @(posedge core_clk);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 100) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "watchdog");
  end

endmodule
