// =============================================================================
// fail_hold_formal.sv : no SCAN with Capture or Update after a FAIL marker
// =============================================================================
module fail_hold_formal
  import ppr_pkg::*;
(
    input logic                          core_clk,
    input logic                          core_rst_n,
    input logic                          rec_valid,
    input rec_beat_t                     rec,
    input logic                          scan_desc_ready,
    input logic                          payload_ready,
    input sel_count_t                    sel_count,
    input logic                          scan_idle,
    input logic                          capture_done,
    input logic                          scan_abandon,
    input logic                          bridge_job_ready,
    input logic                          bridge_pay_ready,
    input logic                          bridge_idle,
    input logic                          reg_apply_req,
    input logic       [             1:0] ilv,
    input logic       [ROUND_BITS_W-1:0] round_bits,
    input logic       [  NUM_GROUPS-1:0] group_set,
    input logic       [             1:0] compare_mode,
    input logic                          resp_ready,
    input logic                          raw_active
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned SLOT_W = $clog2(QUEUE_DEPTH);

  // ---------------------------------------------------------------------------
  // Executor
  // ---------------------------------------------------------------------------
  logic       rec_ready;
  logic       scan_desc_valid;
  scan_desc_t scan_desc;
  logic       payload_valid;
  colword_t   payload;
  logic       chsel_valid;
  chsel_wr_t  chsel;
  logic       bridge_job_valid;
  scan_job_t  bridge_job;
  logic       bridge_pay_valid;
  colword_t   bridge_pay;
  logic       reg_apply_grant;
  logic       resp_valid;
  resp_col_t  resp;
  logic       tap_reset_valid;
  logic       tap_reset_trst;
  logic       error_hold;
  logic       layout_error;
  logic       abandon_error;
  logic       fail_mark;
  logic       clear_mark;
  logic       busy;

  ppr_cmd_exec #(
      .CFG(CFG_DEFAULT)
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
      .ilv             (ilv),
      .round_bits      (round_bits),
      .group_set       (group_set),
      .compare_mode    (compare_mode),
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
      .busy            (busy)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge core_clk) begin
    init_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Record stream state
  // ---------------------------------------------------------------------------
  // Each header entering the record queue is tagged in a shadow of the queue
  // with whether a FAIL marker came ahead of it in the stream with no CLEAR
  // marker between them.
  logic                   beat_push;
  logic                   in_record_q;
  logic                   fail_open_q;
  logic [QUEUE_DEPTH-1:0] poisoned_q;
  logic [     SLOT_W-1:0] issue_slot;
  logic                   issue_capture_update;

  assign beat_push = rec_valid && rec_ready;
  assign issue_slot = u_exec.check_head ? u_exec.u_records.header_head_q :
      u_exec.u_records.header_head_q + 1'b1;
  assign issue_capture_update = u_exec.check_s_col[24+ICSU_C] || u_exec.check_s_col[24+ICSU_U];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_record_q <= 1'b0;
      fail_open_q <= 1'b0;
      poisoned_q  <= '0;
    end else if (beat_push) begin
      in_record_q <= !rec.beat.last;
      if (rec.beat.first) begin
        poisoned_q[u_exec.u_records.header_tail_q] <= fail_open_q;
      end
      if (rec.kind == REC_FAIL) begin
        fail_open_q <= 1'b1;
      end else if (rec.kind == REC_CLEAR) begin
        fail_open_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The stream follows the framing of the RX buffer output: records whole and
  // in order, markers as single beats.
  always_comb begin
    if (init_q) begin
      assume (!core_rst_n);
    end
    if (rec_valid) begin
      assume (rec.kind inside {REC_PACKET, REC_FAIL, REC_CLEAR});
      assume (rec.beat.first == !in_record_q);
      assume (!in_record_q || rec.kind == REC_PACKET);
      assume (rec.kind == REC_PACKET || rec.beat.last);
    end
  end

  // ---------------------------------------------------------------------------
  // Property
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_q && core_rst_n) begin
      assert (!(u_exec.issue && issue_capture_update && poisoned_q[issue_slot]));
    end
  end

endmodule
