// =============================================================================
// ppr_cmd.sv : command and target control
// =============================================================================
module ppr_cmd
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG           = CFG_BUILD,
    parameter type      frame_t       = frm_t,
    parameter type      forward_t     = fwd_word_t,
    parameter type      record_wr_t   = rec_wr_t,
    parameter type      record_t      = rec_beat_t,
    parameter type      descriptor_t  = scan_desc_t,
    parameter type      column_word_t = colword_t,
    parameter type      table_wr_t    = chsel_wr_t,
    parameter type      job_t         = scan_job_t,
    parameter type      response_t    = resp_col_t
) (
    input  logic                core_clk,
    input  logic                core_rst_n,
    input  frame_t              frm,
    input  logic         [ 1:0] frm_stray,
    input  logic                frm_loss,
    output forward_t            fwd,
    output logic                rec_wr_valid,
    output record_wr_t          rec_wr,
    output verdict_t            verdict,
    input  logic                buffer_overflow,
    input  logic                rec_valid,
    input  record_t             rec,
    output logic                rec_ready,
    output logic                scan_desc_valid,
    output descriptor_t         scan_desc,
    input  logic                scan_desc_ready,
    output logic                payload_valid,
    output column_word_t        payload,
    input  logic                payload_ready,
    output logic                chsel_valid,
    output table_wr_t           chsel,
    input  sel_count_t          sel_count,
    input  logic                scan_idle,
    input  logic                capture_done,
    input  logic                scan_abandon,
    output logic                bridge_job_valid,
    output job_t                bridge_job,
    input  logic                bridge_job_ready,
    output logic                bridge_pay_valid,
    output column_word_t        bridge_pay,
    input  logic                bridge_pay_ready,
    input  logic                bridge_idle,
    // Only the layout fields are read here, the rest belong to other units
    // verilator lint_off UNUSEDSIGNAL
    input  regs_t               regs,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                reg_apply_req,
    output logic                reg_apply_grant,
    output logic                resp_valid,
    output response_t           resp,
    input  logic                resp_ready,
    output logic                error_word,
    output logic                tap_reset_valid,
    output logic                tap_reset_trst,
    input  logic                raw_active,
    output logic                selected,
    output logic         [15:0] target_id,
    output logic                error_hold,
    output logic                desel_pending,
    output logic                format_error
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Cycles from a good verdict until its record can show at the RX buffer
  // output, so that a record still on its way counts as pending.
  localparam int unsigned RECORD_LATENCY = 16;
  localparam int unsigned LATENCY_W = $clog2(RECORD_LATENCY + 1);
  localparam int unsigned PENDING_W = 4;
  // CLEAR markers between ingress and the executor, at most one per column of
  // the RX buffer and one per beat of the prefetch and executor FIFOs
  localparam int unsigned MAX_CLEARS = 32'(CFG.rx_buffer_words) * WORD_COLS + 32'(CFG.prefetch_words) + 64;
  localparam int unsigned CLEARS_W = $clog2(MAX_CLEARS + 1);

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  logic [1:0] ingress_error_words;
  logic [1:0] ingress_format_errors;
  logic       good_record;
  logic       hold_set;
  logic       clear_seen;

  ppr_cmd_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .frm            (frm),
      .frm_stray      (frm_stray),
      .frm_loss       (frm_loss),
      .fwd            (fwd),
      .rec_wr_valid   (rec_wr_valid),
      .rec_wr         (rec_wr),
      .verdict        (verdict),
      .buffer_overflow(buffer_overflow),
      .error_words    (ingress_error_words),
      .format_errors  (ingress_format_errors),
      .good_record    (good_record),
      .hold_set       (hold_set),
      .clear_seen     (clear_seen),
      .selected       (selected),
      .target_id      (target_id)
  );

  // ---------------------------------------------------------------------------
  // Executor
  // ---------------------------------------------------------------------------
  logic layout_error;
  logic abandon_error;
  logic exec_error;
  logic fail_mark;
  logic clear_mark;
  logic exec_busy;

  ppr_cmd_exec #(
      .CFG(CFG)
  ) u_exec (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .rec_valid       (rec_valid),
      .rec             (rec),
      .rec_ready       (rec_ready),
      .scan_desc_valid (scan_desc_valid),
      .scan_desc       (scan_desc),
      .scan_desc_ready (scan_desc_ready),
      .payload_valid   (payload_valid),
      .payload         (payload),
      .payload_ready   (payload_ready),
      .chsel_valid     (chsel_valid),
      .chsel           (chsel),
      .sel_count       (sel_count),
      .scan_idle       (scan_idle),
      .capture_done    (capture_done),
      .scan_abandon    (scan_abandon),
      .bridge_job_valid(bridge_job_valid),
      .bridge_job      (bridge_job),
      .bridge_job_ready(bridge_job_ready),
      .bridge_pay_valid(bridge_pay_valid),
      .bridge_pay      (bridge_pay),
      .bridge_pay_ready(bridge_pay_ready),
      .bridge_idle     (bridge_idle),
      .reg_apply_req   (reg_apply_req),
      .reg_apply_grant (reg_apply_grant),
      .ilv             (regs.ilv),
      .round_bits      (regs.round_bits),
      .group_set       (regs.group_set),
      .compare_mode    (regs.compare_mode),
      .resp_valid      (resp_valid),
      .resp            (resp),
      .resp_ready      (resp_ready),
      .tap_reset_valid (tap_reset_valid),
      .tap_reset_trst  (tap_reset_trst),
      .raw_active      (raw_active),
      .error_hold      (error_hold),
      .layout_error    (layout_error),
      .abandon_error   (abandon_error),
      .fail_mark       (fail_mark),
      .clear_mark      (clear_mark),
      .busy            (exec_busy)
  );

  // ---------------------------------------------------------------------------
  // Error word
  // ---------------------------------------------------------------------------
  // One ERROR word goes out per CLEAR interval of the stream that holds an
  // error. An error that the executor finds while it still works on the
  // interval that ingress is in joins the ingress hold. One found in an older
  // interval waits for the end of that interval, because a FAIL marker ahead
  // of its CLEAR marker means that ingress has already sent the word.
  logic [CLEARS_W-1:0] clears_q;
  logic                current_interval;
  logic                deferred_q;
  logic                deferred_word;
  logic [         2:0] words_owed_q;
  logic [         2:0] words_total;

  assign exec_error       = layout_error || abandon_error;
  assign current_interval = clears_q == '0 && !clear_seen;
  assign hold_set         = exec_error && current_interval;
  assign deferred_word    = deferred_q && clear_mark;
  assign words_total      = words_owed_q + 3'(ingress_error_words) + 3'(deferred_word);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      clears_q     <= '0;
      deferred_q   <= 1'b0;
      words_owed_q <= '0;
      error_word   <= 1'b0;
    end else begin
      if (clear_seen && !(clear_mark && clears_q != '0) && clears_q != CLEARS_W'(MAX_CLEARS)) begin
        clears_q <= clears_q + 1'b1;
      end else if (!clear_seen && clear_mark && clears_q != '0) begin
        clears_q <= clears_q - 1'b1;
      end

      if (exec_error && !current_interval) begin
        deferred_q <= 1'b1;
      end else if (fail_mark || clear_mark) begin
        deferred_q <= 1'b0;
      end

      error_word   <= words_total != '0;
      words_owed_q <= (words_total != '0) ? words_total - 1'b1 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Format error pulses
  // ---------------------------------------------------------------------------
  ppr_pulse_queue #(
      .PENDING_BITS(PENDING_W),
      .COUNT_BITS  (3)
  ) u_format_errors (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .count(3'(ingress_format_errors) + 3'(layout_error)),
      .pulse(format_error)
  );

  // ---------------------------------------------------------------------------
  // Pending work of a deselected device
  // ---------------------------------------------------------------------------
  // Only records that produce a response count. FAIL and CLEAR markers would
  // send XOFF and XON after every forwarded CLEAR, and so would the TARGET
  // that deselects the device, whose record has no SOP byte and no answer.
  // That TARGET is the newest good verdict of the cycle in which the selection
  // falls with TARGET_ID unchanged.
  logic [LATENCY_W-1:0] recent_q;
  logic                 was_selected_q;
  logic [         15:0] last_target_id_q;
  logic                 target_deselect;
  logic                 two_good;
  logic                 answered_record;
  logic                 quiet_head;
  logic                 answered_beat;
  logic                 pending_work;

  assign target_deselect = was_selected_q && !selected && target_id == last_target_id_q;
  assign two_good        = &verdict.valid && verdict.kind == {2{VERDICT_GOOD}};
  assign answered_record = good_record && (!target_deselect || two_good);
  assign quiet_head      = rec.beat.first && rec.beat.data[7:0] != CHAR_SOP;
  assign answered_beat   = rec_valid && rec.kind == REC_PACKET && !quiet_head;
  assign pending_work    = exec_busy || answered_beat || recent_q != '0 || answered_record;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      recent_q         <= '0;
      was_selected_q   <= 1'b1;
      last_target_id_q <= '0;
      desel_pending    <= 1'b0;
    end else begin
      if (answered_record) begin
        recent_q <= LATENCY_W'(RECORD_LATENCY);
      end else if (recent_q != '0) begin
        recent_q <= recent_q - 1'b1;
      end
      was_selected_q   <= selected;
      last_target_id_q <= target_id;
      desel_pending    <= !selected && pending_work;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  default clocking @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  assert property (rec_valid && !rec_ready |=> rec_valid);
  // Markers reach the executor only after ingress has seen their CLEAR
  assert property (clear_mark |-> clears_q != '0);
  assert property (words_total <= 3'd4);
  assert property (!(layout_error && abandon_error));
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
