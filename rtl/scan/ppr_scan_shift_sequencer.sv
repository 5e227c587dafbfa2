// =============================================================================
// ppr_scan_shift_sequencer.sv : scan sequencer, tile controls and channel clocks
// =============================================================================
module ppr_scan_shift_sequencer
  import ppr_pkg::*;
#(
    parameter  ppr_cfg_t    CFG        = CFG_BUILD,
    parameter  int unsigned FIFO_DEPTH = 8,
    localparam int unsigned PTR_W      = $clog2(FIFO_DEPTH)
) (
    input logic core_clk,
    input logic core_rst_n,

    // Tile functional clocks and train settings, read by the capture
    // controllers only, which a build may leave out
    // verilator lint_off UNUSEDSIGNAL
    input logic [NUM_GROUPS-1:0] func_clk,
    input logic [NUM_GROUPS-1:0] func_rst_n,
    input logic [           1:0] pulses,
    input logic [           5:0] spacing,
    // verilator lint_on UNUSEDSIGNAL

    // Settings, static while a SCAN is in flight
    input logic [            3:0]                  divider,
    input logic [            3:0]                  se_settle,
    input logic [           11:0]                  timeout,
    input logic [ NUM_GROUPS-1:0][GROUP_CHANS-1:0] entry,
    input logic [GROUP_CHANS-1:0]                  bcast,
    input logic [ NUM_GROUPS-1:0]                  group_set,

    // Shift FIFO
    input  logic [      PTR_W:0] fifo_count,
    input  logic [NUM_CHANS-1:0] head_data,
    input  logic                 head_last,
    input  logic                 draining,
    output logic                 pop,
    output logic                 drain,

    // SCAN at the head of the queue, its job accepted
    input  logic                  scan_valid,
    input  logic [           7:0] scan_id,
    input  logic [NUM_GROUPS-1:0] scan_tiles,
    input  logic                  scan_capture,
    input  logic                  scan_shift,
    input  logic                  scan_update,
    input  logic [          31:0] scan_cycles,
    input  logic                  scan_job_done,
    output logic                  scan_done,

    // Capture state for the outcome report
    output logic                  plan_tick,
    output logic                  apply_tick,
    output logic                  waiting,
    output logic [NUM_GROUPS-1:0] plan_start,
    output logic [NUM_GROUPS-1:0] cap_missing,
    output logic                  abandon,
    output logic                  ok,
    output logic                  abandoned,

    // Chains and tiles
    output logic                  sample,
    output logic                  shift_active,
    output logic [ NUM_CHANS-1:0] chan_clk,
    output logic [ NUM_CHANS-1:0] chan_scan_in,
    output logic [NUM_GROUPS-1:0] tile_scan_en,
    output logic [NUM_GROUPS-1:0] tile_scan_update,

    output logic idle
);

  localparam int unsigned SHIFT_W = $clog2(MAX_PAYLOAD_FRAMES * COL_BITS) + 1;
  localparam int unsigned DIV_W = 4;
  localparam int unsigned TIMER_W = 12;

  typedef enum logic [2:0] {
    SEQ_IDLE   = 3'd0,
    SEQ_LOW    = 3'd1,
    SEQ_HIGH   = 3'd2,
    SEQ_SHIFT  = 3'd3,
    SEQ_WAIT   = 3'd4,
    SEQ_RETURN = 3'd5
  } seq_state_e;

  // ---------------------------------------------------------------------------
  // Scan clock phase
  // ---------------------------------------------------------------------------
  // A scan cycle is D core cycles, phase 0 to D-1. Every output changes at
  // the core edge that opens phase 0, chan_clk rises at the edge that opens
  // phase 1, and the next scan cycle is planned in phase D-2.
  logic [DIV_W-1:0] div_last;
  logic [DIV_W-1:0] phase_q;

  assign div_last   = divider < DIV_W'(2) ? DIV_W'(1) : divider - 1'b1;
  assign plan_tick  = phase_q == div_last - 1'b1;
  assign apply_tick = phase_q >= div_last;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= apply_tick ? '0 : phase_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  // One step per scan cycle plans the next one: SE low and its settle, the
  // capture pulse, SE high and its settle, then the shifts. The update of a
  // SCAN is owed to the scan cycle after its last edge, which carries no
  // edge of its own but may already hold the next SCAN's SE low.
  seq_state_e                  state_q;
  seq_state_e                  state_d;
  seq_state_e                  state_now;
  logic       [     DIV_W-1:0] settle_q;
  logic       [     DIV_W-1:0] settle_d;
  logic       [     DIV_W-1:0] settle_now;
  logic       [   SHIFT_W-1:0] shifts_q;
  logic       [   SHIFT_W-1:0] shifts_d;
  logic       [   SHIFT_W-1:0] shifts_now;
  logic       [   SHIFT_W-1:0] shifts_less;
  logic                        shifts_one;
  logic       [   SHIFT_W-1:0] cycles_less;
  logic       [   SHIFT_W-1:0] held_less_q;
  logic                        start_open;
  logic                        last_shift_ok;
  logic                        done_at_start;
  logic                        done_held;
  logic                        upd_owed_q;
  logic                        upd_owed_d;
  logic       [NUM_GROUPS-1:0] upd_tiles_q;
  logic                        start;
  logic                        done;
  logic       [NUM_GROUPS-1:0] cur_tiles;

  // Capture handshakes
  logic       [NUM_GROUPS-1:0] cap_acked;
  logic       [NUM_GROUPS-1:0] cap_idle;
  logic       [   TIMER_W-1:0] timer_q;
  logic       [   TIMER_W-1:0] timer_d;
  logic       [   TIMER_W-1:0] timeout_eff;
  logic                        ok_q;
  logic                        ok_d;
  logic                        abandoned_q;
  logic                        abandoned_d;
  logic                        abandon_d;
  logic                        drain_d;
  logic                        window_d;
  logic       [NUM_GROUPS-1:0] start_d;
  logic       [NUM_GROUPS-1:0] cancel_d;

  // Plan of the next scan cycle
  logic                        plan_shift_q;
  logic                        plan_capture_q;
  logic                        plan_last_q;
  logic       [           7:0] plan_id_q;
  logic       [NUM_GROUPS-1:0] plan_se_low_q;
  logic       [NUM_GROUPS-1:0] plan_upd_q;
  logic                        plan_window_q;
  logic       [NUM_GROUPS-1:0] plan_start_q;
  logic       [NUM_GROUPS-1:0] plan_cancel_q;
  logic                        shift_d;
  logic                        capture_d;
  logic                        last_d;
  logic       [NUM_GROUPS-1:0] se_low_d;
  logic       [NUM_GROUPS-1:0] upd_d;

  // The tiles of the SCAN come with its queue entry
  assign cur_tiles   = scan_tiles;
  assign timeout_eff = timeout == '0 ? TIMER_W'(1) : timeout;
  assign cap_missing = cur_tiles & ~cap_acked;

  // Both counts less one are formed ahead of the start decision. The held
  // count less one is a register of its own, taken in the cycle after each
  // plan, because a subtractor on each side of the start select is shared by
  // synthesis into one behind it. A plan never follows a plan in the next
  // cycle while a SCAN is in flight.
  assign cycles_less = SHIFT_W'(scan_cycles) - 1'b1;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      held_less_q <= '1;
    end else begin
      held_less_q <= shifts_q - 1'b1;
    end
  end

  // Start and done
  // The late scan_valid only joins the end of done. Done is either that of a
  // SCAN starting, or that of the SCAN in flight, which reads registers only.
  // An update alone waits out an update already owed, to keep the two apart.
  assign start_open = state_q == SEQ_IDLE
      && !(upd_owed_q && !scan_capture && !scan_shift && scan_update);
  assign start = start_open && scan_valid;
  assign last_shift_ok = !upd_owed_q && fifo_count != '0 && scan_job_done;
  assign done_at_start = !scan_capture && (!scan_shift || (last_shift_ok && scan_cycles == 32'd1));
  assign done_held = (settle_q >= se_settle && scan_job_done
      && ((state_q == SEQ_HIGH && !scan_shift)
          || (state_q == SEQ_RETURN && cap_idle == '1 && !draining)))
      || ((state_q == SEQ_SHIFT
          || (state_q == SEQ_HIGH && settle_q >= se_settle && scan_shift && scan_job_done))
          && last_shift_ok && shifts_q == SHIFT_W'(1));
  assign done = (start && done_at_start) || done_held;

  // The counts of an idle sequencer are free, so they are loaded from the
  // head whether a SCAN starts or not, and start stays off their selects.
  always_comb begin
    state_now   = state_q;
    settle_now  = settle_q;
    shifts_now  = shifts_q;
    shifts_less = held_less_q;
    shifts_one  = shifts_q == SHIFT_W'(1);
    if (state_q == SEQ_IDLE) begin
      settle_now  = '0;
      shifts_now  = SHIFT_W'(scan_cycles);
      shifts_less = cycles_less;
      shifts_one  = scan_cycles == 32'd1;
    end
    if (start) begin
      if (scan_capture) begin
        state_now = SEQ_LOW;
      end else if (scan_shift) begin
        state_now = SEQ_SHIFT;
      end
    end
    if (state_now == SEQ_HIGH && settle_now >= se_settle && scan_shift && scan_job_done) begin
      state_now = SEQ_SHIFT;
    end

    state_d     = state_now;
    settle_d    = settle_now;
    shifts_d    = shifts_now;
    upd_owed_d  = 1'b0;
    shift_d     = 1'b0;
    capture_d   = 1'b0;
    last_d      = 1'b0;
    se_low_d    = plan_se_low_q;
    upd_d       = upd_owed_q ? upd_tiles_q : '0;
    timer_d     = timer_q;
    ok_d        = ok_q;
    abandoned_d = abandoned_q;
    abandon_d   = 1'b0;
    drain_d     = 1'b0;
    window_d    = 1'b0;
    start_d     = '0;
    cancel_d    = '0;

    // No capture and no shift: only an update, if any
    if (start && !scan_capture && !scan_shift) begin
      if (scan_update) begin
        upd_owed_d = 1'b1;
      end
    end

    unique case (state_now)
      SEQ_LOW: begin
        se_low_d = plan_se_low_q | cur_tiles;
        if (settle_now < se_settle) begin
          settle_d = settle_now + 1'b1;
        end else if (CFG.has_capture) begin
          // The request may go out under an owed update, because its
          // pulses follow the update strobe by several functional cycles.
          start_d  = cur_tiles;
          window_d = 1'b1;
          timer_d  = TIMER_W'(1);
          state_d  = SEQ_WAIT;
        end else if (!upd_owed_q) begin
          capture_d = 1'b1;
          state_d   = SEQ_HIGH;
          settle_d  = '0;
          if (!scan_shift && scan_update) begin
            upd_owed_d = 1'b1;
          end
        end
      end
      SEQ_WAIT: begin
        se_low_d = plan_se_low_q | cur_tiles;
        window_d = 1'b1;
        if (cap_missing == '0) begin
          // SE rises in the next scan cycle, which counts as the first one
          // of its settle.
          se_low_d = plan_se_low_q & ~cur_tiles;
          window_d = 1'b0;
          ok_d     = 1'b1;
          settle_d = DIV_W'(1);
          state_d  = SEQ_HIGH;
          if (!scan_shift && scan_update) begin
            upd_owed_d = 1'b1;
          end
        end else if (timer_q >= timeout_eff) begin
          se_low_d    = plan_se_low_q & ~cur_tiles;
          cancel_d    = cap_missing;
          abandoned_d = 1'b1;
          abandon_d   = 1'b1;
          drain_d     = scan_shift;
          settle_d    = DIV_W'(1);
          state_d     = SEQ_RETURN;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end
      SEQ_RETURN: begin
        se_low_d = plan_se_low_q & ~cur_tiles;
        window_d = 1'b1;
        if (settle_now < se_settle) begin
          settle_d = settle_now + 1'b1;
        end else if (cap_idle == '1 && !draining && scan_job_done) begin
          window_d = 1'b0;
          state_d  = SEQ_IDLE;
        end
      end
      SEQ_HIGH: begin
        // Reached with the settle pending, or settled in a SCAN without shifts
        se_low_d = plan_se_low_q & ~cur_tiles;
        if (settle_now < se_settle) begin
          settle_d = settle_now + 1'b1;
        end else if (scan_job_done) begin
          state_d = SEQ_IDLE;
        end
      end
      SEQ_SHIFT: begin
        se_low_d = plan_se_low_q & ~cur_tiles;
        if (!upd_owed_q && fifo_count != '0 && scan_job_done) begin
          shift_d  = 1'b1;
          shifts_d = shifts_less;
          if (shifts_one) begin
            last_d  = 1'b1;
            state_d = SEQ_IDLE;
            if (scan_update) begin
              upd_owed_d = 1'b1;
            end
          end
        end
      end
      default: begin
      end
    endcase
  end

  assign scan_done = plan_tick && done;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      timer_q     <= '0;
      ok_q        <= 1'b0;
      abandoned_q <= 1'b0;
    end else if (plan_tick) begin
      timer_q     <= timer_d;
      ok_q        <= ok_d && !done;
      abandoned_q <= abandoned_d && !done;
    end
  end

  assign waiting    = state_q == SEQ_WAIT;
  assign plan_start = plan_start_q;
  assign abandon    = abandon_d;
  assign drain      = drain_d;
  assign ok         = ok_q;
  assign abandoned  = abandoned_q;

  // The owed tiles are read only while an update is owed, and every plan
  // that owes one takes the tiles of its SCAN, so they load on every plan
  // and no late select reaches them.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q        <= SEQ_IDLE;
      settle_q       <= '0;
      shifts_q       <= '0;
      upd_owed_q     <= 1'b0;
      upd_tiles_q    <= '0;
      plan_shift_q   <= 1'b0;
      plan_capture_q <= 1'b0;
      plan_last_q    <= 1'b0;
      plan_id_q      <= '0;
      plan_se_low_q  <= '0;
      plan_upd_q     <= '0;
      plan_window_q  <= 1'b0;
      plan_start_q   <= '0;
      plan_cancel_q  <= '0;
    end else if (plan_tick) begin
      state_q        <= state_d;
      settle_q       <= settle_d;
      shifts_q       <= shifts_d;
      upd_owed_q     <= upd_owed_d;
      upd_tiles_q    <= cur_tiles;
      plan_shift_q   <= shift_d;
      plan_capture_q <= capture_d;
      plan_last_q    <= last_d;
      plan_id_q      <= scan_id;
      plan_se_low_q  <= se_low_d;
      plan_upd_q     <= upd_d;
      plan_window_q  <= window_d;
      plan_start_q   <= start_d;
      plan_cancel_q  <= cancel_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Scan cycle outputs
  // ---------------------------------------------------------------------------
  logic [ NUM_CHANS-1:0] plan_sel;
  logic [NUM_GROUPS-1:0] plan_tiles;
  logic [ NUM_CHANS-1:0] chan_en_q;
  logic                  chan_any_q;
  logic [ NUM_CHANS-1:0] scan_in_q;
  logic [NUM_GROUPS-1:0] se_low_q;
  logic [NUM_GROUPS-1:0] upd_q;
  logic                  shift_active_q;
  logic                  sample_q;

  ppr_scan_select u_plan_select (
      .id       (plan_id_q),
      .entry    (entry),
      .bcast    (bcast),
      .group_set(group_set),
      .sel      (plan_sel),
      .tiles    (plan_tiles)
  );

  assign pop = apply_tick && plan_shift_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chan_en_q      <= '0;
      chan_any_q     <= 1'b0;
      scan_in_q      <= '0;
      se_low_q       <= '0;
      upd_q          <= '0;
      shift_active_q <= 1'b0;
      sample_q       <= 1'b0;
    end else begin
      if (apply_tick) begin
        chan_en_q      <= plan_shift_q || plan_capture_q || plan_window_q ? plan_sel : '0;
        chan_any_q     <= plan_shift_q || plan_capture_q;
        se_low_q       <= plan_se_low_q;
        upd_q          <= plan_upd_q;
        shift_active_q <= plan_shift_q;
      end
      if (pop) begin
        scan_in_q <= head_data & plan_sel;
      end
      // The strobe is high in phase 0 of a shift cycle, so chan_scan_out is
      // taken at the core edge that raises chan_clk for that shift. The chain
      // changes its output only after that edge, and the bit it holds was
      // launched by the shift edge before, at least a scan period earlier.
      sample_q <= pop;
    end
  end

  assign sample           = sample_q;
  assign shift_active     = shift_active_q;
  assign chan_scan_in     = scan_in_q;
  assign tile_scan_en     = ~se_low_q;
  assign tile_scan_update = upd_q;

  // ---------------------------------------------------------------------------
  // Clock gates
  // ---------------------------------------------------------------------------
  // The scan clock pulses at the edge opening phase 1 of a scan cycle with an
  // edge. The channel enables change at the edge opening phase 0, while the
  // scan clock is low, so a channel gets whole pulses or none. With capture
  // controllers every tile has its own scan clock gate behind its clock
  // switch, and the channel enables hold still over the whole capture.
  logic scan_pulse_en;

  assign scan_pulse_en = chan_any_q && phase_q == '0;

  if (CFG.has_capture) begin : g_capture
    logic [NUM_GROUPS-1:0] tile_clk;

    for (genvar tile = 0; tile < NUM_GROUPS; tile++) begin : g_tile
      ppr_capture u_capture (
          .core_clk     (core_clk),
          .core_rst_n   (core_rst_n),
          .pulses       (pulses),
          .spacing      (spacing),
          .start        (apply_tick && plan_start_q[tile]),
          .cancel       (apply_tick && plan_cancel_q[tile]),
          .scan_pulse_en(scan_pulse_en),
          .acked        (cap_acked[tile]),
          .idle         (cap_idle[tile]),
          .func_clk     (func_clk[tile]),
          .func_rst_n   (func_rst_n[tile]),
          .tile_clk     (tile_clk[tile])
      );
    end

    for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_chan
      ppr_clock_gate u_gate (
          .clk    (tile_clk[chan/GROUP_CHANS]),
          .en     (chan_en_q[chan]),
          .test_en(1'b0),
          .gclk   (chan_clk[chan])
      );
    end
  end else begin : g_scan_clock
    logic scan_clk;

    assign cap_acked = '0;
    assign cap_idle  = '1;

    ppr_clock_gate u_scan_gate (
        .clk    (core_clk),
        .en     (scan_pulse_en),
        .test_en(1'b0),
        .gclk   (scan_clk)
    );

    for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_chan
      ppr_clock_gate u_gate (
          .clk    (scan_clk),
          .en     (chan_en_q[chan]),
          .test_en(1'b0),
          .gclk   (chan_clk[chan])
      );
    end
  end

  assign idle = state_q == SEQ_IDLE && !upd_owed_q && !plan_shift_q && !plan_capture_q
      && plan_se_low_q == '0 && plan_upd_q == '0 && !chan_any_q && se_low_q == '0
      && upd_q == '0 && fifo_count == '0 && !sample_q && !plan_window_q && chan_en_q == '0
      && plan_start_q == '0 && plan_cancel_q == '0 && cap_idle == '1 && !draining;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [   SHIFT_W-1:0] shifts_seen_q;
  logic                  apply_before_q;
  logic [ NUM_CHANS-1:0] chan_en_before_q;
  logic [ NUM_CHANS-1:0] scan_in_before_q;
  logic [NUM_GROUPS-1:0] se_low_before_q;
  logic [NUM_GROUPS-1:0] upd_before_q;
  logic                  sel_known;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shifts_seen_q <= '0;
    end else if (plan_tick && shift_d) begin
      shifts_seen_q <= last_d ? '0 : shifts_seen_q + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    apply_before_q   <= apply_tick;
    chan_en_before_q <= chan_en_q;
    scan_in_before_q <= scan_in_q;
    se_low_before_q  <= se_low_q;
    upd_before_q     <= upd_q;
  end

  assign sel_known = !$isunknown(plan_sel);

  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  // Every SCAN takes exactly Cycle-Count vectors, its last one tagged.
  // Done ends the SCAN in flight, or a SCAN that starts and ends at once
  a_done_ends_scan :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      plan_tick |-> done == (state_d == SEQ_IDLE && (state_q != SEQ_IDLE || start)));

  a_held_less :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      plan_tick && state_q != SEQ_IDLE |-> held_less_q == shifts_q - 1'b1);

  a_exact_shift_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      plan_tick && last_d |-> shifts_seen_q + 1'b1 == SHIFT_W'(scan_cycles));

  a_last_vector_matches :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) pop |-> head_last == plan_last_q);

  a_cycles_in_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      start && scan_shift |-> scan_cycles != '0
          && scan_cycles <= 32'(MAX_PAYLOAD_FRAMES * COL_BITS));

  // Clock enables, scan data and tile controls move only at scan cycle
  // boundaries.
  a_enable_at_boundary :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      chan_en_q !== chan_en_before_q |-> apply_before_q);

  a_data_at_boundary :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      scan_in_q !== scan_in_before_q |-> apply_before_q);

  a_tiles_at_boundary :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      se_low_q !== se_low_before_q || upd_q !== upd_before_q |-> apply_before_q);

  // Two updates of one tile are separated by a cycle with the strobe low.
  a_updates_apart :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      apply_tick |-> (upd_q & plan_upd_q) == '0);

  a_no_edge_under_update :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) chan_any_q |-> upd_q == '0);

  // The scan outputs are sampled at the edge of every shift and of no
  // other pulse.
  a_sample_at_shift_edge :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      sample_q == (scan_pulse_en && shift_active_q));

  a_scan_selects :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      start && (scan_capture || scan_shift) |-> cur_tiles != '0);

  a_capture_build :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      CFG.has_capture ? !plan_capture_q : state_q != SEQ_WAIT && state_q != SEQ_RETURN);

  a_no_scan_edge_in_capture :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) chan_any_q |-> cap_idle == '1);

  a_select_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      plan_shift_q || plan_capture_q |-> sel_known && plan_tiles != '0);

  // Each vector taken gives one shift edge in the next scan cycle, on the
  // selected channels only and with its own bits, and no shift edge comes
  // without a vector.
  logic [NUM_CHANS-1:0] vector_sel_q;
  logic [NUM_CHANS-1:0] vector_data_q;
  logic                 popped_q;

  always_ff @(posedge core_clk) begin
    vector_sel_q  <= plan_sel;
    vector_data_q <= head_data & plan_sel;
    popped_q      <= pop;
  end

  a_vector_edge :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      popped_q |-> scan_pulse_en && shift_active_q && chan_en_q == vector_sel_q
          && chan_scan_in == vector_data_q);

  a_edge_has_vector :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      scan_pulse_en && shift_active_q |-> popped_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
