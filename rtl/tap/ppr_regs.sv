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

    // TAP resets apart: the pin alone, and a RESET of type TRST as executed
    input logic trst_n,
    input logic trst_request,

    // Pin TAP, in tck; pin_wr is held from the edge into Update-DR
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
  localparam int unsigned PIN_QUEUE_DEPTH = 4;
  localparam int unsigned COPY_QUEUE_DEPTH = 2;
  localparam int unsigned SEQ_BITS = 3;

  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef seq_t [NUM_WREGS-1:0] seqs_t;

  // A select past the writable registers stands for BYPASS and writes nothing
  function automatic logic writable(reg_sel_e sel);
    return 32'(sel) < NUM_WREGS;
  endfunction

  // seq counts the pin writes of each register, so the mirror can tell a
  // copy that predates its own pin write. Three bits do not wrap over the
  // four writes that can wait in the queue.
  typedef struct packed {
    reg_sel_e                 sel;
    seq_t                     seq;
    logic [REG_WORD_BITS-1:0] value;
  } pin_msg_t;

  // Every register, with marks on those written since the previous copy
  typedef struct packed {
    logic [NUM_WREGS-1:0] written;
    seqs_t                seq;
    reg_words_t           words;
  } copy_msg_t;

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  logic tck_core_rst_n;
  logic tck_tap_rst_n;
  logic tap_rst_core_n;
  logic trst_core_n;

  // Core reset of the TCK side, held until it has acted
  logic tck_hold_n_q;
  logic tck_side_open_q;

  ppr_reset_sync u_core_reset_in_tck (
      .clk   (tck),
      .arst_n(tck_hold_n_q),
      .rst_n (tck_core_rst_n)
  );

  ppr_reset_hold u_tck_side_hold (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .far_rst_n(tck_core_rst_n),
      .hold_n   (tck_hold_n_q),
      .far_ready(tck_side_open_q)
  );

  ppr_reset_sync u_tap_reset_in_tck (
      .clk   (tck),
      .arst_n(tap_rst_n),
      .rst_n (tck_tap_rst_n)
  );

  ppr_reset_sync u_tap_reset_in_core (
      .clk   (core_clk),
      .arst_n(tap_rst_n),
      .rst_n (tap_rst_core_n)
  );

  ppr_reset_sync u_trst_in_core (
      .clk   (core_clk),
      .arst_n(trst_n),
      .rst_n (trst_core_n)
  );

  // ---------------------------------------------------------------------------
  // TAP reset and Update-DR in the sender
  // ---------------------------------------------------------------------------
  // The mirror, the sender and the TCK side of the pin queue take the core
  // reset alone. They see the TAP reset and the Update-DR, which the TAP reset
  // clears asynchronously, only through the two flops below on the falling
  // edge of TCK, because flops that sampled either through logic could settle
  // apart and split a push. Each of the two may settle either way, so a write
  // whose update meets the reset is sent whole or dropped. The half period
  // resolves them before the rising edge.
  //
  // The hold follows the TAP reset synchronizer, so the mirror leaves a TAP
  // reset on the second rising edge of TCK after it ends. No Update-DR can come
  // that early.
  logic tap_hold_q;
  logic update_q;
  logic pin_update;

  always_ff @(negedge tck or negedge tck_core_rst_n) begin
    if (!tck_core_rst_n) begin
      tap_hold_q <= 1'b1;
      update_q   <= 1'b0;
    end else begin
      tap_hold_q <= !tck_tap_rst_n;
      update_q   <= pin_wr_valid;
    end
  end

  assign pin_update = update_q && !tap_hold_q;

  // ---------------------------------------------------------------------------
  // Queues between the domains
  // ---------------------------------------------------------------------------
  // The copy queue takes the core reset on both sides and proves its own
  // TCK side. The pin queue opens after the mirror, because its core side
  // must not read TCK pointers that have not been reset.
  localparam int unsigned PIN_LEVEL_BITS = $clog2(PIN_QUEUE_DEPTH) + 1;
  localparam int unsigned COPY_LEVEL_BITS = $clog2(COPY_QUEUE_DEPTH) + 1;

  logic                            pin_send_valid;
  logic                            pin_send_ready;
  pin_msg_t                        pin_send;
  logic                            pin_in_valid;
  logic                            pin_in_ready;
  pin_msg_t                        pin_in;
  logic                            copy_valid;
  logic                            copy_ready;
  copy_msg_t                       copy_send;
  logic                            back_valid;
  copy_msg_t                       back_in;
  logic      [ PIN_LEVEL_BITS-1:0] unused_pin_send_level;
  logic      [ PIN_LEVEL_BITS-1:0] unused_pin_in_level;
  logic      [COPY_LEVEL_BITS-1:0] unused_copy_level;
  logic      [COPY_LEVEL_BITS-1:0] unused_back_level;

  ppr_async_fifo #(
      .T    (pin_msg_t),
      .DEPTH(PIN_QUEUE_DEPTH)
  ) u_pin_queue (
      .wr_clk  (tck),
      .wr_rst_n(core_rst_n),
      .wr_valid(pin_send_valid),
      .wr_ready(pin_send_ready),
      .wr_data (pin_send),
      .wr_level(unused_pin_send_level),
      .rd_clk  (core_clk),
      .rd_rst_n(tck_side_open_q),
      .rd_valid(pin_in_valid),
      .rd_ready(pin_in_ready),
      .rd_data (pin_in),
      .rd_level(unused_pin_in_level)
  );

  ppr_async_fifo #(
      .T             (copy_msg_t),
      .DEPTH         (COPY_QUEUE_DEPTH),
      .HOLD_READ_SIDE(1'b1)
  ) u_copy_queue (
      .wr_clk  (core_clk),
      .wr_rst_n(core_rst_n),
      .wr_valid(copy_valid),
      .wr_ready(copy_ready),
      .wr_data (copy_send),
      .wr_level(unused_copy_level),
      .rd_clk  (tck),
      .rd_rst_n(core_rst_n),
      .rd_valid(back_valid),
      .rd_ready(1'b1),
      .rd_data (back_in),
      .rd_level(unused_back_level)
  );

  // ---------------------------------------------------------------------------
  // Mirror
  // ---------------------------------------------------------------------------
  // LINK survives a TAP reset, the test registers keep their reset values
  // while the hold lasts. A copy is not taken for a register whose pin write
  // waits or is on its way, because it holds an older value.
  logic  [REG_WORD_BITS-1:0] link_mirror_q;
  logic  [    NUM_WREGS-1:0] pin_dirty_q;
  seqs_t                     pin_seq_q;
  logic  [    NUM_WREGS-1:0] back_take;

  for (genvar index = 0; index < NUM_WREGS; index++) begin : g_take
    assign back_take[index] = back_valid && back_in.written[index] && !pin_dirty_q[index]
        && back_in.seq[index] == pin_seq_q[index]
        && !(pin_update && pin_wr.sel == reg_sel_e'(index));
  end

  always_ff @(posedge tck or negedge tck_core_rst_n) begin
    if (!tck_core_rst_n) begin
      link_mirror_q <= REG_WORDS_RESET[REG_LINK];
    end else if (pin_update && pin_wr.sel == REG_LINK) begin
      link_mirror_q <= pin_wr.value & REG_WRITE_MASK[REG_LINK];
    end else if (back_take[REG_LINK]) begin
      link_mirror_q <= back_in.words[REG_LINK];
    end
  end

  assign pin_words[REG_LINK] = link_mirror_q;

  for (genvar index = 1; index < NUM_WREGS; index++) begin : g_mirror
    logic [REG_WORD_BITS-1:0] mirror_q;

    always_ff @(posedge tck or negedge tck_core_rst_n) begin
      if (!tck_core_rst_n) begin
        mirror_q <= REG_WORDS_RESET[index];
      end else if (tap_hold_q) begin
        mirror_q <= REG_WORDS_RESET[index];
      end else if (pin_update && pin_wr.sel == reg_sel_e'(index)) begin
        mirror_q <= pin_wr.value & REG_WRITE_MASK[index];
      end else if (back_take[index]) begin
        mirror_q <= back_in.words[index];
      end
    end

    assign pin_words[index] = mirror_q;
  end

  // ---------------------------------------------------------------------------
  // Pin write sender
  // ---------------------------------------------------------------------------
  // A write enters the queue on its own Update-DR edge, because the host may
  // stop TCK in Run-Test/Idle right after it. A write that finds the queue
  // full is marked and sent once the core has taken one, which needs TCK. The
  // TAP reset drops the marks.
  logic     [NUM_WREGS-1:0] pin_wanted;
  logic                     pin_pick;
  reg_sel_e                 pin_pick_sel;

  always_comb begin
    pin_wanted = tap_hold_q ? '0 : pin_dirty_q;
    if (pin_update && writable(pin_wr.sel)) begin
      pin_wanted[pin_wr.sel] = 1'b1;
    end
    pin_pick_sel = REG_LINK;
    for (int index = NUM_WREGS - 1; index >= 0; index--) begin
      if (pin_wanted[index]) begin
        pin_pick_sel = reg_sel_e'(index);
      end
    end
  end

  assign pin_send_valid = pin_wanted != '0;
  assign pin_pick       = pin_send_valid && pin_send_ready;

  always_comb begin
    pin_send.sel   = pin_pick_sel;
    pin_send.seq   = '0;
    pin_send.value = '0;
    if (writable(pin_pick_sel)) begin
      pin_send.seq   = pin_seq_q[pin_pick_sel] + 1'b1;
      pin_send.value = pin_words[pin_pick_sel];
      if (pin_update && pin_wr.sel == pin_pick_sel) begin
        pin_send.value = pin_wr.value & REG_WRITE_MASK[pin_pick_sel];
      end
    end
  end

  always_ff @(posedge tck or negedge tck_core_rst_n) begin
    if (!tck_core_rst_n) begin
      pin_dirty_q <= '0;
    end else if (tap_hold_q) begin
      pin_dirty_q <= '0;
    end else begin
      for (int index = 0; index < NUM_WREGS; index++) begin
        if (pin_pick && pin_pick_sel == reg_sel_e'(index)) begin
          pin_dirty_q[index] <= 1'b0;
        end else if (pin_update && pin_wr.sel == reg_sel_e'(index)) begin
          pin_dirty_q[index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge tck or negedge tck_core_rst_n) begin
    if (!tck_core_rst_n) begin
      pin_seq_q <= '0;
    end else if (pin_pick && writable(pin_pick_sel)) begin
      pin_seq_q[pin_pick_sel] <= pin_send.seq;
    end
  end

  // ---------------------------------------------------------------------------
  // TAP reset request
  // ---------------------------------------------------------------------------
  // Each assertion of trst_n returns the test registers to reset once, at
  // the next grant. A RESET of type TRST is known in the core as it executes,
  // so it skips the synchronizers and is applied at the first grant from the
  // cycle of its request on. The executor holds every later record until that
  // grant.
  logic trst_level_n;
  logic trst_seen_n_q;
  logic tap_reset_pending_q;
  logic trst_request_q;
  logic tap_rst_level_n;
  logic tap_rst_seen_n_q;
  logic tap_rst_release;

  // The synchronized resets fall asynchronously, so they are sampled as
  // levels before their edges are taken.
  ppr_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_trst_level (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (trst_core_n),
      .q    (trst_level_n)
  );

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
      trst_seen_n_q       <= 1'b1;
      tap_rst_seen_n_q    <= 1'b1;
      tap_reset_pending_q <= 1'b0;
      trst_request_q      <= 1'b0;
    end else begin
      trst_seen_n_q    <= trst_level_n;
      tap_rst_seen_n_q <= tap_rst_level_n;
      if (trst_seen_n_q && !trst_level_n) begin
        tap_reset_pending_q <= 1'b1;
      end else if (reg_apply_grant) begin
        tap_reset_pending_q <= 1'b0;
      end
      if (reg_apply_grant) begin
        trst_request_q <= 1'b0;
      end else if (trst_request) begin
        trst_request_q <= 1'b1;
      end
    end
  end

  // The mirror is held by either reset, so its release follows both
  assign tap_rst_release = !tap_rst_seen_n_q && tap_rst_level_n;

  // ---------------------------------------------------------------------------
  // Pin write stage
  // ---------------------------------------------------------------------------
  // A pin write is applied from a copy of the queue's head, because the read
  // word is selected by the read pointer and its select fans out over every
  // register word. The copy is taken every cycle and counts one cycle after
  // the head was last taken, when it holds the new head. The write stays in
  // the queue until it is applied, so the queue still holds four.
  logic     pin_stage_valid_q;
  pin_msg_t pin_stage_q;
  logic     pin_valid;
  logic     pin_apply;

  assign pin_valid    = pin_stage_valid_q && pin_in_valid;
  assign pin_apply    = pin_valid && reg_apply_grant;
  assign pin_in_ready = pin_apply;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pin_stage_valid_q <= 1'b0;
    end else begin
      pin_stage_valid_q <= pin_in_valid && !pin_apply;
    end
  end

  always_ff @(posedge core_clk) begin
    pin_stage_q <= pin_in;
  end

  assign reg_apply_req = pin_valid || tap_reset_pending_q || trst_request_q;

  // ---------------------------------------------------------------------------
  // Master copy
  // ---------------------------------------------------------------------------
  // In one cycle a TAP reset applies first, then the pin write, then the
  // bridge write, so the bridge value stays. The bridge write comes late, so
  // each word takes it in the last select, and the selects are decoded per
  // word rather than indexed.
  reg_words_t                 words_q;
  reg_words_t                 words_next;
  logic       [NUM_WREGS-1:0] written;
  seqs_t                      applied_seq_q;
  seqs_t                      applied_seq_next;
  logic                       reset_apply;
  logic       [NUM_WREGS-1:0] pin_take;
  logic       [NUM_WREGS-1:0] bridge_take;

  assign reset_apply = (tap_reset_pending_q || trst_request_q || trst_request) && reg_apply_grant;

  for (genvar index = 0; index < NUM_WREGS; index++) begin : g_write
    logic [REG_WORD_BITS-1:0] held_next;

    assign pin_take[index]    = pin_apply && pin_stage_q.sel == reg_sel_e'(index);
    assign bridge_take[index] = bridge_wr_valid && bridge_wr.sel == reg_sel_e'(index);

    always_comb begin
      held_next = words_q[index];
      if (reset_apply && index != 0) begin
        held_next = REG_WORDS_RESET[index];
      end
      if (pin_take[index]) begin
        held_next = pin_stage_q.value & REG_WRITE_MASK[index];
      end
    end

    assign words_next[index] = bridge_take[index] ? bridge_wr.value & REG_WRITE_MASK[index] :
        held_next;
    assign applied_seq_next[index] = pin_take[index] ? pin_stage_q.seq : applied_seq_q[index];
    assign written[index] = (reset_apply && index != 0) || pin_take[index] || bridge_take[index];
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
  // Copy sender
  // ---------------------------------------------------------------------------
  // The newest values leave with the first free slot, so writes made while
  // the queue is full cost no extra copies.
  //
  // Copies that arrive while the mirror is held by a TAP reset are lost, so
  // every register is sent again when the reset ends. This waits until the
  // reset has been applied, so that the mirror keeps its reset values.
  logic [NUM_WREGS-1:0] changed_q;
  logic                 copy_push;

  assign copy_valid = changed_q != '0;
  assign copy_push  = copy_valid && copy_ready;
  assign copy_send  = '{written: changed_q, seq: applied_seq_q, words: words_q};

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      changed_q <= '0;
    end else if (tap_rst_release && !tap_reset_pending_q && !trst_request_q) begin
      changed_q <= '1;
    end else begin
      changed_q <= (copy_push ? '0 : changed_q) | written;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  // The refresh is skipped while the pin TAP may capture the snapshot, and a
  // skipped refresh is made up as soon as the hold ends.
  //
  // A hold counts only once it has been seen low after the core reset, because
  // the TCK side keeps its start value until TCK runs, and a hold left set
  // there would otherwise stop every refresh.
  logic                       hold_sync;
  logic                       hold_armed_q;
  logic                       hold_core;
  logic [SNAP_COUNT_BITS-1:0] snap_count_q;
  logic                       snap_due_q;
  logic                       refresh;

  ppr_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_hold_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (snap_hold),
      .q    (hold_sync)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hold_armed_q <= 1'b0;
    end else if (!hold_sync) begin
      hold_armed_q <= 1'b1;
    end
  end

  assign hold_core = hold_sync && hold_armed_q;

  assign refresh   = snap_due_q && !hold_core;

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
      {reg_apply_grant, bridge_wr_valid, pin_in_valid, pin_stage_valid_q}
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) reg_apply_grant |-> reg_apply_req);
  // The executor holds every record behind a RESET of type TRST until it is applied
  assert property (@(posedge core_clk) disable iff (!core_rst_n) trst_request |-> !trst_request_q);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      bridge_wr_valid |-> bridge_wr.sel inside {REG_LINK, REG_SCAN, REG_GROUP, REG_CAPTURE, REG_COMPARE});
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      pin_in_valid |-> pin_in.sel inside {REG_LINK, REG_SCAN, REG_GROUP, REG_CAPTURE, REG_COMPARE});
  assert property (@(posedge core_clk) disable iff (!core_rst_n) pin_valid |-> pin_stage_q == pin_in);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (words_q & ~REG_WRITE_MASK) == '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !tck_side_open_q |-> !pin_in_valid);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) hold_core |=> $stable(
      status_snap
  ));

  // Only a hold raised after the core reset delays a refresh
  logic hold_low_seen_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hold_low_seen_q <= 1'b0;
    end else if (!snap_hold) begin
      hold_low_seen_q <= 1'b1;
    end
  end

  a_hold_after_reset :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      snap_due_q && !refresh |-> hold_low_seen_q);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      pin_apply |-> pin_stage_q.seq != applied_seq_q[pin_stage_q.sel]);
  assert property (@(posedge tck) disable iff (!tck_core_rst_n) pin_update |-> !$isunknown(pin_wr));
  assert property (@(posedge tck) disable iff (!tck_core_rst_n) back_valid |-> !$isunknown(
      back_in
  ));
  assert property (@(posedge tck) disable iff (!tck_core_rst_n)
      (pin_words & ~REG_WRITE_MASK) == '0);

  // A pin write enters the queue whole, so its pointers agree and the core
  // applies only whole entries
  a_pin_queue_gray :
  assert property (@(posedge tck) disable iff (!u_pin_queue.wr_side_rst_n)
      u_pin_queue.wr_ptr_gray_q == (u_pin_queue.wr_ptr_q ^ (u_pin_queue.wr_ptr_q >> 1)));
  a_pin_entry_whole :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) pin_apply |-> writable(
      pin_stage_q.sel
  ) && (pin_stage_q.value & ~REG_WRITE_MASK[pin_stage_q.sel]) == '0);
  a_pin_send_whole :
  assert property (@(posedge tck) disable iff (!tck_core_rst_n) pin_pick |-> writable(
      pin_send.sel
  ) && (pin_send.value & ~REG_WRITE_MASK[pin_send.sel]) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
