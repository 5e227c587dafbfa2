// =============================================================================
// ppr_capture.sv : on-chip capture clock controller of one tile
// =============================================================================
module ppr_capture
  import ppr_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    // Core side
    input  logic       core_clk,
    input  logic       core_rst_n,
    input  logic [1:0] pulses,
    input  logic [5:0] spacing,
    input  logic       start,
    input  logic       cancel,
    input  logic       scan_pulse_en,
    output logic       acked,
    output logic       idle,

    // Functional side
    input logic func_clk,
    input logic func_rst_n,

    // Tile clock, before the channel gates
    output logic tile_clk
);

  // Core cycles of the forced return after a cancel
  localparam int unsigned GRACE_CYCLES = 8;
  localparam int unsigned FORCE_CYCLES = 2;
  localparam int unsigned RETURN_CYCLES = GRACE_CYCLES + FORCE_CYCLES + 3;
  localparam int unsigned RETURN_W = $clog2(RETURN_CYCLES + 1);

  // Core cycles of the flush after a core reset
  localparam int unsigned WAKE_CYCLES = 3;
  localparam int unsigned WAKE_W = $clog2(WAKE_CYCLES + 1);

  typedef enum logic [2:0] {
    FUNC_IDLE       = 3'd0,
    FUNC_SWITCH_IN  = 3'd1,
    FUNC_TRAIN      = 3'd2,
    FUNC_SWITCH_OUT = 3'd3,
    FUNC_ACK        = 3'd4
  } func_state_e;

  // ---------------------------------------------------------------------------
  // Core side
  // ---------------------------------------------------------------------------
  logic                req_q;
  logic                flush_q;
  logic [   TAG_W-1:0] tag_q;
  logic                armed_q;
  logic                acked_q;
  logic                allow_q;
  logic [RETURN_W-1:0] return_q;
  logic [  WAKE_W-1:0] wake_q;
  logic                mux_run_q;
  logic                ack_q;
  logic [   TAG_W-1:0] ack_tag_q;
  logic                ack_synced;
  logic [   TAG_W-1:0] ack_tag_synced;
  logic                ack_match;
  logic                accept;
  logic                drop;

  // A stale acknowledge that carries the new tag by wrap-around is not taken
  // until the acknowledge has been seen low once.
  assign ack_match = ack_synced && ack_tag_synced == tag_q;
  assign accept    = req_q && armed_q && ack_match;
  assign drop      = req_q && cancel && !accept;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      req_q    <= 1'b0;
      tag_q    <= '0;
      armed_q  <= 1'b0;
      acked_q  <= 1'b0;
      allow_q  <= 1'b0;
      return_q <= '0;
    end else begin
      if (start) begin
        req_q   <= 1'b1;
        allow_q <= 1'b1;
        acked_q <= 1'b0;
        armed_q <= !ack_match;
      end else begin
        if (!ack_synced) begin
          armed_q <= 1'b1;
        end
        if (accept || drop) begin
          req_q   <= 1'b0;
          allow_q <= 1'b0;
          tag_q   <= tag_q + 1'b1;
        end
        if (accept) begin
          acked_q <= 1'b1;
        end
      end

      if (drop) begin
        return_q <= RETURN_W'(1);
      end else if (return_q != '0) begin
        return_q <= return_q == RETURN_W'(RETURN_CYCLES) ? '0 : return_q + 1'b1;
      end
    end
  end

  // Wake-up after a core reset
  // A reset that is low from power-up has no asserting edge, so a flop whose
  // clock does not run during it keeps its power-up state. The functional
  // side and the functional clock side of the mux are therefore reset once
  // more after the release, from the core clock alone.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wake_q <= WAKE_W'(WAKE_CYCLES);
    end else if (wake_q != '0) begin
      wake_q <= wake_q - 1'b1;
    end
  end

  // Functional side flush. A cancel holds the functional side in reset until
  // the forced return has ended. Without it a train stopped with its enable
  // set, by a functional clock that halted, would keep that enable and its
  // stale request, and the next request would pass core clock pulses or
  // resume the old train as soon as the functional clock ran again. The
  // flush is low during a core reset, so that it rises in the wake-up.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= drop || wake_q != '0 || (return_q != '0 && return_q != RETURN_W'(RETURN_CYCLES));
    end
  end

  // Forced return. The mux is held in reset for a few cycles after a grace
  // period, so it comes back to the core clock even when the functional clock
  // has stopped. Its reset state passes the core clock, so the reset asserted
  // by a core reset outside a capture leaves the tile clock untouched. The
  // flop changes on the falling edge, so a forced return never starts a core
  // clock pulse part way, and its release is timed against clk0 of the mux.
  // The wake-up releases the mux for one cycle and resets it again, which
  // leaves the scan clock running.
  //
  // The flop keeps its reset value at the first falling edge after the core
  // reset rises, so that release is given a whole core cycle of recovery in
  // the constraints. Half a cycle does not cover the reset tree of the block.
  always_ff @(negedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mux_run_q <= 1'b0;
    end else begin
      mux_run_q <= !(wake_q == WAKE_W'(WAKE_CYCLES) || wake_q == WAKE_W'(1)
          || (return_q > RETURN_W'(GRACE_CYCLES)
          && return_q <= RETURN_W'(GRACE_CYCLES + FORCE_CYCLES)));
    end
  end

  assign acked = acked_q;
  assign idle  = !req_q && return_q == '0 && wake_q == '0;

  ppr_sync_bit u_ack_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (ack_q),
      .q    (ack_synced)
  );

  for (genvar bit_index = 0; bit_index < TAG_W; bit_index++) begin : g_ack_tag_sync
    ppr_sync_bit u_sync (
        .clk  (core_clk),
        .rst_n(core_rst_n),
        .d    (ack_tag_q[bit_index]),
        .q    (ack_tag_synced[bit_index])
    );
  end

  // ---------------------------------------------------------------------------
  // Functional side
  // ---------------------------------------------------------------------------
  logic                    func_arst_n;
  logic                    func_rst_sync_n;
  logic                    req_synced;
  logic        [TAG_W-1:0] tag_synced;
  logic                    req_seen_q;
  logic        [TAG_W-1:0] tag_seen_q;
  logic                    request_live;
  logic                    withdrawn;
  func_state_e             state_q;
  logic                    func_sel_q;
  logic                    func_en_q;
  logic                    clk1_taken;
  logic        [      1:0] left_q;
  logic                    left_zero_q;
  logic        [      5:0] gap_q;
  logic                    gap_zero_q;
  logic        [      5:0] reload_q;
  logic                    train_done_q;

  assign func_arst_n = func_rst_n && !flush_q;

  ppr_reset_sync u_func_reset_sync (
      .clk   (func_clk),
      .arst_n(func_arst_n),
      .rst_n (func_rst_sync_n)
  );

  ppr_sync_bit u_req_sync (
      .clk  (func_clk),
      .rst_n(func_rst_sync_n),
      .d    (req_q),
      .q    (req_synced)
  );

  for (genvar bit_index = 0; bit_index < TAG_W; bit_index++) begin : g_tag_sync
    ppr_sync_bit u_sync (
        .clk  (func_clk),
        .rst_n(func_rst_sync_n),
        .d    (tag_q[bit_index]),
        .q    (tag_synced[bit_index])
    );
  end

  // The tag changes in the cycle the request drops, so a request is taken
  // only after two samples that agree.
  always_ff @(posedge func_clk or negedge func_rst_sync_n) begin
    if (!func_rst_sync_n) begin
      req_seen_q <= 1'b0;
      tag_seen_q <= '0;
    end else begin
      req_seen_q <= req_synced;
      tag_seen_q <= tag_synced;
    end
  end

  assign request_live = req_synced && req_seen_q && tag_synced == tag_seen_q;
  assign withdrawn    = !req_synced || tag_synced != ack_tag_q;

  // Pulses and spacing are static while a request is up, which covers the
  // cycle that loads them here. The gap reload holds the spacing less one, and
  // the two zero flags are loaded with their counters, so that the train
  // decisions wait on no compare.
  always_ff @(posedge func_clk or negedge func_rst_sync_n) begin
    if (!func_rst_sync_n) begin
      state_q      <= FUNC_IDLE;
      ack_tag_q    <= '0;
      ack_q        <= 1'b0;
      func_sel_q   <= 1'b0;
      func_en_q    <= 1'b0;
      left_q       <= '0;
      left_zero_q  <= 1'b1;
      gap_q        <= '0;
      gap_zero_q   <= 1'b1;
      reload_q     <= '0;
      train_done_q <= 1'b0;
    end else begin
      unique case (state_q)
        FUNC_IDLE: begin
          ack_q <= 1'b0;
          if (request_live) begin
            ack_tag_q    <= tag_synced;
            left_q       <= pulses;
            left_zero_q  <= pulses == '0;
            reload_q     <= spacing == '0 ? '0 : spacing - 1'b1;
            func_sel_q   <= 1'b1;
            train_done_q <= 1'b0;
            state_q      <= FUNC_SWITCH_IN;
          end
        end

        // The mux has let go of the core clock once it takes the select, so
        // the enable set here opens the gate for the next rising edge.
        FUNC_SWITCH_IN: begin
          if (withdrawn) begin
            func_sel_q <= 1'b0;
            state_q    <= FUNC_SWITCH_OUT;
          end else if (clk1_taken) begin
            func_en_q  <= 1'b1;
            gap_q      <= reload_q;
            gap_zero_q <= reload_q == '0;
            state_q    <= FUNC_TRAIN;
          end
        end

        // The enable is set one cycle ahead of each pulse. It drops at the
        // rising edge of the last pulse, where the gate latch is closed.
        FUNC_TRAIN: begin
          if (withdrawn || (gap_zero_q && left_zero_q)) begin
            func_en_q    <= 1'b0;
            func_sel_q   <= 1'b0;
            train_done_q <= !withdrawn;
            state_q      <= FUNC_SWITCH_OUT;
          end else if (gap_zero_q) begin
            func_en_q   <= 1'b1;
            left_q      <= left_q - 1'b1;
            left_zero_q <= left_q == 2'd1;
            gap_q       <= reload_q;
            gap_zero_q  <= reload_q == '0;
          end else begin
            func_en_q  <= 1'b0;
            gap_q      <= gap_q - 1'b1;
            gap_zero_q <= gap_q == 6'd1;
          end
        end

        // The acknowledge leaves only after the mux has let go of the
        // functional clock, so the core side finds its own clock back.
        FUNC_SWITCH_OUT: begin
          if (!clk1_taken) begin
            if (train_done_q && !withdrawn) begin
              ack_q   <= 1'b1;
              state_q <= FUNC_ACK;
            end else begin
              state_q <= FUNC_IDLE;
            end
          end
        end

        FUNC_ACK: begin
          if (withdrawn) begin
            ack_q   <= 1'b0;
            state_q <= FUNC_IDLE;
          end
        end

        default: begin
          state_q <= FUNC_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Clock switch and tile gate
  // ---------------------------------------------------------------------------
  // The mux resolves its select in both clock domains, so the select may be
  // formed from flops of either. The gate after it passes the scan pulse only
  // while no request is up, and the functional pulses only inside a train.
  // The train enable is cut by a cancel, because a functional clock that
  // stops between the enable and its pulse would otherwise let core clock
  // pulses through after the forced return. Select and enable count only
  // while the functional side is out of reset, because before their first
  // clock edge after power-up its flops can hold any value.
  logic mux_sel;
  logic mux_clk;
  logic gate_en;

  assign mux_sel = func_sel_q && allow_q && func_rst_sync_n;
  assign gate_en = (scan_pulse_en && !req_q && return_q == '0)
      || (func_en_q && allow_q && func_rst_sync_n);

  ppr_clock_mux #(
      .RESET_CLK0(1'b1)
  ) u_mux (
      .clk0      (core_clk),
      .clk1      (func_clk),
      .rst_n     (mux_run_q),
      .sel       (mux_sel),
      .clk_out   (mux_clk),
      .clk1_taken(clk1_taken)
  );

  ppr_clock_gate u_gate (
      .clk    (mux_clk),
      .en     (gate_en),
      .test_en(1'b0),
      .gclk   (tile_clk)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read resets as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_start_when_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) start |-> idle && !flush_q);

  a_no_scan_pulse_in_capture :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      scan_pulse_en |-> !req_q && return_q == '0);

  a_wake_resets :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      wake_q == WAKE_W'(1) |=> !func_rst_sync_n && !clk1_taken && !mux_sel && idle);

  a_mux_held_at_release :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      wake_q == WAKE_W'(WAKE_CYCLES) |-> !mux_run_q);

  a_tag_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) req_q |=> req_q -> $stable(tag_q));

  a_train_inside_switch :
  assert property (@(posedge func_clk) disable iff (!func_rst_sync_n) func_en_q |-> func_sel_q);
  assert property (@(posedge func_clk) disable iff (!func_rst_sync_n) gap_zero_q == (gap_q == '0));
  assert property (@(posedge func_clk) disable iff (!func_rst_sync_n) left_zero_q == (left_q == '0));

  a_ack_after_train :
  assert property (@(posedge func_clk) disable iff (!func_rst_sync_n) $rose(
      ack_q
  ) |-> !func_sel_q && !func_en_q && !clk1_taken);

  a_func_known :
  assert property (@(posedge func_clk) disable iff (!func_rst_sync_n) !$isunknown(
      {state_q, ack_q, func_sel_q, func_en_q}
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
