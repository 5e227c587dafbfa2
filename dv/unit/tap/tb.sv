// =============================================================================
// tb.sv : pin TAP, register file and status testbench
// =============================================================================
module tb;
  import ppr_pkg::*;

  localparam ppr_cfg_t CFG = CFG_DEFAULT;
  localparam realtime CORE_PERIOD = 2.56;
  localparam int unsigned SNAP_PERIOD = 16;

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  // TCK runs between 50 MHz and 10 MHz, drawn per seed. The core clock can be
  // stopped to show that IDCODE and BYPASS do not need it, and TCK stops low
  // as a host stops it in Run-Test/Idle.
  logic    core_clk;
  logic    core_run;
  logic    core_rst_n;
  logic    tck;
  logic    tck_run;
  realtime tck_period;

  initial begin
    core_clk = 1'b0;
    core_run = 1'b1;
    forever begin
      #(CORE_PERIOD / 2.0);
      if (core_run) core_clk = !core_clk;
    end
  end

  initial begin
    tck_period = 2.0 * $urandom_range(10, 50);
    $display("tck period %0.1f ns", tck_period);
    tck     = 1'b0;
    tck_run = 1'b1;
    #3.1;
    forever begin
      #(tck_period / 2.0);
      if (tck_run || tck) tck = !tck;
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                                               trst_n;
  logic                                               tms;
  logic                                               tdi;
  logic                                               tdo;
  logic                                               tdo_en;
  logic                                               tap_reset_valid;
  logic                                               tap_reset_trst;
  logic                                               tap_rst_n;
  logic                                               snap_hold;
  logic                                               pin_wr_valid;
  reg_wr_t                                            pin_wr;
  reg_words_t                                         pin_words;
  logic                                               bridge_wr_valid;
  reg_wr_t                                            bridge_wr;
  regs_t                                              regs;
  reg_words_t                                         words;
  logic                                               compare_clear;
  logic                                               reg_apply_req;
  logic                                               reg_apply_grant;
  status_evt_t                                        evt;
  logic        [STATUS_BITS-1:0]                      status;
  logic        [STATUS_BITS-1:0]                      status_counted;
  logic        [STATUS_BITS-1:0]                      status_source;
  logic                                               status_driven;
  logic        [STATUS_BITS-1:0]                      status_snap;
  cmp_snap_t                                          compare_snap;
  logic        [  NUM_CHANS-1:0]                      cmp_fail;
  logic        [ NUM_GROUPS-1:0][FIRST_FAIL_BITS-1:0] cmp_first_fail;

  ppr_tap #(
      .CFG(CFG)
  ) u_tap (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .tap_reset_valid(tap_reset_valid),
      .tap_reset_trst (tap_reset_trst),
      .tck            (tck),
      .trst_n         (trst_n),
      .tms            (tms),
      .tdi            (tdi),
      .tdo            (tdo),
      .tdo_en         (tdo_en),
      .words          (pin_words),
      .status         (status_snap),
      .compare        (compare_snap),
      .tap_rst_n      (tap_rst_n),
      .snap_hold      (snap_hold),
      .wr_valid       (pin_wr_valid),
      .wr             (pin_wr)
  );

  ppr_regs u_regs (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .tck            (tck),
      .tap_rst_n      (tap_rst_n),
      .trst_n         (trst_n),
      .trst_request   (tap_reset_valid && tap_reset_trst),
      .pin_wr_valid   (pin_wr_valid),
      .pin_wr         (pin_wr),
      .snap_hold      (snap_hold),
      .pin_words      (pin_words),
      .bridge_wr_valid(bridge_wr_valid),
      .bridge_wr      (bridge_wr),
      .regs           (regs),
      .words          (words),
      .compare_clear  (compare_clear),
      .reg_apply_req  (reg_apply_req),
      .reg_apply_grant(reg_apply_grant),
      .status         (status),
      .cmp_fail       (cmp_fail),
      .cmp_first_fail (cmp_first_fail),
      .status_snap    (status_snap),
      .compare_snap   (compare_snap)
  );

  ppr_status u_status (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .lanes     (regs.lanes),
      .evt       (evt),
      .status    (status_counted)
  );

  // The bench can drive the STATUS source of the register file itself
  assign status = status_driven ? status_source : status_counted;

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
  // Reference controller
  // ---------------------------------------------------------------------------
  // The transition table of IEEE 1149.1, state and TMS to next state, written
  // by name and independent of the design's encoding.
  typedef enum int {
    M_RESET,
    M_IDLE,
    M_SEL_DR,
    M_CAP_DR,
    M_SH_DR,
    M_EX1_DR,
    M_PAU_DR,
    M_EX2_DR,
    M_UPD_DR,
    M_SEL_IR,
    M_CAP_IR,
    M_SH_IR,
    M_EX1_IR,
    M_PAU_IR,
    M_EX2_IR,
    M_UPD_IR
  } model_state_e;

  model_state_e table_next  [16][2];
  model_state_e model_state;
  bit           covered     [16][2];

  initial begin
    table_next[M_RESET]  = '{M_IDLE, M_RESET};
    table_next[M_IDLE]   = '{M_IDLE, M_SEL_DR};
    table_next[M_SEL_DR] = '{M_CAP_DR, M_SEL_IR};
    table_next[M_CAP_DR] = '{M_SH_DR, M_EX1_DR};
    table_next[M_SH_DR]  = '{M_SH_DR, M_EX1_DR};
    table_next[M_EX1_DR] = '{M_PAU_DR, M_UPD_DR};
    table_next[M_PAU_DR] = '{M_PAU_DR, M_EX2_DR};
    table_next[M_EX2_DR] = '{M_SH_DR, M_UPD_DR};
    table_next[M_UPD_DR] = '{M_IDLE, M_SEL_DR};
    table_next[M_SEL_IR] = '{M_CAP_IR, M_RESET};
    table_next[M_CAP_IR] = '{M_SH_IR, M_EX1_IR};
    table_next[M_SH_IR]  = '{M_SH_IR, M_EX1_IR};
    table_next[M_EX1_IR] = '{M_PAU_IR, M_UPD_IR};
    table_next[M_PAU_IR] = '{M_PAU_IR, M_EX2_IR};
    table_next[M_EX2_IR] = '{M_SH_IR, M_UPD_IR};
    table_next[M_UPD_IR] = '{M_IDLE, M_SEL_DR};
  end

  function automatic tap_state_e design_code(model_state_e state);
    unique case (state)
      M_RESET:  return TAP_RESET;
      M_IDLE:   return TAP_IDLE;
      M_SEL_DR: return TAP_SELECT_DR;
      M_CAP_DR: return TAP_CAPTURE_DR;
      M_SH_DR:  return TAP_SHIFT_DR;
      M_EX1_DR: return TAP_EXIT1_DR;
      M_PAU_DR: return TAP_PAUSE_DR;
      M_EX2_DR: return TAP_EXIT2_DR;
      M_UPD_DR: return TAP_UPDATE_DR;
      M_SEL_IR: return TAP_SELECT_IR;
      M_CAP_IR: return TAP_CAPTURE_IR;
      M_SH_IR:  return TAP_SHIFT_IR;
      M_EX1_IR: return TAP_EXIT1_IR;
      M_PAU_IR: return TAP_PAUSE_IR;
      M_EX2_IR: return TAP_EXIT2_IR;
      default:  return TAP_UPDATE_IR;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Pin driver
  // ---------------------------------------------------------------------------
  // TMS and TDI change on the falling edge, TDO is sampled on the rising edge
  // and the reference controller steps with it.
  bit      model_shifting;
  realtime last_capture_time;

  task automatic clock_tap(input bit tms_value, input bit tdi_value, output bit tdo_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
    tdo_value = tdo;
    check(tdo_en === (model_state inside {M_SH_DR, M_SH_IR}), $sformatf(
          "tdo_en %b in %s", tdo_en, model_state.name()));
    if (model_state == M_CAP_DR) last_capture_time = $realtime;
    covered[model_state][tms_value] = 1'b1;
    model_state = table_next[model_state][tms_value];
    #0.01;
    check(u_tap.state == design_code(model_state), $sformatf(
          "state %s, expected %s", u_tap.state.name(), model_state.name()));
  endtask

  task automatic tms_walk(input bit tms_value);
    bit ignored;
    clock_tap(tms_value, 1'b0, ignored);
  endtask

  task automatic reset_by_tms();
    repeat (5) tms_walk(1'b1);
    tms_walk(1'b0);
  endtask

  // From Run-Test/Idle or Update back to Run-Test/Idle
  task automatic shift_ir(input logic [IR_BITS-1:0] code, output logic [IR_BITS-1:0] captured);
    bit out;
    tms_walk(1'b1);
    tms_walk(1'b1);
    tms_walk(1'b0);
    tms_walk(1'b0);
    for (int bit_index = 0; bit_index < IR_BITS; bit_index++) begin
      clock_tap(bit_index == IR_BITS - 1, code[bit_index], out);
      captured[bit_index] = out;
    end
    tms_walk(1'b1);
    tms_walk(1'b0);
  endtask

  task automatic shift_dr(input int width, input logic [DR_MAX_BITS-1:0] value,
                          output logic [DR_MAX_BITS-1:0] captured);
    bit out;
    captured = '0;
    tms_walk(1'b1);
    tms_walk(1'b0);
    tms_walk(1'b0);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      clock_tap(bit_index == width - 1, value[bit_index], out);
      captured[bit_index] = out;
    end
    tms_walk(1'b1);
    tms_walk(1'b0);
  endtask

  task automatic select(input logic [IR_BITS-1:0] code);
    logic [IR_BITS-1:0] captured;
    shift_ir(code, captured);
    check(captured == IR_CAPTURE_VALUE, $sformatf("IR captured %b", captured));
  endtask

  // A read writes back what it shifts in, so it shifts in the value to keep
  task automatic access (input logic [IR_BITS-1:0] code, input int width,
                         input logic [DR_MAX_BITS-1:0] value,
                         output logic [DR_MAX_BITS-1:0] captured);
    select(code);
    shift_dr(width, value, captured);
  endtask

  // ---------------------------------------------------------------------------
  // TDO timing
  // ---------------------------------------------------------------------------
  always @(tdo or tdo_en) begin
    if ($realtime > 0 && tap_rst_n === 1'b1) begin
      check(tck === 1'b0, "tdo or tdo_en changed while tck is high");
    end
  end

  // ---------------------------------------------------------------------------
  // Register model and grants
  // ---------------------------------------------------------------------------
  // Grants come after a random wait while a write is pending. The model
  // follows every write the design should apply.
  int unsigned grant_wait_max = 20;

  initial begin
    reg_apply_grant = 1'b0;
    forever begin
      @(posedge core_clk);
      #0.1;
      reg_apply_grant = 1'b0;
      if (reg_apply_req === 1'b1 && core_rst_n) begin
        repeat ($urandom_range(0, grant_wait_max)) @(posedge core_clk);
        #0.1;
        if (reg_apply_req === 1'b1) reg_apply_grant = 1'b1;
      end
    end
  end

  int unsigned clears_seen = 0;

  always @(posedge core_clk) begin
    if (compare_clear === 1'b1) clears_seen++;
  end

  function automatic logic [REG_WORD_BITS-1:0] masked(reg_sel_e sel,
                                                      logic [REG_WORD_BITS-1:0] value);
    return value & REG_WRITE_MASK[sel];
  endfunction

  function automatic int width_of(reg_sel_e sel);
    unique case (sel)
      REG_LINK:    return LINK_BITS;
      REG_COMPARE: return COMPARE_BITS;
      default:     return REG_WORD_BITS;
    endcase
  endfunction

  function automatic logic [IR_BITS-1:0] code_of(reg_sel_e sel);
    unique case (sel)
      REG_LINK:    return IR_LINK;
      REG_SCAN:    return IR_SCAN;
      REG_GROUP:   return IR_GROUP;
      REG_CAPTURE: return IR_CAPTURE;
      default:     return IR_COMPARE;
    endcase
  endfunction

  function automatic bit pin_queue_empty();
    return u_regs.pin_dirty_q == '0 && u_regs.u_pin_queue.wr_ptr_q == u_regs.u_pin_queue.rd_ptr_q
        && !reg_apply_req;
  endfunction

  task automatic wait_applied(reg_sel_e sel, logic [REG_WORD_BITS-1:0] value);
    int unsigned cycles = 0;
    while (words[sel] !== value && cycles < 2000) begin
      @(posedge core_clk);
      cycles++;
    end
    check(words[sel] === value, $sformatf(
          "core %s is %h, expected %h", sel.name(), words[sel], value));
  endtask

  // ---------------------------------------------------------------------------
  // Status events
  // ---------------------------------------------------------------------------
  // Event times are kept per counter so that a read can be checked against
  // the bounds of the snapshot age.
  bit          events_on = 1'b0;
  int unsigned crc_total = 0;
  realtime     crc_times        [$];
  int unsigned code_total = 0;

  initial begin
    evt = '0;
    forever begin
      @(posedge core_clk);
      #0.2;
      evt.crc_err  = 1'b0;
      evt.code_err = '0;
      evt.overflow = 1'b0;
      if (events_on && $urandom_range(0, 7) == 0) begin
        evt.crc_err = 1'b1;
        crc_total++;
        crc_times.push_back($realtime);
      end
    end
  end

  function automatic int unsigned crc_before(realtime limit);
    int unsigned count = 0;
    foreach (crc_times[index]) begin
      if (crc_times[index] + CORE_PERIOD <= limit) count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_transitions();
    bit all_covered;
    reset_by_tms();
    repeat (2000) tms_walk($urandom_range(0, 2) == 0);
    all_covered = 1'b1;
    for (int state = 0; state < 16; state++) begin
      for (int value = 0; value < 2; value++) begin
        if (!covered[state][value]) begin
          all_covered = 1'b0;
          $display("not covered: %s with TMS %0d", model_state_e'(state), value);
        end
      end
    end
    check(all_covered, "every transition of the controller taken");
    reset_by_tms();
  endtask

  task automatic test_idcode_after_trst();
    logic [DR_MAX_BITS-1:0] captured;
    bit                     out;
    // Leave the controller somewhere else first
    tms_walk(1'b1);
    tms_walk(1'b0);
    tms_walk(1'b0);
    @(negedge tck);
    #(tck_period / 8.0);
    trst_n = 1'b0;
    #(tck_period / 4.0);
    check(u_tap.state == TAP_RESET, "controller in Test-Logic-Reset during trst_n");
    #(tck_period / 8.0);
    trst_n      = 1'b1;
    model_state = M_RESET;
    // TMS 0, 1, 0, 0 reaches Shift-DR with IDCODE selected
    tms_walk(1'b0);
    tms_walk(1'b1);
    tms_walk(1'b0);
    tms_walk(1'b0);
    captured = '0;
    for (int bit_index = 0; bit_index < IDCODE_BITS; bit_index++) begin
      clock_tap(bit_index == IDCODE_BITS - 1, 1'b0, out);
      captured[bit_index] = out;
    end
    tms_walk(1'b1);
    tms_walk(1'b0);
    check(captured[IDCODE_BITS-1:0] == CFG.idcode, $sformatf(
          "IDCODE after trst_n %h, expected %h", captured[IDCODE_BITS-1:0], CFG.idcode));
  endtask

  task automatic test_idcode_and_bypass();
    logic [DR_MAX_BITS-1:0] captured;
    logic [DR_MAX_BITS-1:0] pattern;
    logic [    IR_BITS-1:0] code;
    reset_by_tms();
    shift_dr(IDCODE_BITS, '0, captured);
    check(captured[IDCODE_BITS-1:0] == CFG.idcode, $sformatf("IDCODE %h", captured[IDCODE_BITS-1:0]
          ));
    access (IR_IDCODE, IDCODE_BITS, '0, captured);
    check(captured[IDCODE_BITS-1:0] == CFG.idcode, $sformatf(
          "IDCODE by IR %h", captured[IDCODE_BITS-1:0]));
    for (int value = 0; value < 16; value++) begin
      code = IR_BITS'(value);
      if (code inside {IR_IDCODE, IR_LINK, IR_SCAN, IR_GROUP, IR_CAPTURE, IR_STATUS, IR_COMPARE})
        continue;
      // A one-bit register delays the pattern by one and captures 0 first
      pattern = DR_MAX_BITS'({$urandom(), $urandom()});
      select(code);
      shift_dr(24, pattern, captured);
      check(captured[23:0] == {pattern[22:0], 1'b0}, $sformatf(
            "BYPASS for code %h: %h from %h", code, captured[23:0], pattern[23:0]));
    end
  endtask

  task automatic test_pin_registers();
    logic        [DR_MAX_BITS-1:0] captured;
    logic        [DR_MAX_BITS-1:0] value;
    reg_words_t                    expected;
    reg_sel_e                      sel;
    int unsigned                   clears_before;
    expected = words;
    for (int round = 0; round < 3; round++) begin
      for (int index = 0; index < NUM_WREGS; index++) begin
        sel           = reg_sel_e'(index);
        value         = {$urandom(), $urandom()};
        clears_before = clears_seen;
        access (code_of(sel), width_of(sel), value, captured);
        check(captured[REG_WORD_BITS-1:0] == (expected[sel] & ((64'(1) << width_of(sel)) - 1)),
              $sformatf(
              "%s read %h before write, expected %h",
              sel.name(),
              captured[REG_WORD_BITS-1:0],
              expected[sel]
              ));
        expected[sel] = masked(sel, value[REG_WORD_BITS-1:0]);
        // A pin read right after the write returns the new value
        access (code_of(sel), width_of(sel), DR_MAX_BITS'(expected[sel]), captured);
        check(captured[REG_WORD_BITS-1:0] == (expected[sel] & ((64'(1) << width_of(sel)) - 1)),
              $sformatf(
              "%s read %h after write, expected %h",
              sel.name(),
              captured[REG_WORD_BITS-1:0],
              expected[sel]
              ));
        wait_applied(sel, expected[sel]);
        if (sel == REG_COMPARE) begin
          for (int cycle = 0; cycle < 2000 && clears_seen < clears_before + 2; cycle++) begin
            @(posedge core_clk);
          end
          check(clears_seen == clears_before + 2, "each write of MODE pulses compare_clear once");
        end
      end
    end
    check(regs == regs_of(expected), "settings follow the register words");
  endtask

  // Pin write applied in the same cycle as a bridge write of the same register
  task automatic test_same_cycle();
    logic [  DR_MAX_BITS-1:0] captured;
    logic [REG_WORD_BITS-1:0] pin_value;
    logic [REG_WORD_BITS-1:0] bridge_value;
    for (int index = 0; index < NUM_WREGS; index++) begin
      reg_sel_e sel = reg_sel_e'(index);
      pin_value    = masked(sel, $urandom());
      bridge_value = masked(sel, $urandom());
      grant_wait_max = 0;
      // Let earlier pin writes apply, then hold grants until the bridge write
      // is lined up
      while (!pin_queue_empty()) @(posedge core_clk);
      force reg_apply_grant = 1'b0;
      access (code_of(sel), width_of(sel), DR_MAX_BITS'(pin_value), captured);
      wait (reg_apply_req === 1'b1);
      @(negedge core_clk);
      check(u_regs.pin_in.sel == sel, "the pin write waits for its grant");
      release reg_apply_grant;
      force reg_apply_grant = 1'b1;
      bridge_wr_valid = 1'b1;
      bridge_wr       = '{sel: sel, value: bridge_value};
      @(negedge core_clk);
      release reg_apply_grant;
      reg_apply_grant = 1'b0;
      bridge_wr_valid = 1'b0;
      check(words[sel] == bridge_value, $sformatf(
            "%s after pin and bridge in one cycle %h, expected bridge %h",
            sel.name(),
            words[sel],
            bridge_value
            ));
      // The copy-back brings the bridge value to the mirror
      repeat (10) @(posedge tck);
      access (code_of(sel), width_of(sel), DR_MAX_BITS'(bridge_value), captured);
      check(captured[REG_WORD_BITS-1:0] == (bridge_value & ((64'(1) << width_of(sel)) - 1)),
            $sformatf(
            "%s pin read %h, expected bridge %h",
            sel.name(),
            captured[REG_WORD_BITS-1:0],
            bridge_value
            ));
    end
    grant_wait_max = 20;
  endtask

  task automatic bridge_write(reg_sel_e sel, logic [REG_WORD_BITS-1:0] value);
    @(negedge core_clk);
    bridge_wr_valid = 1'b1;
    bridge_wr       = '{sel: sel, value: value};
    @(negedge core_clk);
    bridge_wr_valid = 1'b0;
  endtask

  task automatic stop_tck();
    @(negedge tck);
    tck_run = 1'b0;
  endtask

  // Bridge writes made while TCK is stopped, read by the earliest DR scan
  // after TCK restarts that may see them. Round 0 has one write and round 1
  // two. In round 2 TCK runs only the three edges that copy the first write
  // before the second is made.
  task automatic test_copy_tck_stopped();
    logic [  DR_MAX_BITS-1:0] captured;
    logic [REG_WORD_BITS-1:0] first;
    logic [REG_WORD_BITS-1:0] last;
    for (int round = 0; round < 3; round++) begin
      first = $urandom();
      last  = round == 0 ? first : ~first;
      select(IR_GROUP);
      repeat (12) @(posedge tck);
      stop_tck();
      repeat (40) @(posedge core_clk);
      bridge_write(REG_GROUP, first);
      if (round == 2) begin
        repeat (40) @(posedge core_clk);
        tck_run = 1'b1;
        repeat (3) @(posedge tck);
        stop_tck();
        check(pin_words[REG_GROUP] == first, $sformatf(
              "GROUP mirror %h on the third TCK edge, expected %h", pin_words[REG_GROUP], first));
      end
      if (round > 0) begin
        repeat (40) @(posedge core_clk);
        bridge_write(REG_GROUP, last);
      end
      repeat (40) @(posedge core_clk);

      // The first edge passes in Run-Test/Idle before the driver's first cycle
      tck_run = 1'b1;
      if (round == 1) repeat (3) tms_walk(1'b0);
      shift_dr(REG_WORD_BITS, DR_MAX_BITS'(last), captured);
      check(captured[REG_WORD_BITS-1:0] == last, $sformatf(
            "round %0d: GROUP pin read %h after TCK restart, expected %h",
            round,
            captured[REG_WORD_BITS-1:0],
            last
            ));
      wait_applied(REG_GROUP, last);
    end
  endtask

  // Four pin writes wait for the core while it holds its grants, and a fifth
  // finds the queue full. With TCK stopped the core takes the four, and the
  // fifth reaches it only when TCK runs again.
  task automatic test_pin_queue_tck_stopped();
    logic       [  DR_MAX_BITS-1:0] captured;
    logic       [REG_WORD_BITS-1:0] value;
    logic       [REG_WORD_BITS-1:0] held;
    reg_words_t                     expected;
    reg_sel_e                       order    [5];
    order = '{REG_SCAN, REG_GROUP, REG_CAPTURE, REG_COMPARE, REG_SCAN};
    while (!pin_queue_empty()) @(posedge core_clk);
    expected = words;
    force reg_apply_grant = 1'b0;
    foreach (order[index]) begin
      value = masked(order[index], $urandom());
      access (code_of(order[index]), width_of(order[index]), DR_MAX_BITS'(value), captured);
      if (index < 4) expected[order[index]] = value;
      else held = value;
    end
    stop_tck();
    release reg_apply_grant;
    repeat (300) @(posedge core_clk);
    for (int index = 0; index < NUM_WREGS; index++) begin
      reg_sel_e sel = reg_sel_e'(index);
      check(words[sel] == expected[sel], $sformatf(
            "%s is %h with TCK stopped, expected %h", sel.name(), words[sel], expected[sel]));
    end

    tck_run = 1'b1;
    expected[REG_SCAN] = held;
    wait_applied(REG_SCAN, held);
    repeat (10) @(posedge tck);
    for (int index = 0; index < NUM_WREGS; index++) begin
      reg_sel_e sel = reg_sel_e'(index);
      access (code_of(sel), width_of(sel), DR_MAX_BITS'(expected[sel]), captured);
      check(captured[REG_WORD_BITS-1:0] == (expected[sel] & ((64'(1) << width_of(sel)) - 1)),
            $sformatf(
            "%s pin read %h after the queued writes, expected %h",
            sel.name(),
            captured[REG_WORD_BITS-1:0],
            expected[sel]
            ));
    end
  endtask

  // A bridge write applied while trst_n holds the mirror in reset, after the
  // core has applied the TAP reset, reaches the mirror once trst_n rises
  task automatic test_mirror_reset();
    logic [  DR_MAX_BITS-1:0] captured;
    logic [REG_WORD_BITS-1:0] value;
    value = $urandom() | 32'h1;
    @(negedge tck);
    trst_n      = 1'b0;
    model_state = M_RESET;
    wait (u_regs.tap_reset_pending_q);
    wait (!u_regs.tap_reset_pending_q);
    bridge_write(REG_GROUP, value);
    repeat (20) @(posedge tck);
    @(negedge tck);
    trst_n = 1'b1;
    tms_walk(1'b0);
    access (IR_GROUP, REG_WORD_BITS, DR_MAX_BITS'(value), captured);
    check(captured[REG_WORD_BITS-1:0] == value, $sformatf(
          "GROUP pin read %h after trst_n, expected the bridge value %h",
          captured[REG_WORD_BITS-1:0],
          value
          ));
  endtask

  // A bridge write made after a core reset, all with TCK stopped, reaches the
  // mirror within six TCK edges of the restart
  task automatic test_core_reset_tck_stopped();
    logic [  DR_MAX_BITS-1:0] captured;
    logic [REG_WORD_BITS-1:0] value;
    value = $urandom() | 32'h1;
    select(IR_GROUP);
    stop_tck();
    core_rst_n = 1'b0;
    #40;
    core_rst_n = 1'b1;
    repeat (40) @(posedge core_clk);
    bridge_write(REG_GROUP, value);
    repeat (40) @(posedge core_clk);
    tck_run = 1'b1;
    repeat (3) tms_walk(1'b0);
    shift_dr(REG_WORD_BITS, DR_MAX_BITS'(value), captured);
    check(captured[REG_WORD_BITS-1:0] == value, $sformatf(
          "GROUP pin read %h after a core reset, expected the bridge value %h",
          captured[REG_WORD_BITS-1:0],
          value
          ));
  endtask

  task automatic test_core_stopped();
    logic [DR_MAX_BITS-1:0] captured;
    logic [DR_MAX_BITS-1:0] pattern;
    @(negedge core_clk);
    core_run = 1'b0;
    access (IR_IDCODE, IDCODE_BITS, '0, captured);
    check(captured[IDCODE_BITS-1:0] == CFG.idcode, "IDCODE with core_clk stopped");
    pattern = DR_MAX_BITS'($urandom());
    access (IR_BYPASS, 16, pattern, captured);
    check(captured[15:0] == {pattern[14:0], 1'b0}, "BYPASS with core_clk stopped");
    reset_by_tms();
    core_run = 1'b1;
  endtask

  task automatic test_status();
    logic        [DR_MAX_BITS-1:0] captured;
    int unsigned                   low;
    int unsigned                   high;
    int unsigned                   seen;
    realtime                       bound;
    bound = SNAP_PERIOD * CORE_PERIOD + 3 * tck_period;
    // Counts against the snapshot age while events run
    events_on = 1'b1;
    for (int read = 0; read < 12; read++) begin
      access (IR_STATUS, STATUS_BITS, '0, captured);
      seen = captured[15:8];
      low  = crc_before(last_capture_time - bound);
      high = crc_before(last_capture_time + CORE_PERIOD);
      if (low > 255) low = 255;
      if (high > 255) high = 255;
      check(seen >= low && seen <= high, $sformatf(
            "CRC_ERRORS %0d, expected %0d to %0d", seen, low, high));
    end
    // Saturation at 255
    wait (crc_total >= 300);
    events_on = 1'b0;
    repeat (40) @(posedge core_clk);
    access (IR_STATUS, STATUS_BITS, '0, captured);
    check(captured[15:8] == 8'd255, $sformatf("CRC_ERRORS saturates, read %0d", captured[15:8]));
    check(captured[7:0] == 8'd0 && captured[63:16] == '0, $sformatf(
          "other STATUS fields %h", captured));
  endtask

  task automatic test_status_fields();
    logic [DR_MAX_BITS-1:0] captured;
    // Code errors of lanes that are not active are not counted
    @(negedge core_clk);
    evt.locked     = 4'b0101;
    evt.aligned    = 1'b1;
    evt.error_hold = 1'b1;
    evt.xoff       = 1'b1;
    for (int pulse = 0; pulse < 5; pulse++) begin
      @(negedge core_clk);
      evt.code_err   = 4'b1111;
      evt.discard    = 1'b1;
      evt.align_loss = pulse < 2;
      evt.format_err = pulse < 3;
      evt.capture_timeout = pulse == 1;
      evt.timeout_tile    = 5'd17;
    end
    @(negedge core_clk);
    evt.code_err        = '0;
    evt.discard         = 1'b0;
    evt.align_loss      = 1'b0;
    evt.format_err      = 1'b0;
    evt.capture_timeout = 1'b0;
    repeat (40) @(posedge core_clk);
    access (IR_STATUS, STATUS_BITS, '0, captured);
    // LINK was left at its last pin value, which sets the active lanes
    check(captured[7:0] == 8'(5 * (regs.lanes == LANES_X4 ? 4 : regs.lanes == LANES_X2 ? 2 : 1)),
          $sformatf("CODE_ERRORS %0d with lanes %s", captured[7:0], regs.lanes.name()));
    check(captured[23:16] == 8'd3, $sformatf("FORMAT_ERRORS %0d", captured[23:16]));
    check(captured[31:24] == 8'd5, $sformatf("DISCARDS %0d", captured[31:24]));
    check(captured[39:32] == 8'd2, $sformatf("ALIGN_LOSSES %0d", captured[39:32]));
    check(captured[47:40] == 8'd0, $sformatf("OVERFLOWS %0d", captured[47:40]));
    check(captured[51:48] == 4'b1111, $sformatf("flags %b", captured[51:48]));
    check(captured[56:52] == 5'd17, $sformatf("TIMEOUT_TILE %0d", captured[56:52]));
    check(captured[60:57] == 4'b0101, $sformatf("LOCKED %b", captured[60:57]));
    check(captured[63:61] == 3'b000, "STATUS reserved bits");
  endtask

  task automatic test_compare_fields();
    logic [  DR_MAX_BITS-1:0] captured;
    logic [REG_WORD_BITS-1:0] mode;
    for (int chan = 0; chan < NUM_CHANS; chan++) cmp_fail[chan] = 1'($urandom());
    for (int group = 0; group < NUM_GROUPS; group++) cmp_first_fail[group] = $urandom();
    mode = words[REG_COMPARE];
    repeat (40) @(posedge core_clk);
    access (IR_COMPARE, COMPARE_BITS, DR_MAX_BITS'(mode), captured);
    check(captured[1:0] == mode[1:0] && captured[31:2] == '0, "COMPARE MODE and reserved bits");
    check(captured[543:32] == cmp_fail, "COMPARE FAIL");
    check(captured[1567:544] == cmp_first_fail, "COMPARE FIRST_FAIL");
  endtask

  // A RESET of type TRST is applied at the first grant from the cycle of its
  // request on, and only once. A grant forced in the cycle of the request
  // ends a force that held grants off.
  task automatic trst_request(input bit grant_with_it);
    @(negedge core_clk);
    tap_reset_valid = 1'b1;
    tap_reset_trst  = 1'b1;
    if (grant_with_it) force reg_apply_grant = 1'b1;
    @(negedge core_clk);
    if (grant_with_it) begin
      release reg_apply_grant;
      reg_apply_grant = 1'b0;
    end
    tap_reset_valid = 1'b0;
    tap_reset_trst  = 1'b0;
  endtask

  task automatic test_trst_request();
    logic        [  DR_MAX_BITS-1:0] captured;
    logic        [REG_WORD_BITS-1:0] link_value;
    logic        [REG_WORD_BITS-1:0] scan_value;
    logic        [REG_WORD_BITS-1:0] group_value;
    int unsigned                     grants;
    link_value  = words[REG_LINK];
    scan_value  = masked(REG_SCAN, $urandom()) | 32'h1;
    group_value = $urandom() | 32'h1;

    // A grant in the cycle of the request, with a pin write of SCAN waiting,
    // applies the reset and then the pin write
    while (!pin_queue_empty()) @(posedge core_clk);
    force reg_apply_grant = 1'b0;
    access (IR_SCAN, REG_WORD_BITS, DR_MAX_BITS'(scan_value), captured);
    wait (reg_apply_req === 1'b1);
    bridge_write(REG_GROUP, group_value);
    bridge_write(REG_CAPTURE, ~REG_WORDS_RESET[REG_CAPTURE]);
    trst_request(1'b1);
    model_state = M_RESET;
    check(words[REG_SCAN] == scan_value, $sformatf(
          "SCAN %h after a RESET TRST with the pin write in its grant, expected %h",
          words[REG_SCAN],
          scan_value
          ));
    check(
        words[REG_GROUP] == REG_WORDS_RESET[REG_GROUP] &&
              words[REG_CAPTURE] == REG_WORDS_RESET[REG_CAPTURE],
        "GROUP and CAPTURE reset at the grant in the cycle of the RESET TRST");
    @(negedge core_clk);
    check(reg_apply_req === 1'b0, "request left over after the RESET TRST was applied");

    // No second reset once the TAP reset has passed the synchronizers
    bridge_write(REG_GROUP, group_value);
    repeat (100) @(posedge core_clk);
    check(words[REG_GROUP] == group_value,
          "GROUP lost a write made after the RESET TRST was applied");

    // Park in Shift-DR, then reset from the core with grants at random
    tms_walk(1'b0);
    select(IR_SCAN);
    tms_walk(1'b1);
    tms_walk(1'b0);
    tms_walk(1'b0);
    while (!pin_queue_empty()) @(posedge core_clk);
    bridge_write(REG_SCAN, scan_value);
    fork
      begin
        trst_request(1'b0);
        #1.0;
        check(u_tap.state == TAP_RESET, "RESET TRST puts the pin TAP in Test-Logic-Reset");
      end
      begin
        grants = 0;
        for (int cycle = 0; cycle < 200 && grants == 0; cycle++) begin
          @(posedge core_clk);
          if (reg_apply_grant === 1'b1) grants++;
        end
        #0.5;
        check(grants == 1, "no grant after a RESET TRST");
        for (int index = 1; index < NUM_WREGS; index++) begin
          check(words[index] == REG_WORDS_RESET[index], $sformatf(
                "%s is %h after the first grant from a RESET TRST", reg_sel_e'(index), words[index]
                ));
        end
      end
    join
    model_state = M_RESET;
    check(words[REG_LINK] == link_value, "LINK kept over a TAP reset");
    tms_walk(1'b0);
    shift_dr(IDCODE_BITS, '0, captured);
    check(captured[IDCODE_BITS-1:0] == CFG.idcode, "IDCODE after RESET TRST");
    access (IR_SCAN, REG_WORD_BITS, DR_MAX_BITS'(REG_WORDS_RESET[REG_SCAN]), captured);
    check(captured[REG_WORD_BITS-1:0] == REG_WORDS_RESET[REG_SCAN], "SCAN mirror after RESET TRST");
    access (IR_LINK, LINK_BITS, DR_MAX_BITS'(link_value), captured);
    check(captured[LINK_BITS-1:0] == link_value[LINK_BITS-1:0], "LINK mirror after RESET TRST");
  endtask

  // The executor keeps the type of its last RESET, so the TRST type stays
  // high between requests, and a RESET of type TMS comes without it. Neither
  // may reset the pin TAP, whose IR must still select LINK afterwards.
  task automatic test_reset_type_held();
    logic [  DR_MAX_BITS-1:0] captured;
    logic [REG_WORD_BITS-1:0] link_value;
    link_value = words[REG_LINK];
    select(IR_LINK);

    // RESET of type TMS
    @(negedge core_clk);
    tap_reset_valid = 1'b1;
    tap_reset_trst  = 1'b0;
    @(negedge core_clk);
    tap_reset_valid = 1'b0;

    // TRST type held without a request
    tap_reset_trst  = 1'b1;
    repeat (20) @(posedge core_clk);
    check(tap_rst_n === 1'b1, "pin TAP held in reset by a RESET of type TMS or a held TRST type");
    shift_dr(LINK_BITS, DR_MAX_BITS'(link_value), captured);
    check(captured[LINK_BITS-1:0] == link_value[LINK_BITS-1:0], $sformatf(
          "LINK read %h after a RESET of type TMS, expected %h",
          captured[LINK_BITS-1:0],
          link_value[LINK_BITS-1:0]
          ));
    tap_reset_trst = 1'b0;
  endtask

  // A core reset ends a few core cycles before the pin TAP enters
  // Select-DR-Scan for STATUS or COMPARE. The sources hold one value in the
  // first core cycle after the release and another from the second on, so
  // the capture must return the first, which the first refresh took before
  // the hold.
  task automatic test_first_snapshot();
    logic      [DR_MAX_BITS-1:0] captured;
    logic      [STATUS_BITS-1:0] first_status;
    cmp_snap_t                   first_compare;
    logic      [    IR_BITS-1:0] code;
    int                          width;
    realtime                     lead;
    for (int round = 0; round < 2; round++) begin
      code = round == 0 ? IR_STATUS : IR_COMPARE;
      width = round == 0 ? STATUS_BITS : COMPARE_BITS;

      // Non-reset values, reserved STATUS bits as a source drives them
      first_status = {$urandom(), $urandom()} | 64'h1;
      first_status[STATUS_BITS-1:61] = '0;
      for (int chan = 0; chan < NUM_CHANS; chan++) first_compare.fail[chan] = 1'($urandom());
      for (int group = 0; group < NUM_GROUPS; group++) first_compare.first_fail[group] = $urandom();
      first_compare.fail[0]          = 1'b1;
      first_compare.first_fail[0][0] = 1'b0;

      select(code);
      core_rst_n = 1'b0;
      repeat (2) tms_walk(1'b0);

      // Release three to four core cycles ahead of the Select-DR-Scan edge
      lead = tck_period / 2.0 - 4 * CORE_PERIOD;
      if (lead < 0.0) lead = 0.0;
      fork
        shift_dr(width, '0, captured);
        begin
          @(negedge tck);
          #(lead);
          @(negedge core_clk);
          core_rst_n     = 1'b1;
          status_driven  = 1'b1;
          status_source  = first_status;
          cmp_fail       = first_compare.fail;
          cmp_first_fail = first_compare.first_fail;
          @(posedge core_clk);
          #0.2;
          status_source                   = ~first_status;
          status_source[STATUS_BITS-1:61] = '0;
          cmp_fail                        = ~first_compare.fail;
          cmp_first_fail                  = ~first_compare.first_fail;
        end
      join

      if (round == 0) begin
        check(captured[STATUS_BITS-1:0] == first_status, $sformatf(
              "STATUS %h right after a core reset, expected the first cycle's %h",
              captured[STATUS_BITS-1:0],
              first_status
              ));
      end else begin
        check(captured[31:0] == '0, $sformatf(
              "COMPARE MODE and reserved bits %h right after a core reset", captured[31:0]));
        check(captured[543:32] == first_compare.fail,
              "COMPARE FAIL right after a core reset differs from the first cycle's");
        check(captured[1567:544] == first_compare.first_fail,
              "COMPARE FIRST_FAIL right after a core reset differs from the first cycle's");
      end
    end
    status_driven = 1'b0;
  endtask

  initial begin
    trst_n          = 1'b0;
    tms             = 1'b1;
    tdi             = 1'b0;
    core_rst_n      = 1'b0;
    tap_reset_valid = 1'b0;
    tap_reset_trst  = 1'b0;
    bridge_wr_valid = 1'b0;
    bridge_wr       = '0;
    cmp_fail        = '0;
    cmp_first_fail  = '1;
    status_driven   = 1'b0;
    status_source   = '0;
    model_state     = M_RESET;
    #40;
    core_rst_n = 1'b1;
    #20;
    @(negedge tck);
    trst_n = 1'b1;
    repeat (8) @(posedge core_clk);

    test_transitions();
    test_idcode_after_trst();
    test_idcode_and_bypass();
    test_pin_registers();
    test_same_cycle();
    test_copy_tck_stopped();
    test_pin_queue_tck_stopped();
    test_mirror_reset();
    test_core_stopped();
    test_status();
    test_status_fields();
    test_compare_fields();
    test_trst_request();
    test_reset_type_held();
    test_core_reset_tck_stopped();
    test_first_snapshot();

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "watchdog");
  end

endmodule
