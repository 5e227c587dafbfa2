// =============================================================================
// ppr_hstap.sv : high-speed test access block, top level
// =============================================================================
module ppr_hstap
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG = CFG_BUILD
) (
    // Core clock and reset
    input logic core_clk,
    input logic core_rst_n,

    // Receive lanes
    input logic [NUM_LANES-1:0]                 rx_clk,
    input logic [NUM_LANES-1:0]                 rx_rst_n,
    input logic [NUM_LANES-1:0][BLOCK_BITS-1:0] rx_data,

    // Transmit lanes, in core_clk
    output logic [NUM_LANES-1:0][BLOCK_BITS-1:0] tx_data,

    // Tile functional clocks
    input logic [NUM_GROUPS-1:0] func_clk,
    input logic [NUM_GROUPS-1:0] func_rst_n,

    // Pin TAP
    input  logic tck,
    input  logic tms,
    input  logic tdi,
    input  logic trst_n,
    output logic tdo,
    output logic tdo_en,

    // Scan channels
    output logic [NUM_CHANS-1:0] chan_clk,
    output logic [NUM_CHANS-1:0] chan_scan_in,
    input  logic [NUM_CHANS-1:0] chan_scan_out,

    // Tile scan controls
    output logic [NUM_GROUPS-1:0] tile_scan_en,
    output logic [NUM_GROUPS-1:0] tile_scan_update
);

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  logic                 core_rst_sync_n;
  logic [NUM_LANES-1:0] rx_rst_sync_n;

  ppr_reset_sync u_core_reset_sync (
      .clk   (core_clk),
      .arst_n(core_rst_n),
      .rst_n (core_rst_sync_n)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_rx_reset
    ppr_reset_sync u_rx_reset_sync (
        .clk   (rx_clk[lane]),
        .arst_n(rx_rst_n[lane]),
        .rst_n (rx_rst_sync_n[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  regs_t                                              regs;
  logic                                               tap_rst_n;
  logic                                               snap_hold;
  logic                                               pin_wr_valid;
  reg_wr_t                                            pin_wr;
  reg_words_t                                         pin_words;
  reg_words_t                                         reg_words;
  logic                                               bridge_reg_wr_valid;
  reg_wr_t                                            bridge_reg_wr;
  logic                                               compare_clear;
  logic                                               reg_apply_req;
  logic                                               reg_apply_grant;
  status_evt_t                                        status_evt;
  logic        [STATUS_BITS-1:0]                      status_word;
  logic        [STATUS_BITS-1:0]                      status_snap;
  cmp_snap_t                                          compare_snap;
  logic        [  NUM_CHANS-1:0]                      cmp_fail;
  logic        [ NUM_GROUPS-1:0][FIRST_FAIL_BITS-1:0] cmp_first_fail;
  logic                                               format_err_pulse;

  // ---------------------------------------------------------------------------
  // Lane receive
  // ---------------------------------------------------------------------------
  logic        [  NUM_LANES-1:0]                      lane_blk_valid;
  block_t      [  NUM_LANES-1:0]                      lane_blk;
  logic        [  NUM_LANES-1:0][     BLOCK_BITS-1:0] lane_blk_plain;
  link_e       [  NUM_LANES-1:0]                      lane_link;
  logic        [  NUM_LANES-1:0]                      lane_locked;
  logic        [  NUM_LANES-1:0]                      lane_code_err;
  logic        [  NUM_LANES-1:0]                      lane_lock_lost;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    ppr_lane_rx #(
        .CFG  (CFG),
        .blk_t(block_t)
    ) u_lane_rx (
        .rx_clk     (rx_clk[lane]),
        .rx_rst_n   (rx_rst_sync_n[lane]),
        .rx_data    (rx_data[lane]),
        .core_clk   (core_clk),
        .core_arst_n(core_rst_n),
        .core_rst_n (core_rst_sync_n),
        .blk_valid  (lane_blk_valid[lane]),
        .blk        (lane_blk[lane]),
        .blk_plain  (lane_blk_plain[lane]),
        .locked     (lane_locked[lane]),
        .code_err   (lane_code_err[lane]),
        .lock_lost  (lane_lock_lost[lane])
    );

    assign lane_link[lane] = lane_blk[lane].link;
  end

  // ---------------------------------------------------------------------------
  // Deskew and framing
  // ---------------------------------------------------------------------------
  wstream_t       ws;
  logic           ws_break;
  logic           aligned;
  logic           align_lost;
  logic           raw_active;
  frm_t           frm;
  logic     [1:0] frm_stray;
  logic           frm_loss;
  logic           crc_error;
  logic           frame_error;

  ppr_deskew #(
      .CFG  (CFG),
      .blk_t(block_t),
      .ws_t (wstream_t)
  ) u_deskew (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_sync_n),
      .blk_valid (lane_blk_valid),
      .blk       (lane_blk),
      .locked    (lane_locked),
      .lanes     (regs.lanes),
      .hold      (raw_active),
      .ws        (ws),
      .ws_break  (ws_break),
      .aligned   (aligned),
      .align_lost(align_lost)
  );

  ppr_framer #(
      .CFG     (CFG),
      .stream_t(wstream_t),
      .framed_t(frm_t)
  ) u_framer (
      .core_clk   (core_clk),
      .core_rst_n (core_rst_sync_n),
      .ws         (ws),
      .ws_break   (ws_break),
      .ws_loss    (align_lost),
      .frm        (frm),
      .frm_stray  (frm_stray),
      .frm_loss   (frm_loss),
      .crc_error  (crc_error),
      .frame_error(frame_error)
  );

  // ---------------------------------------------------------------------------
  // Command control and RX buffer
  // ---------------------------------------------------------------------------
  fwd_word_t         fwd_word;
  logic              rec_wr_valid;
  rec_wr_t           rec_wr;
  verdict_t          verdict;
  logic              rec_valid;
  rec_beat_t         rec;
  logic              rec_ready;
  logic              scan_desc_valid;
  scan_desc_t        scan_desc;
  logic              scan_desc_ready;
  logic              payload_valid;
  colword_t          payload;
  logic              payload_ready;
  logic              chsel_valid;
  chsel_wr_t         chsel;
  sel_count_t        sel_count;
  logic              scan_idle;
  logic              resp_valid;
  resp_col_t         resp;
  logic              resp_ready;
  logic              error_word;
  logic              tap_reset_valid;
  logic              tap_reset_trst;
  logic              selected;
  logic       [15:0] target_id;
  logic              error_hold;
  logic              desel_pending;
  logic              format_error;
  logic              own_xoff;
  logic              overflow;
  logic              record_overflow;
  logic       [10:0] free_words;
  logic              capture_done;
  logic              scan_abandon;
  logic              bridge_job_valid;
  scan_job_t         bridge_job;
  logic              bridge_job_ready;
  logic              bridge_pay_valid;
  colword_t          bridge_pay;
  logic              bridge_pay_ready;
  logic              bridge_idle;

  ppr_cmd #(
      .CFG          (CFG),
      .frame_t      (frm_t),
      .forward_t    (fwd_word_t),
      .record_wr_t  (rec_wr_t),
      .record_t     (rec_beat_t),
      .descriptor_t (scan_desc_t),
      .column_word_t(colword_t),
      .table_wr_t   (chsel_wr_t),
      .job_t        (scan_job_t),
      .response_t   (resp_col_t)
  ) u_cmd (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_sync_n),
      .frm             (frm),
      .frm_stray       (frm_stray),
      .frm_loss        (frm_loss),
      .fwd             (fwd_word),
      .rec_wr_valid    (rec_wr_valid),
      .rec_wr          (rec_wr),
      .verdict         (verdict),
      .buffer_overflow (record_overflow),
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
      .regs            (regs),
      .reg_apply_req   (reg_apply_req),
      .reg_apply_grant (reg_apply_grant),
      .resp_valid      (resp_valid),
      .resp            (resp),
      .resp_ready      (resp_ready),
      .error_word      (error_word),
      .tap_reset_valid (tap_reset_valid),
      .tap_reset_trst  (tap_reset_trst),
      .raw_active      (raw_active),
      .selected        (selected),
      .target_id       (target_id),
      .error_hold      (error_hold),
      .desel_pending   (desel_pending),
      .format_error    (format_error)
  );

  ppr_rx_buffer #(
      .CFG        (CFG),
      .record_wr_t(rec_wr_t),
      .record_t   (rec_beat_t)
  ) u_rx_buffer (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_sync_n),
      .rec_wr_valid   (rec_wr_valid),
      .rec_wr         (rec_wr),
      .verdict        (verdict),
      .rec_valid      (rec_valid),
      .rec            (rec),
      .rec_ready      (rec_ready),
      .xoff           (own_xoff),
      .overflow       (overflow),
      .record_overflow(record_overflow),
      .free_words     (free_words)
  );

  // ---------------------------------------------------------------------------
  // Scan engine and collector
  // ---------------------------------------------------------------------------
  logic                        job_valid;
  scan_job_t                   job;
  logic                        job_ready;
  logic                        sample;
  logic      [GROUP_CHANS-1:0] sample_expected;
  logic      [GROUP_CHANS-1:0] sample_mask;
  logic                        collect_idle;
  logic                        shift_active;
  logic                        collect_wr_valid;
  colword_t                    collect_wr;
  logic                        collect_wr_ready;
  logic                        pay_valid;
  colword_t                    pay;
  logic                        pay_ready;
  logic      [            1:0] pay_complete;
  logic                        pay_released;
  logic                        capture_timeout;
  logic      [            4:0] timeout_tile;

  ppr_scan_dist #(
      .CFG       (CFG),
      .desc_t    (scan_desc_t),
      .pay_t     (colword_t),
      .job_t     (scan_job_t),
      .table_wr_t(chsel_wr_t),
      .count_t   (sel_count_t)
  ) u_scan_dist (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_sync_n),
      .func_clk        (func_clk),
      .func_rst_n      (func_rst_n),
      .regs            (regs),
      .chsel_valid     (chsel_valid),
      .chsel           (chsel),
      .sel_count       (sel_count),
      .scan_idle       (scan_idle),
      .scan_desc_valid (scan_desc_valid),
      .scan_desc       (scan_desc),
      .scan_desc_ready (scan_desc_ready),
      .payload_valid   (payload_valid),
      .payload         (payload),
      .payload_ready   (payload_ready),
      .job_valid       (job_valid),
      .job             (job),
      .job_ready       (job_ready),
      .sample          (sample),
      .sample_expected (sample_expected),
      .sample_mask     (sample_mask),
      .collect_idle    (collect_idle),
      .capture_done    (capture_done),
      .scan_abandon    (scan_abandon),
      .capture_timeout (capture_timeout),
      .timeout_tile    (timeout_tile),
      .chan_clk        (chan_clk),
      .chan_scan_in    (chan_scan_in),
      .tile_scan_en    (tile_scan_en),
      .tile_scan_update(tile_scan_update),
      .shift_active    (shift_active)
  );

  ppr_scan_collect #(
      .CFG  (CFG),
      .job_t(scan_job_t),
      .pay_t(colword_t)
  ) u_scan_collect (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_sync_n),
      .regs           (regs),
      .job_valid      (job_valid),
      .job            (job),
      .job_ready      (job_ready),
      .sample         (sample),
      .chan_scan_out  (chan_scan_out),
      .sample_expected(sample_expected),
      .sample_mask    (sample_mask),
      .wr_valid       (collect_wr_valid),
      .wr             (collect_wr),
      .wr_ready       (collect_wr_ready),
      .collect_idle   (collect_idle),
      .released       (pay_released),
      .compare_clear  (compare_clear),
      .cmp_fail       (cmp_fail),
      .cmp_first_fail (cmp_first_fail)
  );

  // ---------------------------------------------------------------------------
  // Bridge and response buffer
  // ---------------------------------------------------------------------------
  logic     bridge_wr_valid;
  colword_t bridge_wr;
  logic     bridge_wr_ready;
  logic     resp_wr_valid;
  colword_t resp_wr;
  logic     resp_wr_ready;
  logic     resp_released;

  ppr_bridge #(
      .CFG   (CFG),
      .job_t (scan_job_t),
      .beat_t(colword_t)
  ) u_bridge (
      .core_clk    (core_clk),
      .core_rst_n  (core_rst_sync_n),
      .job_valid   (bridge_job_valid),
      .job         (bridge_job),
      .job_ready   (bridge_job_ready),
      .pay_valid   (bridge_pay_valid),
      .pay         (bridge_pay),
      .pay_ready   (bridge_pay_ready),
      .wr_valid    (bridge_wr_valid),
      .wr          (bridge_wr),
      .wr_ready    (bridge_wr_ready),
      .idle        (bridge_idle),
      .tms_reset   (tap_reset_valid && !tap_reset_trst),
      .words       (reg_words),
      .status      (status_snap),
      .compare     (compare_snap),
      .reg_wr_valid(bridge_reg_wr_valid),
      .reg_wr      (bridge_reg_wr)
  );

  ppr_resp_mux #(
      .beat_t(colword_t)
  ) u_resp_mux (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_sync_n),
      .collect_valid   (collect_wr_valid),
      .collect         (collect_wr),
      .collect_ready   (collect_wr_ready),
      .collect_released(pay_released),
      .bridge_valid    (bridge_wr_valid),
      .bridge          (bridge_wr),
      .bridge_ready    (bridge_wr_ready),
      .out_valid       (resp_wr_valid),
      .out             (resp_wr),
      .out_ready       (resp_wr_ready),
      .released        (resp_released)
  );

  ppr_resp_buffer #(
      .CFG  (CFG),
      .pay_t(colword_t)
  ) u_resp_buffer (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_sync_n),
      .wr_valid  (resp_wr_valid),
      .wr        (resp_wr),
      .wr_ready  (resp_wr_ready),
      .rd_valid  (pay_valid),
      .rd        (pay),
      .rd_ready  (pay_ready),
      .complete  (pay_complete),
      .released  (resp_released)
  );

  // ---------------------------------------------------------------------------
  // Forwarding and transmit
  // ---------------------------------------------------------------------------
  logic           tap_rst_core_n;
  logic           fwd_valid;
  fwd_out_t       fwd_out;
  logic           fwd_ready;
  logic     [8:0] fwd_fifo_free;
  logic     [1:0] fwd_close;
  logic           fwd_close_ok;
  logic           fwd_discard;
  logic           flow_xoff;

  ppr_forward #(
      .CFG        (CFG),
      .marked_t   (fwd_word_t),
      .forwarded_t(fwd_out_t)
  ) u_forward (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_sync_n),
      .fwd_in       (fwd_word),
      .out_valid    (fwd_valid),
      .out          (fwd_out),
      .out_ready    (fwd_ready),
      .fifo_free    (fwd_fifo_free),
      .slot_close   (fwd_close),
      .slot_close_ok(fwd_close_ok),
      .discard      (fwd_discard)
  );

  // A TAP reset of any length ends the RAW loop
  ppr_reset_sync u_tap_reset_in_core (
      .clk   (core_clk),
      .arst_n(tap_rst_n),
      .rst_n (tap_rst_core_n)
  );

  ppr_tx #(
      .CFG   (CFG),
      .fwd_t (fwd_out_t),
      .resp_t(resp_col_t),
      .pay_t (colword_t)
  ) u_tx (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_sync_n),
      .lanes        (regs.lanes),
      .fwd_valid    (fwd_valid),
      .fwd          (fwd_out),
      .fwd_ready    (fwd_ready),
      .fwd_fifo_free(fwd_fifo_free),
      .fwd_close    (fwd_close),
      .fwd_close_ok (fwd_close_ok),
      .fwd_in_evt   (fwd_word.frm.evt),
      .resp_valid   (resp_valid),
      .resp         (resp),
      .resp_ready   (resp_ready),
      .pay_valid    (pay_valid),
      .pay          (pay),
      .pay_ready    (pay_ready),
      .pay_complete (pay_complete),
      .own_xoff     (own_xoff),
      .selected     (selected),
      .desel_pending(desel_pending),
      .error_word   (error_word),
      .align_lost   (align_lost),
      .rx_valid     (lane_blk_valid),
      .rx_link      (lane_link),
      .rx_plain     (lane_blk_plain),
      .tap_reset    (!tap_rst_core_n),
      .raw_active   (raw_active),
      .tx_data      (tx_data),
      .flow_xoff    (flow_xoff)
  );

  // ---------------------------------------------------------------------------
  // Pin TAP, registers and status
  // ---------------------------------------------------------------------------

  // Framing and format errors share one counter and may fall in one cycle
  ppr_pulse_queue #(
      .PENDING_BITS(8),
      .COUNT_BITS  (2)
  ) u_format_err_queue (
      .clk  (core_clk),
      .rst_n(core_rst_sync_n),
      .count(2'(frame_error) + 2'(format_error)),
      .pulse(format_err_pulse)
  );

  always_comb begin
    status_evt.code_err        = lane_code_err;
    status_evt.crc_err         = crc_error;
    status_evt.format_err      = format_err_pulse;
    status_evt.discard         = fwd_discard;
    status_evt.align_loss      = align_lost;
    status_evt.overflow        = overflow;
    status_evt.error_hold      = error_hold;
    status_evt.aligned         = aligned;
    status_evt.xoff            = flow_xoff;
    status_evt.capture_timeout = capture_timeout;
    status_evt.timeout_tile    = timeout_tile;
    status_evt.locked          = lane_locked;
  end

  ppr_tap #(
      .CFG(CFG)
  ) u_tap (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_sync_n),
      .tap_reset_valid(tap_reset_valid),
      .tap_reset_trst (tap_reset_trst),
      .tck            (tck),
      .trst_n         (trst_n),
      .tms            (tms),
      .tdi            (tdi),
      .tdo            (tdo),
      .tdo_en         (tdo_en),
      .words          (pin_words),
      .status         (status_snap),
      .compare        (compare_snap),
      .tap_rst_n      (tap_rst_n),
      .snap_hold      (snap_hold),
      .wr_valid       (pin_wr_valid),
      .wr             (pin_wr)
  );

  ppr_regs u_regs (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_sync_n),
      .tck            (tck),
      .tap_rst_n      (tap_rst_n),
      .trst_n         (trst_n),
      .trst_request   (tap_reset_valid && tap_reset_trst),
      .pin_wr_valid   (pin_wr_valid),
      .pin_wr         (pin_wr),
      .snap_hold      (snap_hold),
      .pin_words      (pin_words),
      .bridge_wr_valid(bridge_reg_wr_valid),
      .bridge_wr      (bridge_reg_wr),
      .regs           (regs),
      .words          (reg_words),
      .compare_clear  (compare_clear),
      .reg_apply_req  (reg_apply_req),
      .reg_apply_grant(reg_apply_grant),
      .status         (status_word),
      .cmp_fail       (cmp_fail),
      .cmp_first_fail (cmp_first_fail),
      .status_snap    (status_snap),
      .compare_snap   (compare_snap)
  );

  ppr_status u_status (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_sync_n),
      .lanes     (regs.lanes),
      .evt       (status_evt),
      .status    (status_word)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the resets as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET

  // Pin TAP state followed from TMS alone, as the tdo_en reference
  tap_state_e tap_follow_q;
  logic       tap_shift;

  function automatic tap_state_e tap_next(tap_state_e state, logic mode);
    unique case (state)
      TAP_RESET:      return mode ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       return mode ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  return mode ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: return mode ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   return mode ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   return mode ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   return mode ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   return mode ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  return mode ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  return mode ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: return mode ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   return mode ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   return mode ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   return mode ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   return mode ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  return mode ? TAP_SELECT_DR : TAP_IDLE;
      default:        return TAP_RESET;
    endcase
  endfunction

  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tap_follow_q <= TAP_RESET;
    end else begin
      tap_follow_q <= tap_next(tap_follow_q, tms);
    end
  end

  assign tap_shift = tap_follow_q inside {TAP_SHIFT_DR, TAP_SHIFT_IR};

  // Every transmitted block has a data or control sync header
  function automatic logic headers_ok(logic [NUM_LANES-1:0][BLOCK_BITS-1:0] blocks);
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (!(blocks[lane][1:0] inside {SYNC_DATA, SYNC_CTRL})) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic tx_coded;
  logic tx_framed;
  logic tap_known;
  logic chan_clk_any;

  assign tx_coded     = core_rst_sync_n && !raw_active;
  assign tx_framed    = headers_ok(tx_data);
  assign tap_known    = !$isunknown(tap_follow_q);
  assign chan_clk_any = |chan_clk;

  // Transmit lanes
  a_tx_zero_in_reset :
  assert property (@(posedge core_clk) !core_rst_n |-> tx_data == '0);

  a_tx_known :
  assert property (@(posedge core_clk) !$isunknown(tx_data));

  // A looped RAW block keeps the header it arrived with, even 00 or 11. A
  // block leaves two cycles after the mode that picked it.
  a_tx_headers :
  assert property (@(posedge core_clk) core_rst_sync_n && $past(
      tx_coded
  ) && $past(
      tx_coded, 2
  ) |-> tx_framed);

  // Pin TAP output enable in Shift-IR and Shift-DR only
  a_tdo_en_in_shift :
  assert property (@(posedge tck) disable iff (!tap_rst_n) tap_known |-> tdo_en == tap_shift);

  a_tdo_en_off_in_reset :
  assert property (@(posedge core_clk) !tap_rst_n |-> !tdo_en);

  // Scan channels and tile controls in core reset
  a_no_chan_clk_in_reset :
  assert property (@(posedge chan_clk_any) core_rst_n && core_rst_sync_n);

  a_tile_controls_in_reset :
  assert property (@(posedge core_clk) !core_rst_n |-> tile_scan_en == '1 && tile_scan_update == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
