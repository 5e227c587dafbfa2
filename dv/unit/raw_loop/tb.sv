// =============================================================================
// tb.sv : RAW loop from the lane receivers through TX
// =============================================================================
`timescale 1ns / 1ps

module tb;
  import ppr_pkg::*;

  localparam real CORE_PERIOD = 2.56;
  // The lanes run about 160 ppm fast, so the elastic buffers delete IDLE
  localparam real RX_PERIOD = 2.5596;
  localparam int unsigned IDLE_SPACING = 200;
  localparam int unsigned ATE_DELAY = 100;
  localparam int unsigned END_LIMIT = 40;
  localparam int unsigned TAP_RESET_AFTER = 300;
  localparam longint WATCHDOG = 2_000_000;

  typedef logic [BLOCK_BITS-1:0] line_t;

  localparam line_t IDLE_LINE = {{8{CHAR_IDLE}}, SYNC_CTRL};
  localparam line_t CLEAR_LINE = {{8{CHAR_CLEAR}}, SYNC_CTRL};

  // ---------------------------------------------------------------------------
  // Scrambler model
  // ---------------------------------------------------------------------------
  // Bit 0 of the state is the latest scrambled bit, so taps 39 and 58 are
  // state bits 38 and 57.
  function automatic line_t scramble_line(line_t plain, ref logic [57:0] state);
    line_t out;
    out[1:0] = plain[1:0];
    for (int i = 2; i < BLOCK_BITS; i++) begin
      out[i] = plain[i] ^ state[38] ^ state[57];
      state  = {state[56:0], out[i]};
    end
    return out;
  endfunction

  function automatic line_t descramble_line(line_t line, ref logic [57:0] state);
    line_t out;
    out[1:0] = line[1:0];
    for (int i = 2; i < BLOCK_BITS; i++) begin
      out[i] = line[i] ^ state[38] ^ state[57];
      state  = {state[56:0], line[i]};
    end
    return out;
  endfunction

  function automatic bit is_idle(line_t plain);
    return plain[1:0] == SYNC_CTRL && plain[9:2] == CHAR_IDLE;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocks, resets and design
  // ---------------------------------------------------------------------------
  logic                                      core_clk = 1'b0;
  logic                                      core_rst_n = 1'b1;
  logic      [NUM_LANES-1:0]                 rx_clk = '0;
  logic      [NUM_LANES-1:0]                 rx_rst_n = '1;
  logic      [NUM_LANES-1:0][BLOCK_BITS-1:0] rx_data = '0;

  logic      [NUM_LANES-1:0]                 blk_valid;
  block_t    [NUM_LANES-1:0]                 blk;
  logic      [NUM_LANES-1:0][BLOCK_BITS-1:0] blk_plain;
  link_e     [NUM_LANES-1:0]                 blk_link;
  logic      [NUM_LANES-1:0]                 locked;

  lanes_e                                    lanes = LANES_X1;
  logic                                      resp_valid = 1'b0;
  resp_col_t                                 resp = '0;
  logic                                      resp_ready;
  logic                                      pay_ready;
  logic                                      fwd_ready;
  logic                                      tap_reset = 1'b0;
  logic                                      raw_active;
  logic      [NUM_LANES-1:0][BLOCK_BITS-1:0] tx_data;
  logic                                      flow_xoff;

  always #(CORE_PERIOD / 2) core_clk = ~core_clk;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_clk
    initial begin
      #(0.3 * l);
      forever #(RX_PERIOD / 2) rx_clk[l] = ~rx_clk[l];
    end
  end

  initial begin
    #0.1;
    core_rst_n = 1'b0;
    rx_rst_n   = '0;
    #20;
    core_rst_n = 1'b1;
    rx_rst_n   = '1;
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    ppr_lane_rx u_lane_rx (
        .rx_clk     (rx_clk[l]),
        .rx_rst_n   (rx_rst_n[l]),
        .rx_data    (rx_data[l]),
        .core_clk   (core_clk),
        .core_arst_n(core_rst_n),
        .core_rst_n (core_rst_n),
        .blk_valid  (blk_valid[l]),
        .blk        (blk[l]),
        .blk_plain  (blk_plain[l]),
        .locked     (locked[l]),
        .code_err   (),
        .lock_lost  ()
    );

    assign blk_link[l] = blk[l].link;
  end

  ppr_tx dut (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .lanes        (lanes),
      .fwd_valid    (1'b0),
      .fwd          ('0),
      .fwd_ready    (fwd_ready),
      .fwd_fifo_free(9'(CFG_BUILD.fwd_fifo_words)),
      .fwd_in_evt   (LINK_NONE),
      .resp_valid   (resp_valid),
      .resp         (resp),
      .resp_ready   (resp_ready),
      .pay_valid    (1'b0),
      .pay          ('0),
      .pay_ready    (pay_ready),
      .pay_complete (2'b00),
      .own_xoff     (1'b0),
      .selected     (1'b1),
      .desel_pending(1'b0),
      .error_word   (1'b0),
      .align_lost   (1'b0),
      .rx_valid     (blk_valid),
      .rx_link      (blk_link),
      .rx_plain     (blk_plain),
      .tap_reset    (tap_reset),
      .raw_active   (raw_active),
      .tx_data      (tx_data),
      .flow_xoff    (flow_xoff)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  longint      checks = 0;
  longint      cycle = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $realtime, what);
    end
  endfunction

  always @(posedge core_clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  // ---------------------------------------------------------------------------
  // ATE lanes
  // ---------------------------------------------------------------------------
  // Each lane sends its queue and IDLE when the queue is empty
  line_t        ate_queue[NUM_LANES] [$];
  logic  [57:0] ate_state[NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_ate
    initial begin
      ate_state[l] = 58'h2AA_5555_AAAA_5555 ^ 58'(l);
      forever begin
        @(posedge rx_clk[l]);
        if (ate_queue[l].size() != 0) begin
          rx_data[l] <= scramble_line(ate_queue[l].pop_front(), ate_state[l]);
        end else begin
          rx_data[l] <= scramble_line(IDLE_LINE, ate_state[l]);
        end
      end
    end
  end

  // Random blocks that are neither IDLE nor CLEAR, with a few bad headers
  function automatic line_t random_block();
    line_t b;
    int unsigned pick = $urandom_range(0, 99);
    b[65:2] = {$urandom, $urandom};
    if (pick < 60) begin
      b[1:0] = SYNC_DATA;
    end else if (pick < 99) begin
      b[1:0] = SYNC_CTRL;
      while (b[9:2] inside {CHAR_IDLE, CHAR_CLEAR}) b[9:2] = 8'($urandom);
    end else begin
      b[1:0] = ($urandom_range(0, 1) != 0) ? 2'b00 : 2'b11;
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // TX monitor
  // ---------------------------------------------------------------------------
  // Compares the non-IDLE blocks of each active lane with the lane's expected
  // list, from the word after the RAWR until the loop has ended.
  logic        [57:0] mon_state        [NUM_LANES];
  line_t              expected         [NUM_LANES] [$];
  int unsigned        looped           [NUM_LANES];
  bit                 rawr_seen = 0;
  logic        [31:0] rawr_count;
  bit                 comparing = 0;
  int                 skip = 0;
  bit                 wait_rawr = 0;
  int unsigned        active_lanes = 1;

  initial begin
    for (int l = 0; l < NUM_LANES; l++) begin
      mon_state[l] = '0;
      looped[l]    = 0;
    end
  end

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      line_t plain[NUM_LANES];
      for (int l = 0; l < NUM_LANES; l++) begin
        plain[l] = descramble_line(tx_data[l], mon_state[l]);
      end

      if (comparing && skip == 0) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (!is_idle(plain[l])) begin
            if (l >= active_lanes || expected[l].size() == 0) begin
              check(0, $sformatf("lane %0d sent an unexpected block %h", l, plain[l]));
            end else begin
              automatic line_t exp = expected[l].pop_front();
              check(plain[l] == exp, $sformatf("lane %0d looped %h, expected %h", l, plain[l], exp
                    ));
              looped[l]++;
            end
          end
        end
      end
      if (skip > 0) skip--;

      // RAWR: S block FB 84 00 00 with COUNT in block bytes 4 to 7
      if (wait_rawr && plain[0][1:0] == SYNC_CTRL && plain[0][9:2] == BT_S_D
          && plain[0][17:10] == RSP_RAWR) begin
        rawr_seen  = 1;
        wait_rawr  = 0;
        rawr_count = {plain[0][41:34], plain[0][49:42], plain[0][57:50], plain[0][65:58]};
        comparing  = 1;
        skip       = (lanes == LANES_X1) ? 3 : 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  typedef enum {
    END_COUNT,
    END_CLEAR,
    END_TAP
  } end_e;

  task automatic send_rawr(logic [31:0] count);
    resp_valid        <= 1'b1;
    resp.last         <= 1'b0;
    resp.payload_cols <= '0;
    resp.data         <= {16'h0000, RSP_RAWR, CHAR_SOP};
    do @(posedge core_clk); while (!resp_ready);
    resp.last <= 1'b1;
    resp.data <= {count[7:0], count[15:8], count[23:16], count[31:24]};
    do @(posedge core_clk); while (!resp_ready);
    resp_valid <= 1'b0;
  endtask

  task automatic run_case(lanes_e mode, logic [31:0] count, end_e how);
    int unsigned n;
    int unsigned want  [NUM_LANES];
    longint      start;

    $display("case: %s COUNT %0d ended by %s", mode.name(), count, how.name());
    lanes        = mode;
    active_lanes = (mode == LANES_X4) ? 4 : 1;
    repeat (20) @(posedge core_clk);
    for (int l = 0; l < NUM_LANES; l++) begin
      expected[l].delete();
      looped[l] = 0;
    end

    wait_rawr = 1;
    send_rawr(count);
    wait (rawr_seen);
    rawr_seen = 0;
    check(rawr_count == count, $sformatf("RAWR COUNT %0d, expected %0d", rawr_count, count));
    repeat (ATE_DELAY) @(posedge core_clk);
    check(raw_active, "RAW mode not entered after RAWR");

    // Raw pattern of each lane, with spare blocks behind the loop length
    n = (how == END_COUNT) ? count + 40 : 1500;
    for (int l = 0; l < active_lanes; l++) begin
      line_t pattern[$];
      int unsigned counted = 0;
      bit ended = 0;
      for (int unsigned i = 0; i < n; i++) begin
        line_t b;
        if ($urandom_range(0, IDLE_SPACING - 1) == 0) pattern.push_back(IDLE_LINE);
        b = (how == END_CLEAR && i == n - 40) ? CLEAR_LINE : random_block();
        pattern.push_back(b);
        if (!ended) begin
          expected[l].push_back(b);
          counted++;
          ended = (how == END_COUNT && counted == count) || (how == END_CLEAR && b == CLEAR_LINE);
        end
      end
      want[l] = expected[l].size();
      foreach (pattern[i]) ate_queue[l].push_back(pattern[i]);
    end

    // The device ends by itself, or on a TAP reset during the pattern
    start = cycle;
    if (how == END_TAP) begin
      wait (looped[0] >= TAP_RESET_AFTER);
      tap_reset <= 1'b1;
      start = cycle;
      repeat (END_LIMIT) begin
        @(posedge core_clk);
        if (!raw_active) break;
      end
      check(!raw_active, "RAW mode did not end on the TAP reset");
      tap_reset <= 1'b0;
    end else begin
      while (raw_active && cycle - start < 20000) @(posedge core_clk);
      check(!raw_active, "RAW mode did not end");
    end

    // The last looped block has left one cycle after the mode ends, as the
    // encoder holds a block ahead of its scrambler, and the slots after it may
    // carry a flow word
    @(posedge core_clk);
    comparing = 0;
    for (int l = 0; l < active_lanes; l++) begin
      if (how == END_TAP) begin
        check(looped[l] >= TAP_RESET_AFTER / 2, $sformatf(
              "lane %0d looped only %0d blocks", l, looped[l]));
      end else begin
        check(looped[l] == want[l], $sformatf(
              "lane %0d looped %0d blocks, expected %0d", l, looped[l], want[l]));
      end
    end
    // The ATE sends only IDLE from here until the next RAWR has arrived
    for (int l = 0; l < NUM_LANES; l++) wait (ate_queue[l].size() == 0);
    repeat (ATE_DELAY) @(posedge core_clk);
  endtask

  initial begin
    wait (core_rst_n);
    wait (locked == '1);
    repeat (200) @(posedge core_clk);

    run_case(LANES_X1, 32'd1, END_COUNT);
    run_case(LANES_X1, 32'd1000, END_COUNT);
    run_case(LANES_X1, 32'd0, END_CLEAR);
    run_case(LANES_X1, 32'd0, END_TAP);
    run_case(LANES_X4, 32'd1, END_COUNT);
    run_case(LANES_X4, 32'd1000, END_COUNT);
    run_case(LANES_X4, 32'd0, END_CLEAR);
    run_case(LANES_X4, 32'd0, END_TAP);

    // Normal TX resumes after the loop, and the new loop sees only IDLE
    for (int l = 0; l < NUM_LANES; l++) expected[l].delete();
    wait_rawr = 1;
    send_rawr(32'd1);
    repeat (200) @(posedge core_clk);
    check(rawr_seen, "no RAWR after the last loop");

    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
