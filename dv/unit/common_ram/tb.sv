// =============================================================================
// tb.sv : RAM wrapper testbench, flop and macro sizes
// =============================================================================
module tb;

  localparam int unsigned BENCHES = 11;
  localparam int unsigned CYCLES = 12000;
  localparam int unsigned MIN_CHECKS = 3000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;

  logic                      clk;
  logic        [BENCHES-1:0] done;
  int unsigned               checks[BENCHES];
  int unsigned               errors[BENCHES];
  string                     names [BENCHES];

  initial begin
    clk = 1'b0;
    forever #1.28 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Single-port RAMs
  // ---------------------------------------------------------------------------
  tb_ram_sp_bench #(
      .DEPTH (1024),
      .WIDTH (256),
      .CYCLES(CYCLES)
  ) u_sp_1024x256 (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );
  tb_ram_sp_bench #(
      .DEPTH (256),
      .WIDTH (256),
      .CYCLES(CYCLES)
  ) u_sp_256x256 (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );
  tb_ram_sp_bench #(
      .DEPTH (256),
      .WIDTH (512),
      .CYCLES(CYCLES)
  ) u_sp_256x512 (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );
  tb_ram_sp_bench #(
      .DEPTH (16),
      .WIDTH (66),
      .CYCLES(CYCLES)
  ) u_sp_16x66 (
      .clk   (clk),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  // ---------------------------------------------------------------------------
  // 1R1W RAMs
  // ---------------------------------------------------------------------------
  tb_ram_1r1w_bench #(
      .DEPTH (1024),
      .WIDTH (256),
      .CYCLES(CYCLES)
  ) u_1r1w_1024x256 (
      .clk   (clk),
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );
  tb_ram_1r1w_bench #(
      .DEPTH (256),
      .WIDTH (256),
      .CYCLES(CYCLES)
  ) u_1r1w_256x256 (
      .clk   (clk),
      .done  (done[5]),
      .checks(checks[5]),
      .errors(errors[5])
  );
  tb_ram_1r1w_bench #(
      .DEPTH (96),
      .WIDTH (74),
      .CYCLES(CYCLES)
  ) u_1r1w_96x74 (
      .clk   (clk),
      .done  (done[6]),
      .checks(checks[6]),
      .errors(errors[6])
  );
  tb_ram_1r1w_bench #(
      .DEPTH (64),
      .WIDTH (74),
      .CYCLES(CYCLES)
  ) u_1r1w_64x74 (
      .clk   (clk),
      .done  (done[7]),
      .checks(checks[7]),
      .errors(errors[7])
  );
  tb_ram_1r1w_bench #(
      .DEPTH (32),
      .WIDTH (40),
      .CYCLES(CYCLES)
  ) u_1r1w_32x40 (
      .clk   (clk),
      .done  (done[8]),
      .checks(checks[8]),
      .errors(errors[8])
  );
  tb_ram_1r1w_bench #(
      .DEPTH (128),
      .WIDTH (512),
      .CYCLES(CYCLES),
      .BYPASS(1'b0)
  ) u_1r1w_128x512_direct (
      .clk   (clk),
      .done  (done[9]),
      .checks(checks[9]),
      .errors(errors[9])
  );

  // A deskew lane FIFO bank, under the flop limit but placed on macros
  tb_ram_1r1w_bench #(
      .DEPTH (48),
      .WIDTH (77),
      .MACROS(1'b1),
      .CYCLES(CYCLES)
  ) u_1r1w_48x77_macros (
      .clk   (clk),
      .done  (done[10]),
      .checks(checks[10]),
      .errors(errors[10])
  );

  initial begin
    names = '{
        "sp 1024x256",
        "sp 256x256",
        "sp 256x512",
        "sp 16x66",
        "1r1w 1024x256",
        "1r1w 256x256",
        "1r1w 96x74",
        "1r1w 64x74",
        "1r1w 32x40",
        "1r1w 128x512 without bypass",
        "1r1w 48x77 on macros"
    };
  end

  // ---------------------------------------------------------------------------
  // Watchdog and result
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned macro_bypasses = 0;

  // The macro bench must read through the held write, which exists only on
  // the macro path
  always @(posedge clk) begin
    cycle++;
    if (u_1r1w_48x77_macros.u_dut.g_macros.g_bypass.bypass && u_1r1w_48x77_macros.rd_en) begin
      macro_bypasses++;
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: benches not done after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  initial begin
    int unsigned total_errors;
    bit          enough;
    wait (&done);
    repeat (2) @(posedge clk);
    total_errors = 0;
    enough       = 1'b1;
    for (int bench = 0; bench < BENCHES; bench++) begin
      $display("%s: %0d checks, %0d errors", names[bench], checks[bench], errors[bench]);
      total_errors += errors[bench];
      if (checks[bench] < MIN_CHECKS) begin
        enough = 1'b0;
      end
    end
    $display("48x77 on macros: %0d reads from the held write", macro_bypasses);
    if (macro_bypasses == 0) begin
      enough = 1'b0;
    end
    if (total_errors == 0 && enough) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors, at least %0d checks needed per RAM", total_errors,
             MIN_CHECKS);
    end
    $finish;
  end

  // Same-address reads in the 1R1W benches exercise the held-write path.
  final begin
    $display("same-cycle read and write of one address: %0d, %0d, %0d, %0d, %0d, %0d",
             u_1r1w_1024x256.same_address, u_1r1w_256x256.same_address, u_1r1w_96x74.same_address,
             u_1r1w_64x74.same_address, u_1r1w_32x40.same_address,
             u_1r1w_48x77_macros.same_address);
  end

endmodule
