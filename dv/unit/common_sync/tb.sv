// =============================================================================
// tb.sv : synchronizer, reset and clock wrapper testbench
// =============================================================================
module tb;

  localparam realtime RUN_TIME = 150000.0;
  localparam int unsigned MIN_CHECKS = 200;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned BENCHES = 5;

  // ---------------------------------------------------------------------------
  // Unrelated clocks
  // ---------------------------------------------------------------------------
  // Periods and phases are drawn per seed, between 2 ns and 9 ns. Every clock
  // edge falls on an even picosecond and every reset assertion on an odd one,
  // so no reset meets a clock edge in the same time step.
  logic    clk_a;
  logic    clk_b;
  realtime period_a;
  realtime period_b;

  initial begin
    period_a = 4 * $urandom_range(500, 2250) / 1000.0;
    period_b = 4 * $urandom_range(500, 2250) / 1000.0;
    $display("clock a %0.3f ns, clock b %0.3f ns", period_a, period_b);
    clk_a = 1'b0;
    #(2 * $urandom_range(0, 2500) / 1000.0);
    forever #(period_a / 2.0) clk_a = !clk_a;
  end

  initial begin
    clk_b = 1'b0;
    #(2 * $urandom_range(0, 2500) / 1000.0);
    forever #(period_b / 2.0) clk_b = !clk_b;
  end

  // ---------------------------------------------------------------------------
  // Domain resets
  // ---------------------------------------------------------------------------
  // Each reset is asserted at a random time and released on a falling edge of
  // its own clock. The release flag is raised one falling edge earlier, so the
  // benches can drive a request for the first cycle after the release.
  logic rst_a_n;
  logic rst_b_n;
  logic release_a_next;
  logic release_b_next;
  logic run;

  task automatic release_a();
    @(negedge clk_a);
    release_a_next = 1'b1;
    @(negedge clk_a);
    rst_a_n        = 1'b1;
    release_a_next = 1'b0;
  endtask

  task automatic release_b();
    @(negedge clk_b);
    release_b_next = 1'b1;
    @(negedge clk_b);
    rst_b_n        = 1'b1;
    release_b_next = 1'b0;
  endtask

  int unsigned resets_a = 0;
  int unsigned resets_b = 0;

  initial begin
    rst_a_n        = 1'b0;
    rst_b_n        = 1'b0;
    release_a_next = 1'b0;
    release_b_next = 1'b0;
    run            = 1'b0;
    #40;
    fork
      release_a();
      release_b();
    join
    run = 1'b1;
    while ($realtime < RUN_TIME - 5000.0) begin
      #($urandom_range(1000, 6000) + 0.001);
      case ($urandom_range(
          0, 2
      ))
        0: begin
          rst_a_n = 1'b0;
          resets_a++;
          #($urandom_range(5, 60) * 1.0);
          release_a();
        end
        1: begin
          rst_b_n = 1'b0;
          resets_b++;
          #($urandom_range(5, 60) * 1.0);
          release_b();
        end
        default: begin
          rst_a_n = 1'b0;
          #($urandom_range(0, 20) * 1.0);
          rst_b_n = 1'b0;
          resets_a++;
          resets_b++;
          #($urandom_range(5, 60) * 1.0);
          fork
            release_a();
            release_b();
          join
        end
      endcase
    end
    run = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Benches
  // ---------------------------------------------------------------------------
  int unsigned checks[BENCHES];
  int unsigned errors[BENCHES];
  string       names [BENCHES];

  tb_sync_bit_bench #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_bit_ab (
      .src_clk  (clk_a),
      .src_rst_n(rst_a_n),
      .dst_clk  (clk_b),
      .dst_rst_n(rst_b_n),
      .run      (run),
      .checks   (checks[0]),
      .errors   (errors[0])
  );

  tb_sync_bit_bench #(
      .STAGES     (3),
      .RESET_VALUE(1'b1)
  ) u_sync_bit_ba (
      .src_clk  (clk_b),
      .src_rst_n(rst_b_n),
      .dst_clk  (clk_a),
      .dst_rst_n(rst_a_n),
      .run      (run),
      .checks   (checks[1]),
      .errors   (errors[1])
  );

  tb_sync_pulse_bench u_sync_pulse_ab (
      .src_clk         (clk_a),
      .src_rst_n       (rst_a_n),
      .src_release_next(release_a_next),
      .dst_clk         (clk_b),
      .dst_rst_n       (rst_b_n),
      .run             (run),
      .checks          (checks[2]),
      .errors          (errors[2])
  );

  tb_sync_pulse_bench u_sync_pulse_ba (
      .src_clk         (clk_b),
      .src_rst_n       (rst_b_n),
      .src_release_next(release_b_next),
      .dst_clk         (clk_a),
      .dst_rst_n       (rst_a_n),
      .run             (run),
      .checks          (checks[3]),
      .errors          (errors[3])
  );

  tb_clock_bench u_clock (
      .clk0  (clk_a),
      .clk1  (clk_b),
      .run   (run),
      .checks(checks[4]),
      .errors(errors[4])
  );

  // ---------------------------------------------------------------------------
  // Reset synchronizer
  // ---------------------------------------------------------------------------
  // The raw reset is asserted and released at random points inside a clock
  // phase. Release must reach rst_n on exactly the second rising edge.
  localparam int unsigned RESET_STAGES = 2;

  logic        arst_n;
  logic        sync_rst_n;
  int unsigned high_edges;
  int unsigned reset_checks = 0;
  int unsigned reset_errors = 0;

  ppr_reset_sync #(
      .STAGES(RESET_STAGES)
  ) u_reset_sync (
      .clk   (clk_a),
      .arst_n(arst_n),
      .rst_n (sync_rst_n)
  );

  initial begin
    arst_n = 1'b0;
    forever begin
      repeat ($urandom_range(1, 12)) @(clk_a);
      #((0.1 + 0.8 * $urandom_range(0, 1000) / 1000.0) * period_a / 2.0);
      arst_n = !arst_n;
    end
  end

  always @(posedge clk_a or negedge arst_n) begin
    if (!arst_n) begin
      high_edges = 0;
    end else begin
      reset_checks++;
      if (sync_rst_n !== (high_edges >= RESET_STAGES)) begin
        reset_errors++;
        $error("reset_sync: rst_n is %b after %0d edges out of reset", sync_rst_n, high_edges);
      end
      high_edges++;
    end
  end

  always @(negedge arst_n) begin
    #0.001;
    reset_checks++;
    if (sync_rst_n !== 1'b0) begin
      reset_errors++;
      $error("reset_sync: rst_n still %b after the raw reset", sync_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog and result
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;

  always @(posedge clk_a) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: still running after %0d cycles of clock a", WATCHDOG_CYCLES);
    end
  end

  initial begin
    int unsigned total_errors;
    bit          enough;
    names = '{
        "sync_bit a to b",
        "sync_bit b to a",
        "sync_pulse a to b",
        "sync_pulse b to a",
        "clock gate and mux"
    };
    #(RUN_TIME);
    total_errors = reset_errors;
    enough       = reset_checks >= MIN_CHECKS;
    for (int bench = 0; bench < BENCHES; bench++) begin
      $display("%s: %0d checks, %0d errors", names[bench], checks[bench], errors[bench]);
      total_errors += errors[bench];
      if (checks[bench] < MIN_CHECKS) begin
        enough = 1'b0;
      end
    end
    $display("reset_sync: %0d checks, %0d errors", reset_checks, reset_errors);
    $display("resets: %0d of domain a, %0d of domain b; pulses %0d and %0d; mux switches %0d",
             resets_a, resets_b, u_sync_pulse_ab.received, u_sync_pulse_ba.received,
             u_clock.switches);
    if (total_errors == 0 && enough) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors, at least %0d checks needed per bench", total_errors,
             MIN_CHECKS);
    end
    $finish;
  end

endmodule
