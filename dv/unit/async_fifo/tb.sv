// =============================================================================
// tb.sv : asynchronous FIFO testbench
// =============================================================================
`timescale 1ns / 1ps

module tb;
  import async_fifo_tb_pkg::*;

  localparam int unsigned FIFOS = 2;
  localparam int DEPTHS[FIFOS] = '{8, 2};
  localparam int unsigned PHASES = 10;
  localparam longint MIN_CHECKS = 60000;
  localparam realtime WATCHDOG = 2.0e6;

  int unsigned errors = 0;
  longint      checks = 0;

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", msg);
    end
  endfunction

  initial begin
    #(WATCHDOG);
    $fatal(1, "watchdog: test did not finish");
  end

  // ---------------------------------------------------------------------------
  // Agent for one FIFO
  // ---------------------------------------------------------------------------
  class fifo_agent;
    int unsigned                 index;
    int unsigned                 depth;
    virtual async_fifo_if        vif;

    // Set per phase
    real                         wr_period        = 2.0;
    real                         rd_period        = 2.0;
    int unsigned                 wr_percent       = 100;
    int unsigned                 rd_percent       = 100;

    // Reference contents: items accepted and not yet read or flushed
    item_t                       expected    [$];
    realtime                     accepted_at [$];
    realtime                     flushed_at       = -1.0;
    realtime                     quiet_until      = 0.0;
    logic                 [ 7:0] epoch            = 0;
    logic                 [23:0] seq              = 0;
    longint                      written          = 0;
    longint                      read             = 0;
    int unsigned                 full_seen        = 0;
    int unsigned                 opens       [5];
    int unsigned                 max_rd_level     = 0;

    function new(int unsigned index, int unsigned depth, virtual async_fifo_if vif);
      this.index = index;
      this.depth = depth;
      this.vif   = vif;
    endfunction

    function item_t next_item();
      item_t item;
      item.epoch   = epoch;
      item.seq     = seq;
      item.payload = $urandom;
      seq++;
      return item;
    endfunction

    // Either reset clears the contents from the moment it is asserted
    function void flush();
      expected.delete();
      accepted_at.delete();
      flushed_at = $realtime;
      epoch++;
    endfunction

    function bit in_reset();
      return !vif.wr_rst_n || !vif.rd_rst_n;
    endfunction

    task write_side();
      vif.wr_valid <= 1'b0;
      vif.wr_data  <= next_item();
      // The first edge only applies a reset that was low from the start
      @(posedge vif.wr_clk);
      forever begin
        @(posedge vif.wr_clk);
        if (in_reset()) begin
          // A reset asserted on this very edge may not have acted yet
          if ($realtime != flushed_at) begin
            check(!vif.wr_ready, $sformatf("fifo%0d: wr_ready in reset", index));
          end
        end else begin
          check(vif.wr_level <= depth, $sformatf("fifo%0d: wr_level %0d", index, vif.wr_level));
          check(vif.wr_level >= expected.size(), $sformatf(
                "fifo%0d: wr_level %0d below occupancy %0d", index, vif.wr_level, expected.size()));
          check(vif.wr_ready == (vif.wr_level < depth) || vif.wr_level == 0, $sformatf(
                "fifo%0d: wr_ready %0b at level %0d", index, vif.wr_ready, vif.wr_level));
        end
        full_seen += (vif.wr_level == depth);

        // Accepted on this edge
        if (vif.wr_valid && vif.wr_ready && $realtime != flushed_at) begin
          expected.push_back(vif.wr_data);
          accepted_at.push_back($realtime);
          written++;
          vif.wr_data <= next_item();
        end

        // Valid stays up until taken, and is held through resets
        if (!vif.wr_valid || vif.wr_ready) vif.wr_valid <= ($urandom_range(1, 100) <= wr_percent);
      end
    endtask

    task read_side();
      item_t want;
      vif.rd_ready <= 1'b0;
      @(posedge vif.rd_clk);
      forever begin
        @(posedge vif.rd_clk);
        if (in_reset()) begin
          if ($realtime != flushed_at) begin
            check(!vif.rd_valid, $sformatf("fifo%0d: rd_valid in reset", index));
          end
        end else begin
          check(vif.rd_level <= expected.size(), $sformatf(
                "fifo%0d: rd_level %0d above occupancy %0d", index, vif.rd_level, expected.size()));
          check(vif.rd_valid == (vif.rd_level != 0), $sformatf(
                "fifo%0d: rd_valid %0b at level %0d", index, vif.rd_valid, vif.rd_level));
          if (vif.rd_level > max_rd_level) max_rd_level = vif.rd_level;

          // Written items show within the pointer crossing time
          if (!vif.rd_valid && accepted_at.size() != 0 && $realtime > quiet_until) begin
            check(accepted_at[0] > $realtime - 3.0 * rd_period - wr_period - 0.1, $sformatf(
                  "fifo%0d: item written at %t still not visible", index, accepted_at[0]));
          end

          if (vif.rd_valid && vif.rd_ready) begin
            read++;
            if (expected.size() == 0) begin
              check(0, $sformatf(
                    "fifo%0d: read %p that was never written or was flushed", index, vif.rd_data));
            end else begin
              want = expected.pop_front();
              void'(accepted_at.pop_front());
              check(vif.rd_data == want, $sformatf(
                    "fifo%0d: read %p, expected %p", index, vif.rd_data, want));
            end
          end
        end
        vif.rd_ready <= ($urandom_range(1, 100) <= rd_percent);
      end
    endtask

    // Asserted between edges, released on an edge of its own clock
    task reset_side(bit write_side, int unsigned cycles);
      #($urandom_range(50, 1900) / 1000.0);
      if (write_side) vif.wr_rst_n = 1'b0;
      else vif.rd_rst_n = 1'b0;
      flush();
      repeat (cycles) begin
        if (write_side) @(posedge vif.wr_clk);
        else @(posedge vif.rd_clk);
      end
      if (write_side) vif.wr_rst_n <= 1'b1;
      else vif.rd_rst_n <= 1'b1;
      quiet_until = $realtime + 4.0 * (wr_period + rd_period);
    endtask

    // A reset of either side released between edges while writes wait. A
    // two-flop synchronizer sees the release at the first write edge after it
    // and opens the write side for the third, and every item written from
    // there must come out in order.
    task release_while_streaming(bit write_side, int unsigned cycles);
      int unsigned opened_at = 0;
      wr_percent = 100;
      rd_percent = 100;
      #($urandom_range(50, 1900) / 1000.0);
      if (write_side) vif.wr_rst_n = 1'b0;
      else vif.rd_rst_n = 1'b0;
      flush();
      repeat (cycles) @(posedge vif.wr_clk);
      #($urandom_range(5, 95) * wr_period / 100.0);
      if (write_side) vif.wr_rst_n = 1'b1;
      else vif.rd_rst_n = 1'b1;
      quiet_until = $realtime + 4.0 * (wr_period + rd_period);
      for (int unsigned edge_count = 1; edge_count <= 4; edge_count++) begin
        @(posedge vif.wr_clk);
        if (vif.wr_ready && opened_at == 0) opened_at = edge_count;
      end
      check(opened_at == 3, $sformatf(
            "fifo%0d: write side opened at edge %0d after the %s reset",
            index,
            opened_at,
            write_side ? "write" : "read"
            ));
      opens[opened_at]++;
    endtask

    task reset_sequence();
      #($urandom_range(300, 1500) * 1.0);
      reset_side($urandom_range(0, 1), $urandom_range(1, 12));
      #($urandom_range(300, 1500) * 1.0);
      reset_side($urandom_range(0, 1), $urandom_range(1, 12));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Clocks and designs
  // ---------------------------------------------------------------------------
  fifo_agent            agents   [FIFOS];
  virtual async_fifo_if fifo_vifs[FIFOS];

  for (genvar g = 0; g < FIFOS; g++) begin : g_fifo
    localparam int unsigned DEPTH = DEPTHS[g];
    localparam int unsigned AW = $clog2(DEPTH);

    async_fifo_if fif ();
    logic [AW:0] wr_level;
    logic [AW:0] rd_level;

    initial begin
      // Resets fall after time zero so that every reset flop sees an edge
      fif.wr_clk   = 1'b0;
      fif.wr_rst_n = 1'b1;
      #0.05 fif.wr_rst_n = 1'b0;
      #(0.3 + 0.1 * g);
      forever begin
        #(agents[g].wr_period / 2.0);
        fif.wr_clk = ~fif.wr_clk;
      end
    end

    initial begin
      fif.rd_clk   = 1'b0;
      fif.rd_rst_n = 1'b1;
      #0.05 fif.rd_rst_n = 1'b0;
      #(0.77 + 0.1 * g);
      forever begin
        #(agents[g].rd_period / 2.0);
        fif.rd_clk = ~fif.rd_clk;
      end
    end

    ppr_async_fifo #(
        .T    (item_t),
        .DEPTH(DEPTH)
    ) dut (
        .wr_clk  (fif.wr_clk),
        .wr_rst_n(fif.wr_rst_n),
        .wr_valid(fif.wr_valid),
        .wr_ready(fif.wr_ready),
        .wr_data (fif.wr_data),
        .wr_level(wr_level),
        .rd_clk  (fif.rd_clk),
        .rd_rst_n(fif.rd_rst_n),
        .rd_valid(fif.rd_valid),
        .rd_ready(fif.rd_ready),
        .rd_data (fif.rd_data),
        .rd_level(rd_level)
    );

    assign fif.wr_level = 8'(wr_level);
    assign fif.rd_level = 8'(rd_level);

    initial fifo_vifs[g] = fif;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Each phase draws new clock periods and handshake rates for both FIFOs.
  // Phases 3 and up reset one side of each FIFO at random in mid-traffic.
  task automatic run_phase(int unsigned phase);
    foreach (agents[f]) begin
      fifo_agent a = agents[f];
      a.quiet_until = $realtime + 8.0 * (a.wr_period + a.rd_period);
      a.wr_period   = $urandom_range(800, 6000) / 1000.0;
      a.rd_period   = $urandom_range(800, 6000) / 1000.0;
      a.wr_percent  = (phase % 3 == 0) ? 100 : $urandom_range(10, 100);
      a.rd_percent  = (phase % 4 == 1) ? 100 : $urandom_range(10, 100);
    end
    fork
      #(4000.0);
      if (phase >= 3) agents[0].reset_sequence();
      if (phase >= 3) agents[1].reset_sequence();
    join
    foreach (agents[f]) begin
      $display("phase %0d fifo%0d: wr %.3f ns %0d%%, rd %.3f ns %0d%%, written %0d, read %0d",
               phase, f, agents[f].wr_period, agents[f].wr_percent, agents[f].rd_period,
               agents[f].rd_percent, agents[f].written, agents[f].read);
    end
  endtask

  initial begin
    #0.01;
    foreach (agents[f]) agents[f] = new(f, DEPTHS[f], fifo_vifs[f]);
    #0.2;
    foreach (agents[f]) begin
      automatic int unsigned f_copy = f;
      fork
        agents[f_copy].write_side();
        agents[f_copy].read_side();
      join_none
    end
    #20;
    foreach (agents[f]) begin
      agents[f].vif.wr_rst_n = 1'b1;
      agents[f].vif.rd_rst_n = 1'b1;
    end

    for (int unsigned phase = 0; phase < PHASES; phase++) run_phase(phase);

    foreach (agents[f]) agents[f].opens = '{default: 0};
    fork
      repeat (20) begin
        agents[0].release_while_streaming($urandom_range(0, 1), $urandom_range(2, 12));
        #(200.0);
      end
      repeat (20) begin
        agents[1].release_while_streaming($urandom_range(0, 1), $urandom_range(2, 12));
        #(200.0);
      end
    join
    foreach (agents[f]) begin
      $display(
          "release while streaming, fifo%0d: write side opened at edges 1 to 4: %0d %0d %0d %0d",
          f, agents[f].opens[1], agents[f].opens[2], agents[f].opens[3], agents[f].opens[4]);
    end

    foreach (agents[f]) begin
      check(agents[f].full_seen > 0, $sformatf("fifo%0d: never filled", f));
      check(agents[f].max_rd_level == agents[f].depth, $sformatf(
            "fifo%0d: read side saw at most %0d of %0d", f, agents[f].max_rd_level, agents[f].depth
            ));
    end
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks >= MIN_CHECKS) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors, %0d checks (at least %0d needed)", errors, checks,
             MIN_CHECKS);
    end
    $finish;
  end

endmodule
