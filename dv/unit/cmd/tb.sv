// =============================================================================
// tb.sv : command and target control testbench
// =============================================================================
`timescale 1ns / 1ps
module tb;
  import ppr_pkg::*;
  import cmd_tb_pkg::*;

  localparam ppr_cfg_t CFG = CFG_BUILD;
  localparam int unsigned FWD_LATENCY = 3;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned MIN_CHECKS = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam logic [15:0] OWN_ID = 16'h0A05;

  typedef enum {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALL
  } ready_e;

  // When the engine stand-in reports the capture of a SCAN with C: soon
  // after the SCANs before it have streamed, long after its own payload, or
  // either at random
  typedef enum {
    CAPTURE_EARLY,
    CAPTURE_LATE,
    CAPTURE_RANDOM
  } capture_e;

  typedef struct {
    int unsigned scan;
    bit          abandon;
    bit          late;
    int unsigned delay;
  } capture_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic              core_clk;
  logic              core_rst_n;
  frm_t              frm;
  logic       [ 1:0] frm_stray;
  logic              frm_loss;
  fwd_word_t         fwd;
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
  regs_t             regs;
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
  logic              xoff;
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
  logic              reg_apply_req;
  logic              reg_apply_grant;
  logic              raw_active;

  initial begin
    core_clk = 1'b0;
    forever #1.28 core_clk = !core_clk;
  end

  ppr_cmd #(
      .CFG(CFG)
  ) u_dut (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .frm             (frm),
      .frm_stray       (frm_stray),
      .frm_loss        (frm_loss),
      .fwd             (fwd),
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
      .CFG(CFG)
  ) u_rx_buffer (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .rec_wr_valid   (rec_wr_valid),
      .rec_wr         (rec_wr),
      .verdict        (verdict),
      .rec_valid      (rec_valid),
      .rec            (rec),
      .rec_ready      (rec_ready),
      .xoff           (xoff),
      .overflow       (overflow),
      .record_overflow(record_overflow),
      .free_words     (free_words)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  cmd_model                        model;
  int unsigned                     errors;
  int unsigned                     checks;
  longint                          cycle;
  ready_e                          desc_mode;
  ready_e                          payload_mode;
  ready_e                          resp_mode;
  int unsigned                     gap_percent;

  frm_stim_t                       driven             [   HISTORY];
  bit                              driven_known       [   HISTORY];

  // Scan engine model
  logic        [             15:0] engine_entry       [        33];
  logic        [             15:0] engine_bcast;
  logic        [GROUP_COUNT_W-1:0] count_group        [NUM_GROUPS];
  logic        [GROUP_COUNT_W-1:0] count_bcast;
  logic        [ CHAN_COUNT_W-1:0] count_all;
  int unsigned                     inflight;
  int unsigned                     drain;
  int unsigned                     settle;
  exp_scan                         open_scan;
  logic        [             31:0] payload_cols       [         $];
  int unsigned                     scans_seen;
  int unsigned                     abandons_seen;
  capture_e                        capture_mode;
  capture_t                        capture_q          [         $];
  int unsigned                     scans_taken;
  int unsigned                     scans_streamed;
  int unsigned                     captures_taken;
  int unsigned                     captures_fired;
  int unsigned                     early_scanrs;
  int unsigned                     overlaps;
  bit                              last_capture;

  // Bridge responder
  bit                              bridge_active;
  int unsigned                     bridge_drain;
  exp_scan                         bridge_scan;
  logic        [             31:0] bridge_cols        [         $];
  int unsigned                     bridge_jobs_seen;

  // Register apply
  bit                              apply_enable;
  int unsigned                     grants_seen;
  int unsigned                     apply_quiet;
  longint                          request_cycle;
  longint                          longest_wait;
  bit                              trst_open;
  int unsigned                     trst_wait;
  int unsigned                     trst_requests;
  int unsigned                     trst_grants;

  // Responses and counters
  logic        [             31:0] resp_cols          [         $];
  int unsigned                     resp_payload_cols;
  int unsigned                     resp_seen;
  int unsigned                     format_seen;
  int unsigned                     error_words_seen;
  int unsigned                     taps_seen;
  int unsigned                     chsel_seen;
  int unsigned                     overflow_seen;
  bit                              overflow_allowed;
  bit                              overflow_phase;
  int unsigned                     lost_records;

  // Timing probes
  longint                          mark_cycle         [int];
  longint                          error_word_cycles  [         $];
  longint                          payload_gap_count;
  bit                              count_payload_gaps;
  bit                              clear_while_busy;
  bit                              desel_watch;
  int unsigned                     desel_cycles;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%0t: %s", $time, what);
    end
  endfunction

  function automatic bit ready_value(ready_e mode);
    case (mode)
      READY_ALWAYS: return 1'b1;
      READY_STALL:  return 1'b0;
      default:      return $urandom_range(0, 99) < 60;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  task automatic monitor_fwd();
    int unsigned slot = int'((cycle - FWD_LATENCY - 1) % HISTORY);
    if (cycle < FWD_LATENCY + 1 || !driven_known[slot]) return;
    check(fwd.frm == driven[slot].frm, $sformatf(
          "fwd word is not the framer word of %0d cycles before", FWD_LATENCY));
    check(fwd.fwd == driven[slot].fwd, $sformatf(
          "forward marks %b, expected %b", fwd.fwd, driven[slot].fwd));
  endtask

  task automatic monitor_engine();
    // Descriptors
    if (scan_desc_valid && scan_desc_ready) begin
      if (scans_seen >= model.scans.size()) begin
        check(1'b0, "SCAN descriptor with nothing expected");
      end else begin
        check(scan_desc == model.scans[scans_seen].desc, $sformatf(
              "descriptor %p, expected %p", scan_desc, model.scans[scans_seen].desc));
      end
      // Every capturing SCAN gets one outcome, in SCAN order
      if (CFG.has_capture && scan_desc.icsu[ICSU_C]) begin
        capture_t event_new;
        event_new.scan    = scans_taken;
        event_new.abandon = scans_seen < model.scans.size() && model.scans[scans_seen].abandon;
        case (capture_mode)
          CAPTURE_EARLY: begin
            event_new.late  = 0;
            event_new.delay = $urandom_range(0, 3);
          end
          CAPTURE_LATE: begin
            event_new.late  = 1;
            event_new.delay = $urandom_range(20, 150);
          end
          default: begin
            event_new.late  = $urandom_range(0, 1);
            event_new.delay = $urandom_range(0, 40);
          end
        endcase
        capture_q.push_back(event_new);
      end

      // A SCAN is handed over only when every capture before it has been
      // reported
      check(captures_fired == captures_taken, $sformatf(
            "SCAN handed over with %0d captures unreported", captures_taken - captures_fired));
      if (inflight != 0 && last_capture) overlaps++;
      last_capture = CFG.has_capture && scan_desc.icsu[ICSU_C];
      if (last_capture) captures_taken++;
      scans_seen++;
      scans_taken++;
      inflight++;
    end

    // Payload
    if (payload_valid && payload_ready) begin
      for (int c = 0; c < WORD_COLS; c++) begin
        if (payload.col_valid[c]) payload_cols.push_back(payload.data[c*COL_BITS+:COL_BITS]);
      end
      check(inflight != 0, "payload before its descriptor");
      if (payload.last) begin
        if (model.scans.size() == 0) begin
          check(1'b0, "SCAN payload with nothing expected");
        end else begin
          open_scan = model.scans.pop_front();
          scans_seen--;
          check(
              payload_cols.size() == open_scan.payload.size(), $sformatf(
              "payload of %0d columns, expected %0d", payload_cols.size(), open_scan.payload.size()
              ));
          foreach (open_scan.payload[i]) begin
            if (i < payload_cols.size()) begin
              check(payload_cols[i] == open_scan.payload[i], $sformatf("payload column %0d", i));
            end
          end
        end
        payload_cols.delete();
        inflight--;
        scans_streamed++;
        drain = $urandom_range(0, 12);
      end
    end
    check(!(scan_desc_valid && scan_desc_ready && bridge_active),
          "SCAN handed to the engine while the bridge runs");
    if (count_payload_gaps && !payload_valid) payload_gap_count++;

    // Zero-frame SCANs have no payload beat
    if (inflight != 0 && model.scans.size() != 0 && scans_seen != 0 && model.scans[0].payload.size() == 0 &&
        !payload_valid) begin
      open_scan = model.scans.pop_front();
      scans_seen--;
      inflight--;
      scans_streamed++;
    end

    // Table writes, only with the engine empty
    if (chsel_valid) begin
      chsel_seen++;
      check(inflight == 0 && !bridge_active && capture_q.size() == 0,
            "CH-SELECT applied while a SCAN is in the engine");
      if (model.chsels.size() == 0) begin
        check(1'b0, "table write with nothing expected");
      end else begin
        chsel_wr_t exp = model.chsels.pop_front();
        check(chsel == exp, $sformatf("table write %p, expected %p", chsel, exp));
      end
      if (chsel.group >= 1 && chsel.group <= 32) engine_entry[chsel.group] = chsel.entry;
      if (chsel.group == GROUP_BCAST) engine_bcast = chsel.entry;
      settle = 4;
    end

    // RESET requests
    if (tap_reset_valid) begin
      taps_seen++;
      check(inflight == 0 && !bridge_active && capture_q.size() == 0,
            "RESET applied while a SCAN is in the engine");
      if (model.taps.size() == 0) begin
        check(1'b0, "TAP reset with nothing expected");
      end else begin
        exp_tap_t exp = model.taps.pop_front();
        check(tap_reset_trst == exp.trst, "TAP reset type");
      end
    end
  endtask

  // Bridge jobs and payload, only with the engine empty
  task automatic monitor_bridge();
    if (bridge_job_valid && bridge_job_ready) begin
      bridge_jobs_seen++;
      check(inflight == 0 && !bridge_active && capture_q.size() == 0,
            "bridge job while the engine or bridge is busy");
      if (model.bridge_scans.size() == 0) begin
        check(1'b0, "bridge job with nothing expected");
      end else begin
        bridge_scan = model.bridge_scans.pop_front();
        check(bridge_job.desc == bridge_scan.desc, $sformatf(
              "bridge job %p, expected %p", bridge_job.desc, bridge_scan.desc));
        check(bridge_job.ilv == bridge_scan.ilv && bridge_job.round_bits == bridge_scan.round_bits,
              "bridge job round settings");
      end
      bridge_active = 1;
      bridge_drain  = $urandom_range(2, 20);
    end
    if (bridge_pay_valid && bridge_pay_ready) begin
      check(bridge_active, "bridge payload before its job");
      for (int c = 0; c < WORD_COLS; c++) begin
        if (bridge_pay.col_valid[c]) bridge_cols.push_back(bridge_pay.data[c*COL_BITS+:COL_BITS]);
      end
    end
    if (bridge_active && bridge_scan != null && bridge_cols.size() == bridge_scan.payload.size()) begin
      foreach (bridge_scan.payload[i]) begin
        check(bridge_cols[i] == bridge_scan.payload[i], $sformatf("bridge payload column %0d", i));
      end
      if (bridge_drain != 0) begin
        bridge_drain--;
      end else begin
        bridge_active = 0;
        bridge_scan   = null;
        bridge_cols.delete();
      end
    end
  endtask

  // Grants only at a record boundary with the engine empty, and no record
  // starts while the settings change
  task automatic monitor_apply();
    if (reg_apply_grant) begin
      grants_seen++;
      check(reg_apply_req, "grant without a request");
      check(inflight == 0 && !bridge_active && capture_q.size() == 0,
            "grant while a SCAN is in the engine");
      check(!payload_valid && !scan_desc_valid && !bridge_job_valid && !chsel_valid,
            "grant during a hand-over");
      if (cycle - request_cycle > longest_wait) longest_wait = cycle - request_cycle;
      apply_quiet = 3;
    end else if (apply_quiet != 0) begin
      apply_quiet--;
      check(
          !(scan_desc_valid && scan_desc_ready) && !chsel_valid && !tap_reset_valid &&
                !(bridge_job_valid && bridge_job_ready),
          "record started next to a grant");
    end

    // The register file applies a RESET of type TRST at the first grant from
    // its request on, and no record may start before that grant
    if (trst_open && !reg_apply_grant) begin
      check(!scan_desc_valid && !chsel_valid && !tap_reset_valid && !bridge_job_valid,
            "record started between a RESET TRST and the grant that applies it");
    end
    if (tap_reset_valid && tap_reset_trst) begin
      trst_requests++;
      trst_open = 1;
      trst_wait = $urandom_range(1, 8);
    end
    if (reg_apply_grant && trst_open) begin
      trst_open = 0;
      trst_wait = 0;
      trst_grants++;
    end
  endtask

  // Records at the RX buffer output against the ingress model
  logic [31:0] rec_cols[$];
  int unsigned recs_seen;

  task automatic monitor_records();
    if (!(rec_valid && rec_ready)) return;
    for (int c = 0; c < WORD_COLS; c++) begin
      if (rec.beat.col_valid[c]) rec_cols.push_back(rec.beat.data[c*COL_BITS+:COL_BITS]);
    end
    if (!rec.beat.last) return;
    recs_seen++;

    // After an overflow the lost records give way to one FAIL marker, and the
    // responses of the identical records behind them are not sent
    if (overflow_phase && rec.kind == REC_FAIL && model.recs.size() != 0 &&
        model.recs[0].kind == REC_PACKET) begin
      while (model.recs.size() != 0 && model.recs[0].kind == REC_PACKET) begin
        void'(model.recs.pop_front());
        if (model.resps.size() != 0) void'(model.resps.pop_back());
        if (model.taps.size() != 0) void'(model.taps.pop_back());
        lost_records++;
      end
      model.error_words++;
      rec_cols.delete();
      return;
    end
    if (model.recs.size() == 0) begin
      check(1'b0, $sformatf("record %s with nothing expected", rec.kind.name()));
    end else begin
      exp_record exp = model.recs.pop_front();
      check(rec.kind == exp.kind, $sformatf(
            "record %0d kind %s, expected %s", recs_seen, rec.kind.name(), exp.kind.name()));
      check(rec_cols.size() == exp.cols.size(), $sformatf(
            "record %0d of %0d columns, expected %0d", recs_seen, rec_cols.size(), exp.cols.size()
            ));
      foreach (exp.cols[i]) begin
        if (i < rec_cols.size()) begin
          check(rec_cols[i] == exp.cols[i], $sformatf(
                "record %0d column %0d %h, expected %h", recs_seen, i, rec_cols[i], exp.cols[i]));
        end
      end
    end
    rec_cols.delete();
  endtask

  // RAW loop stand-in: it starts some cycles after RAWR has been taken and
  // lasts a random time. Nothing may execute from RAWR to its end.
  bit          raw_pending = 0;
  int unsigned raw_start_delay = 0;
  int unsigned raw_length = 0;
  int unsigned raw_loops = 0;

  task automatic monitor_raw();
    if (raw_pending || raw_active) begin
      check(!resp_valid, "response during a RAW loop");
      check(!scan_desc_valid && !chsel_valid && !tap_reset_valid && !bridge_job_valid,
            "record executed during a RAW loop");
    end
  endtask

  task automatic monitor_resp();
    if (!(resp_valid && resp_ready)) return;

    // A response starts only once every capture of its own and earlier
    // records has been reported
    if (resp_cols.size() == 0 && model.resps.size() != 0) begin
      check(captures_fired >= model.resps[0].captures_before, $sformatf(
            "response %h started with %0d of %0d captures reported",
            resp.data,
            captures_fired,
            model.resps[0].captures_before
            ));
      if (model.resps[0].capture_scan && !scan_idle) early_scanrs++;
    end
    if (resp_cols.size() == 0) resp_payload_cols = resp.payload_cols;
    else check(resp.payload_cols == '0, "payload_cols off the first column");
    resp_cols.push_back(resp.data);
    if (resp.last) begin
      resp_seen++;
      if (resp_cols[0][15:8] == RSP_RAWR) begin
        raw_pending     = 1;
        raw_start_delay = $urandom_range(2, 40);
        raw_length      = $urandom_range(1, 80);
        raw_loops++;
      end
      if (model.resps.size() == 0) begin
        check(1'b0, $sformatf("response %h with nothing expected", resp_cols[0]));
      end else begin
        exp_resp exp = model.resps.pop_front();
        check(resp_cols.size() == exp.cols.size(), $sformatf(
              "response %h of %0d columns, expected %h of %0d",
              resp_cols[0],
              resp_cols.size(),
              exp.cols[0],
              exp.cols.size()
              ));
        foreach (exp.cols[i]) begin
          if (i < resp_cols.size()) begin
            check(resp_cols[i] == exp.cols[i], $sformatf(
                  "response column %0d %h, expected %h", i, resp_cols[i], exp.cols[i]));
          end
        end
        check(resp_payload_cols == exp.payload_cols, "response payload_cols");
      end
      resp_cols.delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop: sample, then drive
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      frm              <= '0;
      frm_stray        <= '0;
      frm_loss         <= 1'b0;
      scan_desc_ready  <= 1'b0;
      payload_ready    <= 1'b0;
      resp_ready       <= 1'b0;
      scan_idle        <= 1'b1;
      sel_count        <= '0;
      capture_done     <= 1'b0;
      scan_abandon     <= 1'b0;
      bridge_job_ready <= 1'b0;
      bridge_pay_ready <= 1'b0;
      bridge_idle      <= 1'b1;
      reg_apply_req    <= 1'b0;
      raw_active       <= 1'b0;
    end else begin
      int unsigned slot;
      logic [CHAN_COUNT_W-1:0] sum;
      cycle++;
      monitor_fwd();
      monitor_engine();
      monitor_raw();
      monitor_resp();
      monitor_records();
      monitor_bridge();
      monitor_apply();
      if (format_error) format_seen++;
      if (error_word) error_words_seen++;
      if (error_word) error_word_cycles.push_back(cycle);
      if (overflow) overflow_seen++;
      if (desel_watch && desel_pending) desel_cycles++;

      // Framer words, with idle cycles between them
      slot = int'(cycle % HISTORY);
      driven_known[slot] = 1'b1;
      if (model.words.size() != 0 && $urandom_range(0, 99) >= gap_percent) begin
        automatic frm_stim_t w = model.words.pop_front();
        driven[slot] = w;
        frm       <= w.frm;
        frm_stray <= w.stray;
        frm_loss  <= w.loss;
        if (w.mark >= 0) mark_cycle[w.mark] = cycle;
        if (w.clear && inflight != 0) clear_while_busy = 1;
      end else begin
        driven[slot] = '{frm: '0, stray: '0, loss: 1'b0, fwd: '0, clear: 1'b0, mark: 0};
        driven[slot].frm = '0;
        frm       <= '0;
        frm_stray <= '0;
        frm_loss  <= 1'b0;
      end

      // Engine tables and counts, one and two cycles behind the writes
      sum = '0;
      for (int g = 0; g < NUM_GROUPS; g++) sum += CHAN_COUNT_W'(count_group[g]);
      count_all = sum;
      for (int g = 0; g < NUM_GROUPS; g++)
      count_group[g] = GROUP_COUNT_W'($countones(engine_entry[g+1]));
      count_bcast = GROUP_COUNT_W'($countones(engine_bcast));
      for (int g = 0; g < NUM_GROUPS; g++) sel_count.group[g] <= count_group[g];
      sel_count.bcast <= count_bcast;
      sel_count.all   <= count_all;

      if (drain != 0) drain--;
      if (settle != 0) settle--;

      // Capture outcome of the oldest capturing SCAN, once the SCANs before
      // it have streamed (and its own too when late), ahead of the engine
      // going idle
      if (capture_done || scan_abandon) captures_fired++;
      capture_done <= 1'b0;
      scan_abandon <= 1'b0;
      if (capture_q.size() != 0 &&
          scans_streamed >= capture_q[0].scan + (capture_q[0].late ? 1 : 0)) begin
        if (capture_q[0].delay != 0) begin
          capture_q[0].delay--;
        end else begin
          if (capture_q[0].abandon) begin
            scan_abandon <= 1'b1;
            abandons_seen++;
          end else begin
            capture_done <= 1'b1;
          end
          void'(capture_q.pop_front());
        end
      end

      // RAW loop
      if (raw_pending) begin
        if (raw_start_delay != 0) begin
          raw_start_delay--;
        end else begin
          raw_active <= 1'b1;
          raw_pending = 0;
        end
      end else if (raw_active) begin
        if (raw_length != 0) raw_length--;
        else raw_active <= 1'b0;
      end

      // Bridge handshakes
      bridge_job_ready <= $urandom_range(0, 99) < 50;
      bridge_pay_ready <= $urandom_range(0, 99) < 60;
      bridge_idle      <= !bridge_active && !(bridge_job_valid && bridge_job_ready);

      // Register write requests, held until granted. A RESET of type TRST
      // raises one a few cycles later.
      if (reg_apply_grant) begin
        reg_apply_req <= 1'b0;
      end else if (trst_wait != 0) begin
        trst_wait--;
        if (trst_wait == 0) begin
          reg_apply_req <= 1'b1;
          request_cycle = cycle;
        end
      end else if (apply_enable && !reg_apply_req && $urandom_range(0, 99) < 2) begin
        reg_apply_req <= 1'b1;
        request_cycle = cycle;
      end

      scan_idle       <= inflight == 0 && drain == 0 && settle == 0 && capture_q.size() == 0;
      scan_desc_ready <= ready_value(desc_mode);
      payload_ready   <= ready_value(payload_mode);
      resp_ready      <= ready_value(resp_mode);
    end
  end

  // ---------------------------------------------------------------------------
  // Phase helpers
  // ---------------------------------------------------------------------------
  task automatic run_phase(string name);
    longint start = cycle;
    int unsigned quiet = 0;
    model.finish();
    while (model.words.size() != 0) @(posedge core_clk);
    while (quiet < 60) begin
      @(posedge core_clk);
      quiet = (rec_valid || resp_valid || scan_desc_valid || payload_valid || chsel_valid ||
               bridge_active || bridge_job_valid || capture_q.size() != 0 || model.bridge_scans.size() != 0 ||
               model.resps.size() != 0 || model.scans.size() != 0 || model.chsels.size() != 0) ? 0 : quiet + 1;
      if (cycle - start > 150000) begin
        $display("stuck: resps %0d scans %0d chsels %0d taps %0d", model.resps.size(),
                 model.scans.size(), model.chsels.size(), model.taps.size());
        $fatal(1, "phase %s does not finish", name);
      end
    end
    check(model.resps.size() == 0, $sformatf("%s: %0d responses missing", name, model.resps.size()
          ));
    check(model.scans.size() == 0, $sformatf("%s: %0d SCANs missing", name, model.scans.size()));
    check(model.chsels.size() == 0, $sformatf(
          "%s: %0d table writes missing", name, model.chsels.size()));
    check(model.taps.size() == 0, $sformatf("%s: %0d TAP resets missing", name, model.taps.size()));
    check(model.recs.size() == 0, $sformatf("%s: %0d records missing", name, model.recs.size()));
    check(format_seen == model.format_errors, $sformatf(
          "%s: %0d format errors, expected %0d", name, format_seen, model.format_errors));
    check(selected == model.selected(), $sformatf(
          "%s: selected %b, expected %b", name, selected, model.selected()));
    check(target_id == model.target_id, $sformatf(
          "%s: TARGET_ID %h, expected %h", name, target_id, model.target_id));
    check(error_hold == model.hold, $sformatf(
          "%s: error hold %b, expected %b", name, error_hold, model.hold));
    check(!desel_pending, $sformatf("%s: desel_pending with nothing queued", name));
    check(overflow_allowed || overflow_seen == 0, $sformatf("%s: RX buffer overflow", name));
    check(model.bridge_scans.size() == 0, $sformatf(
          "%s: %0d bridge SCANs missing", name, model.bridge_scans.size()));
    check(abandons_seen == model.abandons, $sformatf(
          "%s: %0d SCANs abandoned, expected %0d", name, abandons_seen, model.abandons));
    check(error_words_seen == model.error_words, $sformatf(
          "%s: %0d ERROR words, expected %0d", name, error_words_seen, model.error_words));
    $display(
        "phase %s done at cycle %0d: checks %0d errors %0d responses %0d records %0d forwarded %0d",
        name, cycle, checks, errors, resp_seen, model.records, model.forwarded);
  endtask

  // A SCAN that fits the layout in force for the model
  function automatic cmd_pkt fitting_scan(logic [7:0] id, int unsigned cycles,
                                          logic [3:0] icsu = 4'b0010);
    longint back;
    longint frames = model.layout_frames(id, cycles, back);
    if (frames < 0 || frames > 1024) frames = 0;
    return pkt_scan(id, icsu, int'(frames), cycles);
  endfunction

  function automatic logic [7:0] busy_group();
    for (int tries = 0; tries < 64; tries++) begin
      int g = $urandom_range(1, 32);
      if (model.table_entry[g] != 0) return 8'(g);
    end
    return 8'hFF;
  endfunction

  function automatic cmd_pkt random_chselect();
    logic [15:0] entries[$];
    int unsigned group = $urandom_range(1, 32);
    int unsigned count = $urandom_range(1, 33 - group);
    if (count > 6 && $urandom_range(0, 3) != 0) count = $urandom_range(1, 6);
    for (int unsigned i = 0; i < count; i++) entries.push_back(16'($urandom));
    return pkt_chselect(16'(group), entries);
  endfunction

  // Random packet for a selected or deselected device
  function automatic cmd_pkt random_packet();
    cmd_pkt p;
    int unsigned pick = $urandom_range(0, 99);
    if (pick < 10) p = pkt_short(CMD_TARGET, ($urandom_range(0, 2) == 0) ? 16'h0BBB : OWN_ID);
    else if (pick < 14) p = pkt_short(CMD_CONFIG, 16'($urandom_range(1, 65535)));
    else if (pick < 20) p = pkt_short(CMD_RESET, 16'($urandom_range(0, 1)));
    else if (pick < 35) p = random_chselect();
    else if (pick < 75) p = fitting_scan(busy_group(), $urandom_range(1, 300));
    else if (pick < 85) p = pkt_raw_code(8'h81 + 8'($urandom_range(0, 6)), $urandom_range(0, 6));
    else if (pick < 88) p = pkt_raw_code(8'h20, $urandom_range(0, 3));
    else if (pick < 90)
      p = pkt_raw_code(CMD_RAW, ($urandom_range(0, 3) == 0) ? $urandom_range(0, 2) : 1);
    else if (pick < 94) p = pkt_short(CMD_CONFIG, 16'h0000);
    else p = fitting_scan(busy_group(), $urandom_range(1, 100), 4'b1011);

    // Field and CRC errors
    if ($urandom_range(0, 99) < 5) p.bad_crc = 1;
    if ($urandom_range(0, 99) < 4 && p.cols.size() > 1) void'(p.cols.pop_back());
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  initial begin
    cmd_pkt p;
    int unsigned words_before;
    int unsigned model_words_before;
    int unsigned layout_before_apply;
    int cut_only;
    int unsigned cut_fails_before;
    errors             = 0;
    checks             = 0;
    cycle              = 0;
    inflight           = 0;
    drain              = 0;
    settle             = 0;
    scans_seen         = 0;
    resp_seen          = 0;
    recs_seen          = 0;
    format_seen        = 0;
    error_words_seen   = 0;
    taps_seen          = 0;
    chsel_seen         = 0;
    overflow_seen      = 0;
    overflow_allowed   = 0;
    overflow_phase     = 0;
    lost_records       = 0;
    abandons_seen      = 0;
    capture_mode       = CAPTURE_RANDOM;
    scans_taken        = 0;
    scans_streamed     = 0;
    captures_taken     = 0;
    captures_fired     = 0;
    early_scanrs       = 0;
    overlaps           = 0;
    last_capture       = 0;
    bridge_active      = 0;
    bridge_drain       = 0;
    bridge_jobs_seen   = 0;
    apply_enable       = 0;
    grants_seen        = 0;
    apply_quiet        = 0;
    request_cycle      = 0;
    longest_wait       = 0;
    trst_open          = 0;
    trst_wait          = 0;
    trst_requests      = 0;
    trst_grants        = 0;
    payload_gap_count  = 0;
    count_payload_gaps = 0;
    clear_while_busy   = 0;
    foreach (engine_entry[i]) engine_entry[i] = '0;
    foreach (driven_known[i]) driven_known[i] = 1'b0;
    foreach (count_group[i]) count_group[i] = '0;
    engine_bcast = '0;
    count_bcast  = '0;
    count_all    = '0;
    model        = new(CFG);
    regs         = REGS_RESET;
    desc_mode    = READY_RANDOM;
    payload_mode = READY_RANDOM;
    resp_mode    = READY_RANDOM;
    gap_percent  = 20;

    // Release reset between edges, so the first edge after it checks the
    // reset values of the outputs.
    core_rst_n   = 1'b0;
    repeat (5) @(posedge core_clk);
    @(negedge core_clk);
    core_rst_n = 1'b1;
    repeat (3) @(posedge core_clk);

    // A break of the word stream right after the S of an acted-on packet, on
    // the unconfigured and therefore selected device: the S is in column 7, so
    // it waits in the ingress carry when the break comes. The cut packet fails
    // with error hold, no Update fires before the next CLEAR, and every packet
    // after the CLEAR is answered. First a split link word (x1) with the rest
    // of the SCAN behind it, then a RESET whose CRC and T the split drops,
    // then a loss of alignment (x2 and x4).
    // +CUT_ONLY=v runs variant v alone.
    gap_percent = 0;
    if (!$value$plusargs("CUT_ONLY=%d", cut_only)) cut_only = -1;
    model.add_packet(pkt_chselect(16'd11, '{16'h0003}));
    for (int v = 0; v < 3; v++) begin
      if (cut_only >= 0 && v != cut_only) continue;
      words_before       = error_words_seen;
      model_words_before = model.error_words;
      cut_fails_before   = model.cut_fails;
      if (v == 1) p = pkt_short(CMD_RESET, 16'h0000);
      else p = fitting_scan(8'd11, 20);
      model.add_break(v == 2, p, WORD_COLS - 1, v != 1);
      check(model.cut_fails == cut_fails_before + 1, "the cut packet does not fail in the model");
      model.add_packet(fitting_scan(8'd11, 12, 4'b0011));
      model.add_clear(null, 1'b0);
      model.add_packet(fitting_scan(8'd11, 12, 4'b0011));
      model.add_packet(pkt_short(CMD_RESET, 16'h0000));
      run_phase($sformatf("cut_at_seven%0d", v));
      check(error_words_seen - words_before == 1 && model.error_words - model_words_before == 1,
            $sformatf("%0d ERROR words for a cut packet", error_words_seen - words_before));
    end
    gap_percent = 20;

    // Enumeration and TARGET match
    model.add_packet(pkt_short(CMD_CONFIG, OWN_ID));
    model.add_packet(pkt_short(CMD_CONFIG, 16'h0BBB));
    model.add_packet(pkt_short(CMD_RESET, 16'h0000));
    model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
    model.add_packet(pkt_short(CMD_RESET, RESET_TYPE_TRST));
    model.add_packet(pkt_short(CMD_TARGET, 16'h0BBB));
    model.add_packet(pkt_short(CMD_RESET, 16'h0000));
    model.add_packet(pkt_short(CMD_TARGET, 16'h0000));
    model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
    run_phase("enumerate");
    check(selected && target_id == OWN_ID, "not selected after TARGET of the own ID");

    // TARGET ending in the word where the next packet starts
    for (int i = 0; i < 40; i++) begin
      automatic logic [15:0] id = ($urandom_range(0, 1) == 0) ? OWN_ID : 16'h0BBB;
      model.align_start($urandom_range(6, 7));
      model.add_packet(pkt_short(CMD_TARGET, id));
      model.add_packet(($urandom_range(0, 1) == 0) ? pkt_short(CMD_RESET, 16'h0000
                       ) : random_chselect());
    end
    model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
    run_phase("target_word");

    // Random traffic with errors, markers and backpressure
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(0, 99) < 4) begin
        model.add_clear(($urandom_range(0, 1) == 0) ? pkt_short(CMD_RESET, 16'h0000) : null,
                        $urandom_range(0, 1) == 0);
      end else begin
        model.add_packet(random_packet(), $urandom_range(0, 4));
      end
    end
    model.add_clear(null, 1'b0);
    model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
    run_phase("random");

    // Error hold: a bad SCAN between good ones and a CLEAR while the first
    // still executes
    words_before       = error_words_seen;
    model_words_before = model.error_words;
    payload_mode       = READY_STALL;
    gap_percent        = 0;
    model.add_packet(pkt_chselect(16'd3, '{16'h00FF}));
    for (int i = 0; i < 3; i++) begin
      model.add_packet(fitting_scan(8'd3, 200));
      p = fitting_scan(8'd3, 80);
      p.bad_crc = 1;
      model.add_packet(p);
      model.add_packet(fitting_scan(8'd3, 40));
      model.add_clear(null, i == 1);
      model.add_packet(fitting_scan(8'd3, 24));
    end
    model.finish();
    while (model.words.size() != 0) @(posedge core_clk);
    repeat (50) @(posedge core_clk);
    payload_mode = READY_RANDOM;
    run_phase("hold");
    check(clear_while_busy, "no CLEAR arrived while a SCAN was executing");
    check(error_words_seen - words_before == model.error_words - model_words_before, $sformatf(
          "%0d ERROR words, expected %0d",
          error_words_seen - words_before,
          model.error_words - model_words_before
          ));

    // Lost packet data: framing errors outside a packet ahead of an S and
    // behind a packet in one word, breaks that cut packets in every column,
    // losses of alignment inside and outside packets, on a selected and a
    // deselected device, with CLEARs between them
    begin
      automatic int unsigned lone_before = model.lone_fails;
      automatic int unsigned appended_before = model.appended_fails;
      automatic int unsigned suppressed_before = model.suppressed;
      gap_percent = 10;
      // A deselected device: a TARGET of its own ID cut by a break and by a
      // loss of alignment, a loss and framing errors outside a packet, none of
      // which holds it
      model.add_packet(pkt_short(CMD_TARGET, 16'h0BBB));
      model.add_break(0, pkt_short(CMD_TARGET, OWN_ID), WORD_COLS - 1, 1);
      model.add_break(1, pkt_short(CMD_TARGET, OWN_ID), 3, 0);
      model.add_break(1);
      model.add_stray(2);
      model.align_start(1);
      model.add_packet(pkt_short(CMD_RESET, 16'h0000));
      model.add_stray(0);
      model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
      for (int i = 0; i < 600; i++) begin
        automatic int unsigned pick = $urandom_range(0, 99);
        if (pick < 28) begin
          model.add_packet(random_packet(), $urandom_range(0, 3));
        end else if (pick < 38) begin
          model.add_stray($urandom_range(0, 3));
        end else if (pick < 50) begin
          // A short packet and a framing error behind it in its word
          model.align_start($urandom_range(0, 3));
          if ($urandom_range(0, 1) == 0) p = pkt_short(CMD_RESET, 16'h0000);
          else if ($urandom_range(0, 3) == 0) p = pkt_short(CMD_TARGET, 16'h0BBB);
          else p = pkt_short(CMD_TARGET, OWN_ID);
          if ($urandom_range(0, 5) == 0) p.bad_crc = 1;
          model.add_packet(p);
          model.add_stray($urandom_range(0, 1));
        end else if (pick < 60) begin
          // A framing error and a packet that starts behind it in its word
          model.space_start(0);
          if (model.cur_cols > 2) model.finish();
          model.add_stray(0);
          if ($urandom_range(0, 1) == 0) p = pkt_short(CMD_RESET, 16'h0000);
          else p = fitting_scan(8'd3, $urandom_range(1, 20), 4'b0011);
          model.add_packet(p);
        end else if (pick < 76) begin
          model.add_break($urandom_range(0, 1), random_packet(), $urandom_range(0, WORD_COLS - 1),
                          $urandom_range(0, 1));
        end else if (pick < 84) begin
          model.add_break($urandom_range(0, 1));
        end else if (pick < 92) begin
          model.add_clear(null, $urandom_range(0, 1));
        end else if ($urandom_range(0, 1) == 0) begin
          model.add_packet(pkt_short(CMD_TARGET, 16'h0BBB));
        end else begin
          model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
        end
        // Most holds end soon, so that the next loss meets a device outside
        // error hold
        if (model.ingress_hold && $urandom_range(0, 99) < 70) begin
          model.add_clear(null, $urandom_range(0, 1));
        end
      end
      model.add_clear(null, 1'b0);
      model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
      run_phase("lost_data");
      $display("lost data: %0d framing errors outside (%0d deselected, %0d failing)", model.strays,
               model.desel_strays, model.stray_fails);
      $display("lost data: %0d lone and %0d appended failures, %0d records kept out",
               model.lone_fails - lone_before, model.appended_fails - appended_before,
               model.suppressed - suppressed_before);
      $display("lost data: %0d cut packets failed, %0d dropped, %0d losses failed",
               model.cut_fails, model.cut_drops, model.loss_fails);
      check(
          model.lone_fails - lone_before >= 10 && model.appended_fails - appended_before >= 5 &&
                model.suppressed - suppressed_before >= 3 && model.desel_strays >= 5 &&
                model.cut_fails >= 10 && model.cut_drops >= 1 && model.loss_fails >= 5,
          "lost data cases not all reached");
      gap_percent = 20;
    end

    // CH-SELECT and SCAN pairs that change the channel count
    gap_percent = 0;
    for (int i = 0; i < 24; i++) begin
      automatic int unsigned group = $urandom_range(1, 32);
      automatic logic [15:0] entry = 16'($urandom) | 16'h0001;
      if (i % 3 == 0) entry = 16'h0001;
      if (i % 3 == 1) entry = 16'hFFFF;
      model.add_packet(pkt_chselect(16'(group), '{entry}));
      model.add_packet(fitting_scan(8'(group), $urandom_range(1, 64)));
      model.add_packet(fitting_scan(8'hFF, $urandom_range(1, 16)));
    end
    run_phase("chselect");
    check(model.layout_errors == 0, "layout errors in the CH-SELECT pairs");

    // CH-SELECTs of up to 32 entries, whose records span several beats,
    // starting at every column of a word
    gap_percent = 10;
    for (int unsigned count = 1; count <= NUM_GROUPS; count++) begin
      for (int unsigned col = 0; col < WORD_COLS; col += 3) begin
        automatic logic [15:0] entries[$];
        for (int unsigned k = 0; k < count; k++) entries.push_back(16'($urandom));
        model.align_start((count + col) % WORD_COLS);
        model.add_packet(pkt_chselect(16'd1, entries));
      end
      model.add_packet(fitting_scan(8'hFF, $urandom_range(1, 4)));
    end
    for (int i = 0; i < 48; i++) begin
      automatic logic [15:0] entries[$];
      automatic int unsigned group = $urandom_range(1, NUM_GROUPS);
      automatic int unsigned count = $urandom_range(1, NUM_GROUPS + 1 - group);
      for (int unsigned k = 0; k < count; k++) entries.push_back(16'($urandom));
      model.align_start($urandom_range(0, WORD_COLS - 1));
      model.add_packet(pkt_chselect(16'(group), entries));
      model.add_packet(fitting_scan(busy_group(), $urandom_range(1, 40)));
    end
    run_phase("wide_chselect");
    check(model.layout_errors == 0, "layout errors after the wide CH-SELECTs");

    // SCANs that span words with S in every column. Zero payload columns
    // and a CYCLES of zero show a CYCLES field read from the wrong column.
    words_before       = error_words_seen;
    model_words_before = model.error_words;
    model.add_packet(pkt_chselect(16'd1, '{16'h000F, 16'h0300}));
    for (int i = 0; i < 160; i++) begin
      automatic int unsigned col = i % WORD_COLS;
      automatic logic [7:0] id = ($urandom_range(0, 1) == 0) ? 8'd1 : 8'd2;
      model.align_start(col);
      case ((i / WORD_COLS) % 5)
        0, 1: begin
          p = fitting_scan(id, $urandom_range(1, 100), 4'($urandom_range(0, 15)) | 4'b0010);
          for (int c = 3; c < p.cols.size(); c++) p.cols[c] = '0;
        end
        2: p = pkt_scan(id, 4'($urandom_range(0, 15)) & 4'b1101, 0, 0);
        3: p = fitting_scan(id, $urandom_range(1, 100));
        default: begin
          p = fitting_scan(id, $urandom_range(1, 100));
          p.cols[2] = '0;
        end
      endcase
      model.add_packet(p);
      if ((i / WORD_COLS) % 5 == 4) model.add_clear(null, $urandom_range(0, 1) == 0);
    end
    run_phase("scan_span");
    check(error_words_seen - words_before == model.error_words - model_words_before, $sformatf(
          "%0d ERROR words in the spanning SCANs, expected %0d",
          error_words_seen - words_before,
          model.error_words - model_words_before
          ));

    // Layout checks: interleave, round size, invalid layouts and mismatches
    for (int setting = 0; setting < 6; setting++) begin
      regs.ilv          = 2'(setting % 4);
      regs.round_bits   = (setting >= 4) ? 13'(32 + 7 * setting) : 13'd0;
      regs.group_set    = (setting == 5) ? 32'h0 : 32'h0000_00F0;
      regs.compare_mode = 2'(setting % 3);
      model.regs        = regs;
      model.add_packet(pkt_chselect(16'h00FE, '{16'h0F0F}));
      model.add_packet(pkt_chselect(16'd7, '{16'h0007, 16'h0000, 16'h8001}));
      for (int i = 0; i < 8; i++) begin
        p = fitting_scan(($urandom_range(0, 1) == 0) ? 8'hFE : 8'd7, $urandom_range(1, 70));
        if (i == 3) p = pkt_scan(8'd7, 4'b0010, 3, 5);
        if (i == 4) p = fitting_scan(8'd8, 10);
        if (i == 5) p = fitting_scan(8'd0, 10);
        model.add_packet(p);
        model.add_clear(null, 1'b0);
      end
      run_phase($sformatf("layout%0d", setting));
      regs       = REGS_RESET;
      model.regs = regs;
    end
    check(model.layout_errors >= 8, $sformatf("only %0d layout errors", model.layout_errors));

    // RESET requests behind SCANs
    for (int i = 0; i < 10; i++) begin
      model.add_packet(fitting_scan(8'd7, 120));
      model.add_packet(pkt_short(CMD_RESET, 16'($urandom_range(0, 1))));
    end
    run_phase("reset");

    // Minimum-size packets with the executor stalled
    desc_mode = READY_STALL;
    model.add_packet(fitting_scan(8'd7, 30));
    for (int i = 0; i < 1200; i++) begin
      model.add_packet(($urandom_range(0, 1) == 0) ? pkt_short(CMD_TARGET, OWN_ID) : pkt_short(
                       CMD_RESET, 16'h0));
    end
    model.finish();
    while (model.words.size() != 0) @(posedge core_clk);
    repeat (200) @(posedge core_clk);
    check(rec_valid && !rec_ready, "executor not stalled by the SCAN engine");
    desc_mode = READY_RANDOM;
    run_phase("minimum");

    // Back-to-back SCANs stream their payload without gaps once they are
    // queued, so the reader never waits for a commit
    desc_mode    = READY_STALL;
    payload_mode = READY_ALWAYS;
    resp_mode    = READY_ALWAYS;
    model.add_packet(pkt_chselect(16'd1, '{16'hFFFF, 16'hFFFF}));
    for (int i = 0; i < 30; i++) model.add_packet(fitting_scan(8'd1, 256));
    model.finish();
    while (model.words.size() != 0) @(posedge core_clk);
    repeat (100) @(posedge core_clk);
    desc_mode = READY_ALWAYS;
    while (model.scans.size() > 29) @(posedge core_clk);
    count_payload_gaps = 1;
    while (model.scans.size() > 1) @(posedge core_clk);
    count_payload_gaps = 0;
    run_phase("stream");
    check(payload_gap_count == 0, $sformatf(
          "%0d payload gaps between back-to-back SCANs", payload_gap_count));

    // A failed TARGET of the own ID reaching a deselected device is dropped
    // without error hold
    for (int i = 0; i < 6; i++) begin
      model.add_packet(pkt_short(CMD_TARGET, 16'h0BBB));
      p = pkt_short(CMD_TARGET, OWN_ID);
      if (i % 2 == 0) p.bad_crc = 1;
      else p.cols.push_back('0);
      model.add_packet(p);
      model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
      model.add_packet(pkt_short(CMD_RESET, 16'h0000));
    end
    run_phase("deselected_fail");
    check(!model.hold, "model in error hold after the deselected failures");

    // Packets over the length limit. A selected device fails the record at
    // the 1,033rd column and holds, and a deselected one forwards the packet
    // whole, a TARGET of its own ID included, and stays out of error hold.
    words_before       = error_words_seen;
    model_words_before = model.error_words;
    error_word_cycles.delete();
    for (int i = 0; i < 4; i++) begin
      automatic int unsigned extra = (i == 0) ? 0 : $urandom_range(64, 3 * MAX_PACKET_COLS);
      automatic int unsigned gap = $urandom_range(0, 7);
      model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
      model.add_long_packet(pkt_raw_code(CMD_SCAN, MAX_PACKET_COLS - 2 + extra), gap, 100 + 2 * i);
      model.add_packet(pkt_short(CMD_RESET, 16'h0000));
      model.add_clear(null, 1'b0);
      model.add_packet(pkt_short(CMD_TARGET, 16'h0BBB));
      model.add_long_packet(pkt_raw_code(CMD_SCAN, MAX_PACKET_COLS - 2 + extra), gap);
      model.add_long_packet(pkt_raw_code(RSP_SCANR, MAX_PACKET_COLS - 1 + extra), gap);
      p = pkt_short(CMD_TARGET, OWN_ID);
      repeat (MAX_PACKET_COLS - 2 + extra) p.cols.push_back($urandom);
      model.add_long_packet(p, gap);
      model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
      model.add_packet(pkt_short(CMD_RESET, 16'h0000));
    end
    run_phase("overlength");
    check(!model.hold && !error_hold, "error hold after the over-length packets");

    // The acted-on packet fails at its 1,033rd column, so its ERROR word
    // leaves before its T has arrived
    for (int i = 1; i < 4; i++) begin
      automatic bit early = 0;
      check(mark_cycle.exists(100 + 2 * i) && mark_cycle.exists(101 + 2 * i),
            "over-length packet words not driven");
      foreach (error_word_cycles[k]) begin
        if (error_word_cycles[k] > mark_cycle[100+2*i] &&
            error_word_cycles[k] < mark_cycle[101+2*i]) begin
          early = 1;
        end
      end
      check(early, $sformatf(
            "over-length packet %0d: no ERROR word between its 1,033rd column and its T", i));
    end
    check(error_words_seen - words_before == 4 && model.error_words - model_words_before == 4,
          $sformatf(
          "%0d ERROR words for four acted-on over-length packets", error_words_seen - words_before
          ));

    // Bridge SCANs between engine SCANs, RESETs and responses, with the
    // bridge entry cleared in between
    gap_percent = 10;
    regs.ilv    = 2'd1;
    model.regs  = regs;
    model.add_packet(pkt_chselect(16'd5, '{16'h0F0F}));
    model.add_packet(pkt_scan(8'd0, 4'b0010, 1, 12));
    model.add_clear(null, 1'b0);
    for (int i = 0; i < 60; i++) begin
      automatic int unsigned pick = $urandom_range(0, 9);
      if (i % 20 == 0) model.add_packet(pkt_chselect(16'd0, '{16'(i % 40 == 0)}));
      if (pick < 4) begin
        p = fitting_scan(8'd0, $urandom_range(1, 200), 4'($urandom_range(0, 15)) | 4'b0010);
        if (!model.bridge_entry) p = pkt_scan(8'd0, 4'b0010, 1, 5);
      end else if (pick < 7) begin
        p = fitting_scan(8'd5, $urandom_range(1, 100));
      end else if (pick == 7) begin
        p = pkt_short(CMD_RESET, 16'($urandom_range(0, 1)));
      end else begin
        p = pkt_short(CMD_TARGET, OWN_ID);
      end
      model.add_packet(p);
      if ($urandom_range(0, 9) == 0 || model.hold) model.add_clear(null, 1'b0);
    end
    model.add_clear(null, 1'b0);
    run_phase("bridge");
    check(bridge_jobs_seen >= 4, $sformatf("only %0d bridge jobs", bridge_jobs_seen));
    regs         = REGS_RESET;
    model.regs   = regs;

    // Register writes granted at record boundaries under random traffic
    apply_enable = 1;
    model.add_packet(pkt_chselect(16'd0, '{16'h0001}));
    for (int i = 0; i < 200; i++) begin
      automatic int unsigned pick = $urandom_range(0, 9);
      if (pick < 3) p = fitting_scan(busy_group(), $urandom_range(1, 200));
      else if (pick < 5) p = fitting_scan(8'd0, $urandom_range(1, 60));
      else if (pick < 7) p = random_chselect();
      else if (pick < 8) p = pkt_short(CMD_RESET, 16'($urandom_range(0, 1)));
      else p = pkt_short(CMD_TARGET, OWN_ID);
      model.add_packet(p, $urandom_range(0, 3));
    end
    run_phase("apply");
    apply_enable = 0;
    // A request raised in the last cycle of the phase is still open
    while (reg_apply_req) @(posedge core_clk);
    check(grants_seen >= 5, $sformatf("only %0d grants", grants_seen));
    check(longest_wait < 3000, $sformatf("a request waited %0d cycles", longest_wait));

    layout_before_apply = model.layout_errors;
    // A write that changes the interleave waits for the SCAN in flight, and
    // the SCAN behind it is checked with the new setting
    begin
      automatic int unsigned grants_before = grants_seen;
      payload_mode = READY_STALL;
      model.add_packet(pkt_chselect(16'd3, '{16'h00FF}));
      model.add_packet(fitting_scan(8'd3, 200));
      regs.ilv   = 2'd1;
      model.regs = regs;
      model.add_packet(fitting_scan(8'd3, 40));
      model.add_packet(fitting_scan(8'd0, 9));
      regs.ilv = 2'd0;
      model.finish();
      while (model.words.size() != 0) @(posedge core_clk);
      repeat (40) @(posedge core_clk);
      reg_apply_req <= 1'b1;
      request_cycle = cycle;
      repeat (200) @(posedge core_clk);
      check(grants_seen == grants_before, "grant while a SCAN waits for its payload");
      payload_mode = READY_RANDOM;
      while (!reg_apply_grant) @(posedge core_clk);
      regs.ilv = 2'd1;
      run_phase("apply_layout");
      check(model.layout_errors == layout_before_apply, "layout error in the model");
      regs       = REGS_RESET;
      model.regs = regs;
    end

    // Capture timeouts: the abandoned SCAN returns no SCANR and holds until
    // CLEAR, also when ingress has moved past that CLEAR already
    begin
      automatic int unsigned layout_count = model.layout_errors;
      model.add_packet(pkt_chselect(16'd9, '{16'h0033}));
      for (int i = 0; i < 24; i++) begin
        model.add_packet(fitting_scan(8'd9, $urandom_range(1, 80), 4'b0110));
        model.abandon_next = (i % 3 == 1);
        model.add_packet(fitting_scan(8'd9, $urandom_range(1, 80), 4'b0111));
        model.abandon_next = 0;
        model.add_packet(fitting_scan(8'd9, $urandom_range(1, 80), 4'b0010));
        model.add_packet(pkt_short(CMD_RESET, 16'h0000));
        if (i % 2 == 0) model.add_clear(null, 1'b0);
        if (i % 4 == 0) begin
          p = fitting_scan(8'd9, 20);
          p.bad_crc = 1;
          model.add_packet(p);
          model.add_clear(null, 1'b1);
        end
      end
      model.add_clear(null, 1'b0);
      run_phase("abandon");
      check(model.abandons == (CFG.has_capture ? 8 : 0), $sformatf(
            "%0d SCANs abandoned, expected 8", model.abandons));
      check(model.layout_errors == layout_count, "layout errors in the abandon phase");
    end

    // Capture outcomes against the SCANR and the records behind it: reported
    // while the SCAN still streams, long after its payload has gone, and an
    // abandon right after the done of the SCAN before
    begin
      automatic int unsigned abandons_before = model.abandons;
      automatic int unsigned early_before = early_scanrs;
      automatic int unsigned overlaps_before = overlaps;
      gap_percent  = 0;
      capture_mode = CAPTURE_EARLY;
      model.add_packet(pkt_chselect(16'd9, '{16'h0FF3}));
      for (int i = 0; i < 16; i++) begin
        model.add_packet(fitting_scan(8'd9, $urandom_range(40, 300), 4'b0111));
        if (i % 4 == 1) model.add_packet(pkt_scan(8'd9, 4'b0100, 0, 0));
        if (i % 4 == 2) model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
        if (i % 4 == 3) model.add_packet(fitting_scan(8'd9, $urandom_range(1, 40)));
      end
      run_phase("capture_early");

      capture_mode = CAPTURE_LATE;
      resp_mode    = READY_ALWAYS;
      for (int i = 0; i < 10; i++) begin
        model.add_packet(fitting_scan(8'd9, $urandom_range(1, 60), (i % 2 == 0) ? 4'b0110 : 4'b0111
                         ));
        model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
        if (i % 3 == 0) model.add_packet(fitting_scan(8'd9, $urandom_range(1, 20)));
      end
      run_phase("capture_late");

      capture_mode = CAPTURE_EARLY;
      resp_mode    = READY_RANDOM;
      for (int i = 0; i < 8; i++) begin
        model.add_packet(fitting_scan(8'd9, $urandom_range(100, 300), 4'b0111));
        if (i % 2 == 1) model.add_packet(fitting_scan(8'd9, $urandom_range(1, 30)));
        model.abandon_next = 1;
        if (i % 4 == 0) p = pkt_scan(8'd9, 4'b0100, 0, 0);
        else p = fitting_scan(8'd9, $urandom_range(1, 80), 4'b0111);
        model.add_packet(p);
        model.abandon_next = 0;
        model.add_packet(pkt_short(CMD_TARGET, OWN_ID));
        model.add_packet(fitting_scan(8'd9, $urandom_range(1, 40), 4'b0110));
        model.add_clear(null, i % 2 == 0);
      end
      run_phase("abandon_after_done");
      capture_mode = CAPTURE_RANDOM;
      gap_percent  = 20;
      check(model.abandons - abandons_before == (CFG.has_capture ? 8 : 0), $sformatf(
            "%0d SCANs abandoned after a done, expected 8", model.abandons - abandons_before));
      if (CFG.has_capture) begin
        check(early_scanrs > early_before,
              "no SCANR of a capturing SCAN left before the engine emptied");
        check(overlaps > overlaps_before, "no SCAN handed over behind a capturing SCAN in flight");
      end
      $display("capture order: %0d early SCANRs, %0d hand-overs behind a capturing SCAN",
               early_scanrs - early_before, overlaps - overlaps_before);
    end

    // RX buffer overflow with the executor stalled by its responses
    overflow_allowed = 1;
    overflow_phase   = 1;
    lost_records     = 0;
    resp_mode        = READY_STALL;
    gap_percent      = 0;
    for (int i = 0; i < 9400; i++) model.add_packet(pkt_short(CMD_RESET, 16'h0000));
    model.add_clear(null, 1'b0);
    model.finish();
    while (model.words.size() != 0) @(posedge core_clk);
    repeat (20) @(posedge core_clk);
    resp_mode = READY_RANDOM;
    run_phase("overflow");
    check(overflow_seen > 0 && lost_records > 0, $sformatf(
          "%0d overflows, %0d records lost", overflow_seen, lost_records));
    overflow_phase   = 0;
    overflow_allowed = 0;
    overflow_seen    = 0;
    model.add_packet(pkt_short(CMD_RESET, 16'h0001));
    run_phase("after_overflow");

    // Deselect: acted-on commands are forwarded from here on
    begin
      int unsigned forwarded_before;
      forwarded_before = model.forwarded;
      model.add_packet(pkt_short(CMD_TARGET, 16'h0CCC));
      for (int i = 0; i < 20; i++)
      model.add_packet(($urandom_range(0, 1) == 0) ? random_chselect() : pkt_short(
                       CMD_RESET, 16'h0000));
      run_phase("deselect");
      check(!selected && model.forwarded - forwarded_before == 21,
            "commands not forwarded after deselect");
    end

    // CLEAR markers alone keep a deselected device free of pending work
    desel_cycles = 0;
    desel_watch  = 1;
    for (int i = 0; i < 8; i++) begin
      model.add_packet(random_chselect());
      model.add_clear(null, i % 2 == 1);
    end
    run_phase("desel_clear");
    desel_watch = 0;
    check(desel_cycles == 0, $sformatf(
          "desel_pending for %0d cycles with only CLEAR markers queued", desel_cycles));

    // A RESETR held back keeps the device pending after TARGET deselects it,
    // with FAIL and CLEAR markers queued behind
    begin
      automatic int unsigned missed = 0;
      model.add_packet(pkt_short(CMD_TARGET, model.target_id));
      run_phase("reselect");
      resp_mode = READY_STALL;
      model.add_packet(pkt_short(CMD_RESET, 16'h0000));
      p         = pkt_short(CMD_RESET, 16'h0000);
      p.bad_crc = 1;
      model.add_packet(p);
      model.add_packet(pkt_short(CMD_TARGET, 16'h0CCC));
      model.add_clear(null, 1'b0);
      model.finish();
      while (selected) @(posedge core_clk);
      @(posedge core_clk);
      repeat (200) begin
        @(posedge core_clk);
        if (!desel_pending) missed++;
      end
      check(missed == 0, $sformatf(
            "desel_pending low for %0d cycles with a RESETR held back", missed));
      resp_mode = READY_RANDOM;
      run_phase("desel_response");
    end
    for (int i = 0; i < 60; i++) model.add_packet(random_packet());
    run_phase("random2");

    // RAW with COUNT 1, 1,000 and 0, each followed by records that must wait
    // for the end of its loop
    begin
      automatic logic [31:0] counts[3] = '{32'd1, 32'd1000, 32'd0};
      automatic int unsigned loops_before = raw_loops;
      model.add_clear(null, 1'b0);
      model.add_packet(pkt_short(CMD_TARGET, model.target_id));
      foreach (counts[i]) begin
        automatic cmd_pkt p = pkt_short(CMD_RAW, 16'h0000);
        p.cols.push_back(be32(counts[i]));
        model.add_packet(p);
        model.add_packet(pkt_short(CMD_RESET, 16'h0000));
        model.add_packet(random_chselect());
      end
      run_phase("raw");
      check(raw_loops - loops_before == (CFG.has_raw ? 3 : 0), "RAW loops in the raw phase");
    end

    check(trst_requests != 0 && trst_grants == trst_requests, $sformatf(
          "%0d grants for %0d RESET TRSTs", trst_grants, trst_requests));

    $display(
        "checks %0d, errors %0d, responses %0d, format errors %0d, ERROR words %0d, quiet TARGETs %0d",
        checks, errors, resp_seen, format_seen, error_words_seen, model.quiet_records);
    if (errors == 0 && checks >= MIN_CHECKS) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors, %0d checks (minimum %0d)", errors, checks, MIN_CHECKS);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge core_clk);
    $fatal(1, "watchdog: test hangs");
  end

endmodule
