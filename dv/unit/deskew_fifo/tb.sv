// =============================================================================
// tb.sv : lane FIFO order, two-entry pops, flush and overflow
// =============================================================================
module tb;
  import ppr_pkg::*;

  localparam int unsigned DEPTH = int'(CFG_BUILD.deskew_blocks);
  localparam int unsigned WIDTH = 76;
  localparam int unsigned CYCLES = 60_000;
  localparam int unsigned MIN_CHECKS = 50_000;

  typedef logic [WIDTH-1:0] entry_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and FIFO
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         flush;
  logic         wr_valid;
  entry_t       wr_data;
  logic         overflow;
  logic         head_valid;
  entry_t       head;
  logic         next_valid;
  entry_t       next;
  logic   [1:0] pop;

  always #1.28 clk = ~clk;

  ppr_deskew_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) dut (
      .core_clk  (clk),
      .core_rst_n(rst_n),
      .flush     (flush),
      .wr_valid  (wr_valid),
      .wr_data   (wr_data),
      .overflow  (overflow),
      .head_valid(head_valid),
      .head      (head),
      .next_valid(next_valid),
      .next      (next),
      .pop       (pop)
  );

  // ---------------------------------------------------------------------------
  // Model and checks
  // ---------------------------------------------------------------------------
  entry_t      model              [$];
  entry_t      last_write;
  bit          last_was_write = 0;
  int unsigned last_level = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned overflows = 0;
  int unsigned max_level = 0;
  int unsigned double_pops = 0;
  int unsigned empty_run = 0;
  int unsigned born               [$];
  int unsigned quiet = 0;
  int unsigned held_writes = 0;
  int unsigned double_reads = 0;
  int unsigned visible_checks = 0;
  int unsigned late_reads = 0;
  int unsigned ram_peak = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic entry_t random_entry();
    return {12'($urandom()), $urandom(), $urandom()};
  endfunction

  // Phases: fill and drain, random traffic, and overflow
  function automatic int unsigned write_pct(int unsigned cycle);
    case ((cycle / 3000) % 4)
      0: return 90;
      1: return 10;
      2: return 60;
      default: return 100;
    endcase
  endfunction

  function automatic int unsigned pop_pct(int unsigned cycle);
    case ((cycle / 3000) % 4)
      0: return 20;
      1: return 90;
      2: return 60;
      default: return 0;
    endcase
  endfunction

  initial begin
    flush    = 1'b0;
    wr_valid = 1'b0;
    wr_data  = '0;
    pop      = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Overflow reports the write of the cycle before, which is then lost
      if (overflow) begin
        overflows++;
        check(last_was_write && last_level >= DEPTH, $sformatf(
              "cycle %0d: overflow at level %0d", cycle, last_level));
        if (model.size() > 0 && model[$] == last_write) begin
          void'(model.pop_back());
          void'(born.pop_back());
        end
      end
      if (model.size() > max_level) max_level = model.size();

      // Oldest entries
      // The head may lag for a cycle or two after a double pop while the RAM
      // refills the output queue.
      if (head_valid) begin
        check(model.size() > 0 && head == model[0], $sformatf("cycle %0d: head differs", cycle));
      end
      if (next_valid) begin
        check(head_valid && model.size() > 1 && next == model[1], $sformatf(
              "cycle %0d: next differs", cycle));
      end
      if (model.size() > 0 && !head_valid) begin
        empty_run++;
      end else begin
        empty_run = 0;
      end
      check(empty_run <= 2, $sformatf("cycle %0d: %0d entries but no head", cycle, model.size()));

      // Two entries written three cycles ago are both visible once pops have
      // paused for two cycles, whichever path they took
      if (model.size() >= 2 && born[1] + 3 <= cycle && quiet >= 2) begin
        visible_checks++;
        check(head_valid && next_valid, $sformatf("cycle %0d: two old entries not visible", cycle));
      end
      held_writes += 32'(dut.hold);
      double_reads += 32'(dut.reads == 2'd2);
      late_reads += 32'(dut.g_bank[0].rd_en && dut.g_bank[0].u_ram.g_macros.g_bypass.bypass);
      if (32'(dut.ram_count_q) > ram_peak) ram_peak = 32'(dut.ram_count_q);
      late_reads += 32'(dut.g_bank[1].rd_en && dut.g_bank[1].u_ram.g_macros.g_bypass.bypass);

      // Next cycle
      pop = 2'd0;
      if (head_valid && $urandom_range(99) < pop_pct(cycle)) begin
        pop = (next_valid && $urandom_range(2) == 0) ? 2'd2 : 2'd1;
        if (pop == 2'd2) double_pops++;
        repeat (pop) begin
          void'(model.pop_front());
          void'(born.pop_front());
        end
      end
      quiet = (pop == 2'd0) ? quiet + 1 : 0;
      flush = $urandom_range(2999) == 0;
      wr_valid = $urandom_range(99) < write_pct(cycle);
      wr_data = random_entry();
      last_level = model.size();
      last_was_write = wr_valid && !flush;
      last_write = wr_data;
      if (flush) begin
        model.delete();
        born.delete();
        pop = 2'd0;
      end else if (wr_valid) begin
        model.push_back(wr_data);
        born.push_back(cycle);
      end
    end

    $display("deskew_fifo: %0d overflows, %0d double pops, largest level %0d", overflows,
             double_pops, max_level);
    check(overflows > 0, "no overflow reached");
    check(max_level >= DEPTH, $sformatf("largest level %0d below %0d", max_level, DEPTH));
    check(double_pops > 100, "too few double pops");
    $display("deskew_fifo: %0d writes held a cycle, %0d double reads, %0d visibility checks",
             held_writes, double_reads, visible_checks);
    check(held_writes > 20 && double_reads > 100 && visible_checks > 1000,
          "too few held writes, double reads or visibility checks");
    // The banks sit on macros, and a read of the entry written the cycle
    // before is served from the wrapper's held write
    $display("deskew_fifo: %0d RAM reads of the previous cycle's write", late_reads);
    check(late_reads > 20, "too few RAM reads of the previous cycle's write");
    // The RAM banks hold exactly DEPTH entries before a write overflows
    $display("deskew_fifo: RAM fill up to %0d entries", ram_peak);
    check(ram_peak == DEPTH, $sformatf("RAM fill peaked at %0d, not %0d", ram_peak, DEPTH));
    if (errors == 0 && checks >= MIN_CHECKS) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
