// =============================================================================
// tb.sv : software register header against the package and STATUS
// =============================================================================
module tb;
  import ppr_pkg::*;

  import "DPI-C" function longint unsigned ppr_header_value(input string name);

  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void expect_value(string name, longint unsigned expected);
    longint unsigned value = ppr_header_value(name);
    checks++;
    if (value != expected) begin
      errors++;
      $error("%s is %0h in the header, expected %0h", name, value, expected);
    end
  endfunction

  // Shift and mask of a field, found by setting it to all ones in the settings
  function automatic void expect_field(string prefix, reg_sel_e sel, regs_t ones);
    logic [REG_WORD_BITS-1:0] mask = reg_words_of(ones) [sel];
    int shift = 0;
    while (shift < REG_WORD_BITS && !mask[shift]) shift++;
    expect_value({prefix, "_SHIFT"}, shift);
    expect_value({prefix, "_MASK"}, mask);
  endfunction

  // ---------------------------------------------------------------------------
  // STATUS layout from the counters themselves
  // ---------------------------------------------------------------------------
  logic                          core_clk = 1'b0;
  logic                          core_rst_n;
  status_evt_t                   evt;
  logic        [STATUS_BITS-1:0] status;

  always #1.28 core_clk = !core_clk;

  ppr_status u_status (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .lanes     (LANES_X4),
      .evt       (evt),
      .status    (status)
  );

  task automatic expect_counter(string name, status_evt_t pulse);
    logic [STATUS_BITS-1:0] previous;
    int position;
    previous = status;
    @(negedge core_clk);
    evt = pulse;
    @(negedge core_clk);
    evt = '0;
    repeat (4) @(negedge core_clk);
    position = 0;
    while (position < STATUS_BITS && status[position] == previous[position]) position++;
    expect_value(name, position);
  endtask

  initial begin
    regs_t ones;
    status_evt_t pulse;

    // Instructions and lengths
    expect_value("PPR_IR_BITS", IR_BITS);
    expect_value("PPR_IR_CAPTURE_VALUE", IR_CAPTURE_VALUE);
    expect_value("PPR_IR_IDCODE", IR_IDCODE);
    expect_value("PPR_IR_LINK", IR_LINK);
    expect_value("PPR_IR_SCAN", IR_SCAN);
    expect_value("PPR_IR_GROUP", IR_GROUP);
    expect_value("PPR_IR_CAPTURE", IR_CAPTURE);
    expect_value("PPR_IR_STATUS", IR_STATUS);
    expect_value("PPR_IR_COMPARE", IR_COMPARE);
    expect_value("PPR_IR_BYPASS", IR_BYPASS);
    expect_value("PPR_IDCODE_BITS", IDCODE_BITS);
    expect_value("PPR_LINK_BITS", LINK_BITS);
    expect_value("PPR_SCAN_BITS", REG_WORD_BITS);
    expect_value("PPR_GROUP_BITS", REG_WORD_BITS);
    expect_value("PPR_CAPTURE_BITS", REG_WORD_BITS);
    expect_value("PPR_STATUS_BITS", STATUS_BITS);
    expect_value("PPR_COMPARE_BITS", COMPARE_BITS);

    // Writable fields and reset values
    ones = '0;
    ones.lanes = lanes_e'(2'b11);
    expect_field("PPR_LINK_LANES", REG_LINK, ones);
    expect_value("PPR_LINK_LANES_X1", LANES_X1);
    expect_value("PPR_LINK_LANES_X2", LANES_X2);
    expect_value("PPR_LINK_LANES_X4", LANES_X4);
    expect_value("PPR_LINK_RESET", REG_WORDS_RESET[REG_LINK]);
    ones = '0;
    ones.divider = '1;
    expect_field("PPR_SCAN_DIVIDER", REG_SCAN, ones);
    ones = '0;
    ones.ilv = '1;
    expect_field("PPR_SCAN_INTERLEAVE", REG_SCAN, ones);
    ones = '0;
    ones.round_bits = '1;
    expect_field("PPR_SCAN_ROUND", REG_SCAN, ones);
    expect_value("PPR_SCAN_RESET", REG_WORDS_RESET[REG_SCAN]);
    expect_value("PPR_GROUP_RESET", REG_WORDS_RESET[REG_GROUP]);
    ones = '0;
    ones.group_set = 1;
    expect_value("PPR_GROUP_TILE(1)", reg_words_of(ones) [REG_GROUP]);
    ones.group_set = 32'h8000_0000;
    expect_value("PPR_GROUP_TILE(32)", reg_words_of(ones) [REG_GROUP]);
    ones = '0;
    ones.pulses = '1;
    expect_field("PPR_CAPTURE_PULSES", REG_CAPTURE, ones);
    ones = '0;
    ones.spacing = '1;
    expect_field("PPR_CAPTURE_SPACING", REG_CAPTURE, ones);
    ones = '0;
    ones.se_settle = '1;
    expect_field("PPR_CAPTURE_SETTLE", REG_CAPTURE, ones);
    ones = '0;
    ones.capture_timeout = '1;
    expect_field("PPR_CAPTURE_TIMEOUT", REG_CAPTURE, ones);
    expect_value("PPR_CAPTURE_RESET", REG_WORDS_RESET[REG_CAPTURE]);
    ones = '0;
    ones.compare_mode = '1;
    expect_field("PPR_COMPARE_MODE", REG_COMPARE, ones);
    expect_value("PPR_COMPARE_MODE_OFF", 0);
    expect_value("PPR_COMPARE_MODE_TILE", 1);
    expect_value("PPR_COMPARE_MODE_EXPECTED", 2);
    expect_value("PPR_COMPARE_FAIL_BIT(0)", REG_WORD_BITS);
    expect_value("PPR_COMPARE_FAIL_BIT(511)", REG_WORD_BITS + NUM_CHANS - 1);
    expect_value("PPR_COMPARE_FIRST_FAIL_BIT(1)", REG_WORD_BITS + NUM_CHANS);
    expect_value("PPR_COMPARE_FIRST_FAIL_BIT(32)", COMPARE_BITS - FIRST_FAIL_BITS);

    // STATUS, one event at a time
    core_rst_n = 1'b0;
    evt        = '0;
    #10;
    core_rst_n = 1'b1;
    repeat (4) @(negedge core_clk);
    expect_value("PPR_STATUS_COUNTER_MASK", 8'hFF);
    pulse = '0;
    pulse.code_err = 4'b0001;
    expect_counter("PPR_STATUS_CODE_ERRORS_SHIFT", pulse);
    pulse = '0;
    pulse.crc_err = 1'b1;
    expect_counter("PPR_STATUS_CRC_ERRORS_SHIFT", pulse);
    pulse = '0;
    pulse.format_err = 1'b1;
    expect_counter("PPR_STATUS_FORMAT_ERRORS_SHIFT", pulse);
    pulse = '0;
    pulse.discard = 1'b1;
    expect_counter("PPR_STATUS_DISCARDS_SHIFT", pulse);
    pulse = '0;
    pulse.align_loss = 1'b1;
    expect_counter("PPR_STATUS_ALIGN_LOSSES_SHIFT", pulse);
    pulse = '0;
    pulse.overflow = 1'b1;
    expect_counter("PPR_STATUS_OVERFLOWS_SHIFT", pulse);
    pulse = '0;
    pulse.capture_timeout = 1'b1;
    expect_counter("PPR_STATUS_CAPTURE_TIMEOUT_BIT", pulse);
    pulse = '0;
    pulse.capture_timeout = 1'b1;
    pulse.timeout_tile = 5'd1;
    expect_counter("PPR_STATUS_TIMEOUT_TILE_SHIFT", pulse);
    expect_value("PPR_STATUS_TIMEOUT_TILE_MASK", 5'h1F);
    // Levels are followed while they are held
    @(negedge core_clk);
    evt.error_hold = 1'b1;
    repeat (4) @(negedge core_clk);
    expect_value("PPR_STATUS_ERROR_HOLD_BIT", status[48] ? 48 : 0);
    evt = '0;
    evt.aligned = 1'b1;
    repeat (4) @(negedge core_clk);
    expect_value("PPR_STATUS_ALIGNED_BIT", status[49] ? 49 : 0);
    evt = '0;
    evt.xoff = 1'b1;
    repeat (4) @(negedge core_clk);
    expect_value("PPR_STATUS_XOFF_BIT", status[50] ? 50 : 0);
    evt = '0;
    evt.locked = 4'b1111;
    repeat (4) @(negedge core_clk);
    expect_value("PPR_STATUS_LOCKED_MASK", status[60:57]);
    expect_value("PPR_STATUS_LOCKED_SHIFT", status[57] && !status[56] && !status[61] ? 57 : 0);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 50) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
