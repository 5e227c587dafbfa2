// =============================================================================
// ppr_regs.sv : register file, core master copy and test clock mirror
// =============================================================================
module ppr_regs
  import ppr_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic tck,
    input logic tap_rst_n,

    // Pin TAP, in tck
    input  logic       pin_wr_valid,
    input  reg_wr_t    pin_wr,
    input  logic       snap_hold,
    output reg_words_t pin_words,

    // Bridge, applied at once
    input logic    bridge_wr_valid,
    input reg_wr_t bridge_wr,

    // Applied settings
    output regs_t      regs,
    output reg_words_t words,
    output logic       compare_clear,

    // Apply handshake with the executor
    output logic reg_apply_req,
    input  logic reg_apply_grant,

    // Snapshot sources and snapshot
    input  logic      [STATUS_BITS-1:0]                      status,
    input  logic      [  NUM_CHANS-1:0]                      cmp_fail,
    input  logic      [ NUM_GROUPS-1:0][FIRST_FAIL_BITS-1:0] cmp_first_fail,
    output logic      [STATUS_BITS-1:0]                      status_snap,
    output cmp_snap_t                                        compare_snap
);

  localparam int unsigned SNAP_PERIOD = 16;
  localparam int unsigned SNAP_COUNT_BITS = $clog2(SNAP_PERIOD);

  // A write crossing between the domains. seq is the write's parity per
  // register, so the mirror can tell a copy-back that predates its own pin
  // write.
  typedef struct packed {
    reg_sel_e                 sel;
    logic                     seq;
    logic [REG_WORD_BITS-1:0] value;
  } reg_msg_t;

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  logic tck_core_rst_n;
  logic mirror_rst_n;
  logic tap_rst_core_n;

  ppr_reset_sync u_core_reset_in_tck (
      .clk   (tck),
      .arst_n(core_rst_n),
      .rst_n (tck_core_rst_n)
  );

  ppr_reset_sync u_tap_reset_in_core (
      .clk   (core_clk),
      .arst_n(tap_rst_n),
      .rst_n (tap_rst_core_n)
  );

  assign mirror_rst_n = tck_core_rst_n && tap_rst_n;

  // ---------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------
  logic     pin_send_valid_q;
  logic     pin_send_valid;
  logic     pin_send_ready;
  reg_msg_t pin_send_q;
  reg_msg_t pin_send;
  logic     pin_in_valid;
  logic     pin_in_ready;
  reg_msg_t pin_in;
  logic     back_send_valid_q;
  logic     back_send_ready;
  reg_msg_t back_send_q;
  logic     back_in_valid;
  reg_msg_t back_in;

  ppr_sync_handshake #(
      .T(reg_msg_t)
  ) u_pin_write (
      .src_clk  (tck),
      .src_rst_n(tck_core_rst_n),
      .src_valid(pin_send_valid),
      .src_ready(pin_send_ready),
      .src_data (pin_send),
      .dst_clk  (core_clk),
      .dst_rst_n(core_rst_n),
      .dst_valid(pin_in_valid),
      .dst_ready(pin_in_ready),
      .dst_data (pin_in)
  );

  ppr_sync_handshake #(
      .T(reg_msg_t)
  ) u_copy_back (
      .src_clk  (core_clk),
      .src_rst_n(core_rst_n),
      .src_valid(back_send_valid_q),
      .src_ready(back_send_ready),
      .src_data (back_send_q),
      .dst_clk  (tck),
      .dst_rst_n(tck_core_rst_n),
      .dst_valid(back_in_valid),
      .dst_ready(1'b1),
      .dst_data (back_in)
  );

  // ---------------------------------------------------------------------------
  // Mirror
  // ---------------------------------------------------------------------------
  // LINK survives a TAP reset, the test registers return to their reset
  // values at once. A copy-back is dropped while a pin write of the same
  // register waits or is in flight, because it holds an older value.
  logic     [REG_WORD_BITS-1:0] link_mirror_q;
  logic     [    NUM_WREGS-1:0] pin_dirty_q;
  logic     [    NUM_WREGS-1:0] pin_seq_q;
  logic                         back_take;
  logic                         pin_pick;
  reg_sel_e                     pin_pick_sel;

  assign back_take = back_in_valid && !pin_dirty_q[back_in.sel]
      && back_in.seq == pin_seq_q[back_in.sel] && !(pin_wr_valid && pin_wr.sel == back_in.sel);

  always_ff @(posedge tck or negedge tck_core_rst_n) begin
    if (!tck_core_rst_n) begin
      link_mirror_q <= REG_WORDS_RESET[REG_LINK];
    end else if (pin_wr_valid && pin_wr.sel == REG_LINK) begin
      link_mirror_q <= pin_wr.value & REG_WRITE_MASK[REG_LINK];
    end else if (back_take && back_in.sel == REG_LINK) begin
      link_mirror_q <= back_in.value;
    end
  end

  assign pin_words[REG_LINK] = link_mirror_q;

  for (genvar index = 1; index < NUM_WREGS; index++) begin : g_mirror
    logic [REG_WORD_BITS-1:0] mirror_q;

    always_ff @(posedge tck or negedge mirror_rst_n) begin
      if (!mirror_rst_n) begin
        mirror_q <= REG_WORDS_RESET[index];
      end else if (pin_wr_valid && pin_wr.sel == reg_sel_e'(index)) begin
        mirror_q <= pin_wr.value & REG_WRITE_MASK[index];
      end else if (back_take && back_in.sel == reg_sel_e'(index)) begin
        mirror_q <= back_in.value;
      end
    end

    assign pin_words[index] = mirror_q;
  end

  // ---------------------------------------------------------------------------
  // Pin write sender
  // ---------------------------------------------------------------------------
  // A write that finds the crossing free starts it on its own Update-DR edge,
  // because the host may stop TCK in Run-Test/Idle right after it. A write
  // that finds the crossing busy is marked and sent on a later TCK edge.
  logic     [NUM_WREGS-1:0] pin_wanted;
  reg_msg_t                 pin_pick_msg;

  always_comb begin
    pin_wanted = pin_dirty_q;
    if (pin_wr_valid) begin
      pin_wanted[pin_wr.sel] = 1'b1;
    end
    pin_pick_sel = REG_LINK;
    for (int index = NUM_WREGS - 1; index >= 0; index--) begin
      if (pin_wanted[index]) begin
        pin_pick_sel = reg_sel_e'(index);
      end
    end
  end

  assign pin_pick = !pin_send_valid_q && pin_wanted != '0;

  always_comb begin
    pin_pick_msg.sel   = pin_pick_sel;
    pin_pick_msg.seq   = !pin_seq_q[pin_pick_sel];
    pin_pick_msg.value = pin_words[pin_pick_sel];
    if (pin_wr_valid && pin_wr.sel == pin_pick_sel) begin
      pin_pick_msg.value = pin_wr.value & REG_WRITE_MASK[pin_pick_sel];
    end
  end

  assign pin_send_valid = pin_send_valid_q || pin_pick;
  assign pin_send       = pin_send_valid_q ? pin_send_q : pin_pick_msg;

  always_ff @(posedge tck or negedge mirror_rst_n) begin
    if (!mirror_rst_n) begin
      pin_dirty_q <= '0;
    end else begin
      for (int index = 0; index < NUM_WREGS; index++) begin
        if (pin_pick && pin_pick_sel == reg_sel_e'(index)) begin
          pin_dirty_q[index] <= 1'b0;
        end else if (pin_wr_valid && pin_wr.sel == reg_sel_e'(index)) begin
          pin_dirty_q[index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge tck or negedge tck_core_rst_n) begin
    if (!tck_core_rst_n) begin
      pin_send_valid_q <= 1'b0;
      pin_seq_q        <= '0;
    end else if (pin_pick) begin
      pin_send_valid_q        <= 1'b1;
      pin_seq_q[pin_pick_sel] <= !pin_seq_q[pin_pick_sel];
    end else if (pin_send_ready) begin
      pin_send_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge tck) begin
    if (pin_pick) begin
      pin_send_q <= pin_pick_msg;
    end
  end

  // ---------------------------------------------------------------------------
  // TAP reset request
  // ---------------------------------------------------------------------------
  // Each assertion of the TAP reset, from trst_n or a RESET of type TRST,
  // returns the test registers to reset once, at the next grant.
  logic tap_rst_level_n;
  logic tap_rst_seen_n_q;
  logic tap_reset_pending_q;

  // The synchronized reset falls asynchronously, so it is sampled as a level
  // before its edge is taken.
  ppr_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_tap_reset_level (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (tap_rst_core_n),
      .q    (tap_rst_level_n)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tap_rst_seen_n_q    <= 1'b1;
      tap_reset_pending_q <= 1'b0;
    end else begin
      tap_rst_seen_n_q <= tap_rst_level_n;
      if (tap_rst_seen_n_q && !tap_rst_level_n) begin
        tap_reset_pending_q <= 1'b1;
      end else if (reg_apply_grant) begin
        tap_reset_pending_q <= 1'b0;
      end
    end
  end

  assign reg_apply_req = pin_in_valid || tap_reset_pending_q;
  assign pin_in_ready  = reg_apply_grant;

  // ---------------------------------------------------------------------------
  // Master copy
  // ---------------------------------------------------------------------------
  // In one cycle a TAP reset applies first, then the pin write, then the
  // bridge write, so the bridge value stays.
  reg_words_t                 words_q;
  reg_words_t                 words_next;
  logic       [NUM_WREGS-1:0] written;
  logic       [NUM_WREGS-1:0] applied_seq_q;
  logic       [NUM_WREGS-1:0] applied_seq_next;
  logic                       pin_apply;
  logic                       reset_apply;

  assign pin_apply   = pin_in_valid && reg_apply_grant;
  assign reset_apply = tap_reset_pending_q && reg_apply_grant;

  always_comb begin
    words_next       = words_q;
    applied_seq_next = applied_seq_q;
    written          = '0;
    if (reset_apply) begin
      for (int index = 1; index < NUM_WREGS; index++) begin
        words_next[index] = REG_WORDS_RESET[index];
        written[index]    = 1'b1;
      end
    end
    if (pin_apply) begin
      words_next[pin_in.sel]       = pin_in.value & REG_WRITE_MASK[pin_in.sel];
      applied_seq_next[pin_in.sel] = pin_in.seq;
      written[pin_in.sel]          = 1'b1;
    end
    if (bridge_wr_valid) begin
      words_next[bridge_wr.sel] = bridge_wr.value & REG_WRITE_MASK[bridge_wr.sel];
      written[bridge_wr.sel]    = 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      words_q       <= REG_WORDS_RESET;
      applied_seq_q <= '0;
      compare_clear <= 1'b0;
    end else begin
      words_q       <= words_next;
      applied_seq_q <= applied_seq_next;
      compare_clear <= written[REG_COMPARE];
    end
  end

  assign words = words_q;
  assign regs  = regs_of(words_q);

  // ---------------------------------------------------------------------------
  // Copy-back sender
  // ---------------------------------------------------------------------------
  // A register written again while its copy is in flight stays marked and is
  // sent once more, so the mirror always ends on the applied value.
  logic     [NUM_WREGS-1:0] back_dirty_q;
  logic                     back_pick;
  reg_sel_e                 back_pick_sel;

  always_comb begin
    back_pick_sel = REG_LINK;
    for (int index = NUM_WREGS - 1; index >= 0; index--) begin
      if (back_dirty_q[index]) begin
        back_pick_sel = reg_sel_e'(index);
      end
    end
  end

  assign back_pick = !back_send_valid_q && back_dirty_q != '0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      back_dirty_q      <= '0;
      back_send_valid_q <= 1'b0;
    end else begin
      for (int index = 0; index < NUM_WREGS; index++) begin
        if (written[index]) begin
          back_dirty_q[index] <= 1'b1;
        end else if (back_pick && back_pick_sel == reg_sel_e'(index)) begin
          back_dirty_q[index] <= 1'b0;
        end
      end
      if (back_pick) begin
        back_send_valid_q <= 1'b1;
      end else if (back_send_ready) begin
        back_send_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (back_pick) begin
      back_send_q <= '{
          sel: back_pick_sel,
          seq: applied_seq_q[back_pick_sel],
          value: words_q[back_pick_sel]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  // The refresh is skipped while the pin TAP may capture the snapshot, and a
  // skipped refresh is made up as soon as the hold ends.
  logic                       hold_core;
  logic [SNAP_COUNT_BITS-1:0] snap_count_q;
  logic                       snap_due_q;
  logic                       refresh;

  ppr_sync_bit u_hold_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (snap_hold),
      .q    (hold_core)
  );

  assign refresh = snap_due_q && !hold_core;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      snap_count_q <= '0;
      snap_due_q   <= 1'b1;
    end else begin
      snap_count_q <= snap_count_q + 1'b1;
      if (snap_count_q == SNAP_COUNT_BITS'(SNAP_PERIOD - 1)) begin
        snap_due_q <= 1'b1;
      end else if (refresh) begin
        snap_due_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      status_snap  <= '0;
      compare_snap <= '{first_fail: '1, fail: '0};
    end else if (refresh) begin
      status_snap  <= status;
      compare_snap <= '{first_fail: cmp_first_fail, fail: cmp_fail};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {reg_apply_grant, bridge_wr_valid, pin_in_valid}
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) reg_apply_grant |-> reg_apply_req);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      bridge_wr_valid |-> bridge_wr.sel inside {REG_LINK, REG_SCAN, REG_GROUP, REG_CAPTURE, REG_COMPARE});
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      pin_in_valid |-> pin_in.sel inside {REG_LINK, REG_SCAN, REG_GROUP, REG_CAPTURE, REG_COMPARE});
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (words_q & ~REG_WRITE_MASK) == '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) hold_core |=> $stable(
      status_snap
  ));
  assert property (@(posedge tck) disable iff (!mirror_rst_n) pin_wr_valid |-> !$isunknown(pin_wr));
  assert property (@(posedge tck) disable iff (!tck_core_rst_n)
      (pin_words & ~REG_WRITE_MASK) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
