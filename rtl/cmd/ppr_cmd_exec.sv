// =============================================================================
// ppr_cmd_exec.sv : in-order record execution and response headers
// =============================================================================
module ppr_cmd_exec
  import ppr_pkg::*;
  import ppr_cmd_exec_pkg::*;
#(
    parameter ppr_cfg_t CFG = CFG_BUILD
) (
    input  logic                          core_clk,
    input  logic                          core_rst_n,
    input  logic                          rec_valid,
    input  rec_beat_t                     rec,
    output logic                          rec_ready,
    output logic                          scan_desc_valid,
    output scan_desc_t                    scan_desc,
    input  logic                          scan_desc_ready,
    output logic                          payload_valid,
    output colword_t                      payload,
    input  logic                          payload_ready,
    output logic                          chsel_valid,
    output chsel_wr_t                     chsel,
    input  sel_count_t                    sel_count,
    input  logic                          scan_idle,
    input  logic                          capture_done,
    input  logic                          scan_abandon,
    output logic                          bridge_job_valid,
    output scan_job_t                     bridge_job,
    input  logic                          bridge_job_ready,
    output logic                          bridge_pay_valid,
    output colword_t                      bridge_pay,
    input  logic                          bridge_pay_ready,
    input  logic                          bridge_idle,
    input  logic                          reg_apply_req,
    output logic                          reg_apply_grant,
    input  logic       [             1:0] ilv,
    input  logic       [ROUND_BITS_W-1:0] round_bits,
    input  logic       [  NUM_GROUPS-1:0] group_set,
    input  logic       [             1:0] compare_mode,
    output logic                          resp_valid,
    output resp_col_t                     resp,
    input  logic                          resp_ready,
    output logic                          tap_reset_valid,
    output logic                          tap_reset_trst,
    input  logic                          raw_active,
    output logic                          error_hold,
    output logic                          layout_error,
    output logic                          abandon_error,
    output logic                          fail_mark,
    output logic                          clear_mark,
    output logic                          busy
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  // Cycles after a transfer to the scan engine before scan_idle is believed,
  // covering the engine's own registers and the popcount pipeline.
  localparam int unsigned IDLE_GUARD = 4;
  localparam int unsigned GUARD_W = $clog2(IDLE_GUARD + 1);
  // Cycles after a grant before the registers are believed applied
  localparam int unsigned APPLY_WAIT = 2;
  localparam int unsigned APPLY_W = $clog2(APPLY_WAIT + 1);
  localparam int unsigned ENTRY_W = $clog2(NUM_GROUPS + 1);
  localparam int unsigned ENTRY_INDEX_W = $clog2(NUM_GROUPS);
  localparam logic [WORD_COLS-1:0] PAYLOAD_FIRST_COLS = 8'b1111_1000;

  typedef enum logic [2:0] {
    ST_HEAD,
    ST_STREAM,
    ST_DROP,
    ST_GATHER,
    ST_CHS_WAIT,
    ST_CHS_WRITE
  } state_e;

  function automatic logic [31:0] be32(logic [31:0] col);
    return {col[7:0], col[15:8], col[23:16], col[31:24]};
  endfunction

  // S column of a response: the command's fields under the response code
  function automatic logic [COL_BITS-1:0] resp_s_col(logic [15:0] fields, logic [7:0] code);
    return {fields, code, CHAR_SOP};
  endfunction

  function automatic logic is_scan(rec_kind_e kind, logic [7:0] code);
    return kind == REC_PACKET && code == CMD_SCAN;
  endfunction

  // Code in bits 7:0 and SCAN ID in bits 15:8
  function automatic logic is_bridge_scan(rec_kind_e kind, logic [15:0] code_id);
    return is_scan(kind, code_id[7:0]) && code_id[15:8] == SCAN_ID_BRIDGE;
  endfunction

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  logic      beat_pop;
  logic      header_pop;
  rec_beat_t head_beat;
  logic      head_beat_valid;
  header_t   head;
  header_t   next;
  logic      head_valid;
  logic      next_valid;
  logic      packet_queued;

  ppr_cmd_record_queue #(
      .record_t       (rec_beat_t),
      .record_header_t(header_t)
  ) u_records (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .rec_valid      (rec_valid),
      .rec            (rec),
      .rec_ready      (rec_ready),
      .beat_pop       (beat_pop),
      .header_pop     (header_pop),
      .head_beat      (head_beat),
      .head_beat_valid(head_beat_valid),
      .head           (head),
      .next           (next),
      .head_valid     (head_valid),
      .next_valid     (next_valid),
      .packet_queued  (packet_queued)
  );

  // ---------------------------------------------------------------------------
  // Layout check
  // ---------------------------------------------------------------------------
  // The check runs on the head SCAN, or on the SCAN after a head that streams.
  // Its result counts once its inputs have held still through the pipeline.
  state_e state_q;
  logic hold_q;
  logic head_issued_q;
  logic head_rejected_q;
  logic next_issued_q;
  logic next_rejected_q;
  logic tables_pending_q;
  logic bridge_entry_q;
  logic bridge_busy_q;
  logic capture_pending_q;
  logic raw_wait_q;
  logic [APPLY_W-1:0] apply_wait_q;
  logic trst_hold_q;
  logic apply_block;
  logic start_block;

  // A waiting register write, a bridge SCAN and an unresolved capture hold
  // back every record after the head SCAN that caused them. A RAW holds back
  // every record until its loop has ended. A RESET of type TRST holds back
  // every record until the grant at which the register file applies it.
  assign apply_block = reg_apply_req || apply_wait_q != '0 || trst_hold_q;
  assign start_block = !head_issued_q && (apply_block || bridge_busy_q || capture_pending_q ||
                                          raw_wait_q || raw_active);

  logic                        check_head;
  logic                        check_next;
  logic      [  COL_BITS-1:16] check_s_col;
  logic      [   COL_BITS-1:0] check_col1;
  logic      [   COL_BITS-1:0] check_col2;
  logic                        check_pass;
  logic      [FRAMES_BITS-1:0] check_resp_frames;
  check_in_t                   check_in;
  logic                        check_done;

  assign check_head = state_q == ST_HEAD && head_valid && is_scan(
      head.kind, head.s_col[15:8]
  ) && !hold_q && !head_issued_q && !head_rejected_q && !start_block;
  // A bridge SCAN is checked only at the head, where it can wait for the
  // engine to empty
  assign check_next = state_q == ST_STREAM && next_valid && is_scan(
      next.kind, next.s_col[15:8]
  ) && !is_bridge_scan(
      next.kind, next.s_col[23:8]
  ) && !next_issued_q && !next_rejected_q && !apply_block && !bridge_busy_q && !hold_q &&
      !scan_abandon;
  assign check_s_col = check_head ? head.s_col[COL_BITS-1:16] : next.s_col[COL_BITS-1:16];
  assign check_col1 = check_head ? head.col1 : next.col1;
  assign check_col2 = check_head ? head.col2 : next.col2;

  always_comb begin
    check_in.target       = check_next;
    check_in.id           = check_s_col[23:16];
    check_in.frames       = FRAMES_BITS'(be32(check_col1));
    check_in.cycles       = be32(check_col2);
    check_in.ilv          = ilv;
    check_in.round_bits   = round_bits;
    check_in.group_set    = group_set;
    check_in.compare_mode = compare_mode;
    check_in.bridge_entry = bridge_entry_q;
    check_in.counts       = sel_count;
  end

  ppr_cmd_scan_check #(
      .CFG    (CFG),
      .check_t(check_in_t)
  ) u_check (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .check_head       (check_head),
      .check_next       (check_next),
      .check_in         (check_in),
      .tables_pending   (tables_pending_q),
      .check_done       (check_done),
      .check_pass       (check_pass),
      .check_resp_frames(check_resp_frames)
  );

  // ---------------------------------------------------------------------------
  // Response queue
  // ---------------------------------------------------------------------------
  logic        [CHS_BEATS-1:0][WORD_BITS-1:0] chs_q;
  logic        [ CHS_COLS-1:0][ COL_BITS-1:0] chs_cols;
  resp_entry_t                                resp_new;
  logic                                       resp_push;
  logic                                       resp_drop;
  logic                                       resp_room;
  logic                                       resp_empty;
  logic                                       chs_queued;
  logic                                       emit_load;
  emit_e                                      emit_load_mode;

  assign chs_cols = chs_q;

  ppr_cmd_response_queue #(
      .entry_t   (resp_entry_t),
      .response_t(resp_col_t)
  ) u_responses (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .resp_push      (resp_push),
      .resp_new       (resp_new),
      .resp_drop      (resp_drop),
      .emit_load      (emit_load),
      .emit_load_mode (emit_load_mode),
      .capture_pending(capture_pending_q),
      .chs_cols       (chs_cols),
      .resp_valid     (resp_valid),
      .resp           (resp),
      .resp_ready     (resp_ready),
      .resp_room      (resp_room),
      .resp_empty     (resp_empty),
      .chs_queued     (chs_queued)
  );

  // ---------------------------------------------------------------------------
  // Scan engine hand-over
  // ---------------------------------------------------------------------------
  logic [GUARD_W-1:0] guard_q;
  logic               idle_ok;
  logic               desc_next_q;
  logic               check_bridge;
  logic               issue;
  logic               reject;
  logic               capture_resolved;

  // The bridge counts as part of the engine
  assign idle_ok = scan_idle && bridge_idle && guard_q == '0;
  assign check_bridge = check_in.id == SCAN_ID_BRIDGE;
  // An abandoned SCAN puts the executor in error hold under a streaming record,
  // so nothing checked behind it may be issued
  assign issue        = check_done && check_pass && !scan_desc_valid && resp_room &&
      !capture_pending_q && !hold_q && !scan_abandon &&
      (!check_bridge || (idle_ok && !bridge_job_valid));
  assign reject = check_done && !check_pass;

  // The engine reports exactly one outcome per capturing SCAN, in SCAN order,
  // and only one such SCAN is unresolved at a time.
  assign capture_resolved = capture_pending_q && capture_done;

  // Register writes wait for a record boundary with the engine empty
  assign reg_apply_grant = reg_apply_req && state_q == ST_HEAD && !head_issued_q &&
      !scan_desc_valid && !bridge_job_valid && idle_ok && !tables_pending_q && apply_wait_q == '0;

  // ---------------------------------------------------------------------------
  // Record sequencer
  // ---------------------------------------------------------------------------
  logic   [           7:0] head_code;
  logic                    head_quiet;
  logic   [          15:0] head_field;
  logic   [          15:0] head_entries;
  logic                    head_streams;
  logic                    stream_ready;
  logic                    stream_valid;
  logic                    head_bridge;
  logic   [ WORD_COLS-1:0] stream_cols;
  logic                    stream_has_cols;
  logic                    done;
  state_e                  state_next;
  logic                    hold_next;
  logic   [  COL_BITS-1:0] emit_load_col0;
  logic   [RESP_LEN_W-1:0] emit_load_len;
  logic                    tap_reset;
  logic                    raw_taken;
  logic                    chs_start;
  logic                    gather;
  logic   [   ENTRY_W-1:0] entry_q;
  logic   [           1:0] gather_q;
  logic                    layout_fail;
  logic                    fail_taken;
  logic                    clear_taken;

  assign head_code = head.s_col[15:8];
  assign head_quiet = head.s_col[7:0] != CHAR_SOP;
  assign head_field = {head.s_col[23:16], head.s_col[31:24]};
  assign head_entries = {head.col1[7:0], head.col1[15:8]};

  // A SCAN streams only after its own descriptor or bridge job has been taken
  assign head_bridge = is_bridge_scan(head.kind, head.s_col[23:8]);
  assign head_streams = is_scan(
      head.kind, head.s_col[15:8]
  ) && head_issued_q && !(scan_desc_valid && !desc_next_q) && !bridge_job_valid;
  assign stream_cols = head_beat.beat.col_valid & (head_beat.beat.first ? PAYLOAD_FIRST_COLS : '1);
  assign stream_has_cols = stream_cols != '0;
  assign stream_ready = !stream_has_cols || (head_bridge ? bridge_pay_ready : payload_ready);
  assign payload_valid = stream_valid && !head_bridge;
  assign bridge_pay_valid = stream_valid && head_bridge;

  always_comb begin
    payload.first     = head_beat.beat.first;
    payload.last      = head_beat.beat.last;
    payload.col_valid = stream_cols;
    payload.data      = head_beat.beat.data;
  end

  assign bridge_pay = payload;

  always_comb begin
    state_next     = state_q;
    hold_next      = hold_q;
    beat_pop       = 1'b0;
    done           = 1'b0;
    emit_load      = 1'b0;
    emit_load_mode = EMIT_ONE;
    emit_load_col0 = '0;
    emit_load_len  = RESP_LEN_W'(1);
    tap_reset      = 1'b0;
    raw_taken      = 1'b0;
    chs_start      = 1'b0;
    gather         = 1'b0;
    layout_fail    = 1'b0;
    fail_taken     = 1'b0;
    clear_taken    = 1'b0;
    stream_valid   = 1'b0;

    unique case (state_q)
      ST_HEAD: begin
        if (head_valid && !start_block) begin
          if (head.kind == REC_FAIL) begin
            hold_next  = 1'b1;
            beat_pop   = 1'b1;
            done       = 1'b1;
            fail_taken = 1'b1;
          end else if (head.kind == REC_CLEAR) begin
            hold_next   = 1'b0;
            beat_pop    = 1'b1;
            done        = 1'b1;
            clear_taken = 1'b1;
          end else if (hold_q && !head_issued_q) begin
            // Dropped in hold, except a SCAN already handed over, whose
            // payload the engine drains
            beat_pop   = 1'b1;
            done       = head_beat.beat.last;
            state_next = head_beat.beat.last ? ST_HEAD : ST_DROP;
          end else begin
            unique case (head_code)
              CMD_CONFIG, CMD_TARGET: begin
                if (head_quiet || resp_room) begin
                  emit_load      = !head_quiet;
                  emit_load_col0 = resp_s_col(head.s_col[31:16], head_code | RESP_FLAG);
                  beat_pop       = 1'b1;
                  done           = head_beat.beat.last;
                  state_next     = head_beat.beat.last ? ST_HEAD : ST_DROP;
                end
              end
              CMD_RESET: begin
                if (resp_room && idle_ok) begin
                  emit_load      = 1'b1;
                  emit_load_col0 = resp_s_col(head.s_col[31:16], RSP_RESETR);
                  tap_reset      = 1'b1;
                  beat_pop       = 1'b1;
                  done           = head_beat.beat.last;
                  state_next     = head_beat.beat.last ? ST_HEAD : ST_DROP;
                end
              end
              // Ingress passes RAW only in a build with RAW mode
              CMD_RAW: begin
                if (resp_empty && idle_ok) begin
                  emit_load      = 1'b1;
                  emit_load_mode = EMIT_FIELDS;
                  emit_load_col0 = resp_s_col(head.s_col[31:16], RSP_RAWR);
                  emit_load_len  = RESP_LEN_W'(2);
                  raw_taken      = 1'b1;
                  beat_pop       = 1'b1;
                  done           = head_beat.beat.last;
                  state_next     = head_beat.beat.last ? ST_HEAD : ST_DROP;
                end
              end
              CMD_CHSELECT: begin
                if (!chs_queued) begin
                  gather     = 1'b1;
                  beat_pop   = 1'b1;
                  state_next = head_beat.beat.last ? ST_CHS_WAIT : ST_GATHER;
                end
              end
              CMD_SCAN: begin
                if (head_rejected_q) begin
                  hold_next   = 1'b1;
                  layout_fail = 1'b1;
                  beat_pop    = 1'b1;
                  done        = head_beat.beat.last;
                  state_next  = head_beat.beat.last ? ST_HEAD : ST_DROP;
                end else if (head_streams) begin
                  stream_valid = stream_has_cols;
                  if (stream_ready) begin
                    beat_pop   = 1'b1;
                    done       = head_beat.beat.last;
                    state_next = head_beat.beat.last ? ST_HEAD : ST_STREAM;
                  end
                end
              end
              default: begin
                beat_pop   = 1'b1;
                done       = head_beat.beat.last;
                state_next = head_beat.beat.last ? ST_HEAD : ST_DROP;
              end
            endcase
          end
        end
      end

      ST_STREAM: begin
        if (head_beat_valid) begin
          stream_valid = stream_has_cols;
          if (stream_ready) begin
            beat_pop = 1'b1;
            if (head_beat.beat.last) begin
              done       = 1'b1;
              state_next = ST_HEAD;
            end
          end
        end
      end

      ST_DROP: begin
        if (head_beat_valid) begin
          beat_pop = 1'b1;
          if (head_beat.beat.last) begin
            done       = 1'b1;
            state_next = ST_HEAD;
          end
        end
      end

      ST_GATHER: begin
        if (head_beat_valid) begin
          gather   = 1'b1;
          beat_pop = 1'b1;
          if (head_beat.beat.last) begin
            state_next = ST_CHS_WAIT;
          end
        end
      end

      ST_CHS_WAIT: begin
        if (idle_ok && resp_room) begin
          emit_load      = 1'b1;
          emit_load_mode = EMIT_CHS;
          emit_load_col0 = resp_s_col(head.s_col[31:16], RSP_CHSELECTR);
          emit_load_len  = RESP_LEN_W'(2 + 32'(head_entries[ENTRY_W-1:1]));
          chs_start      = 1'b1;
          state_next     = ST_CHS_WRITE;
        end
      end

      default: begin
        if (32'(entry_q) + 1 >= 32'(head_entries)) begin
          done       = 1'b1;
          state_next = ST_HEAD;
        end
      end
    endcase
  end

  assign header_pop = done;

  // Response entries
  assign resp_push  = issue || emit_load;
  assign resp_drop  = scan_abandon;

  always_comb begin
    if (issue) begin
      resp_new = '{
          mode: EMIT_FIELDS,
          len: RESP_LEN_W'(3),
          col0: resp_s_col(check_s_col[31:16], RSP_SCANR),
          col1: be32(32'(check_resp_frames)),
          col2: check_col2,
          frames: check_resp_frames
      };
    end else begin
      resp_new = '{
          mode: emit_load_mode,
          len: emit_load_len,
          col0: emit_load_col0,
          col1: head.col1,
          col2: '0,
          frames: '0
      };
    end
  end

  // Table writes, one entry per cycle
  assign chsel_valid = state_q == ST_CHS_WRITE;

  // Entry k is bytes 6 + 2k and 7 + 2k of the record, high byte first. A
  // record holds at most one entry per group, so the table of entries has a
  // power-of-two size and every index reads inside it.
  logic [        CHS_COLS*4-1:0][ 7:0] chs_bytes;
  logic [(1<<ENTRY_INDEX_W)-1:0][15:0] chs_entries;

  assign chs_bytes = chs_q;

  always_comb begin
    for (int unsigned k = 0; k < (1 << ENTRY_INDEX_W); k++) begin
      chs_entries[k] = {chs_bytes[6+2*k], chs_bytes[7+2*k]};
    end
  end

  always_comb begin
    chsel.entry = chs_entries[entry_q[ENTRY_INDEX_W-1:0]];
    if (head_field == 16'(GROUP_BCAST) || head_field == 16'(SCAN_ID_BRIDGE)) begin
      chsel.group = head_field[7:0];
    end else begin
      chsel.group = head_field[7:0] + 8'(entry_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q           <= ST_HEAD;
      hold_q            <= 1'b0;
      head_issued_q     <= 1'b0;
      head_rejected_q   <= 1'b0;
      next_issued_q     <= 1'b0;
      next_rejected_q   <= 1'b0;
      tables_pending_q  <= 1'b0;
      bridge_entry_q    <= 1'b0;
      bridge_busy_q     <= 1'b0;
      capture_pending_q <= 1'b0;
      raw_wait_q        <= 1'b0;
      apply_wait_q      <= '0;
      trst_hold_q       <= 1'b0;
      bridge_job_valid  <= 1'b0;
      bridge_job        <= '0;
      guard_q           <= '0;
      desc_next_q       <= 1'b0;
      scan_desc_valid   <= 1'b0;
      scan_desc         <= '0;
      entry_q           <= '0;
      gather_q          <= '0;
      chs_q             <= '0;
      tap_reset_valid   <= 1'b0;
      tap_reset_trst    <= 1'b0;
      layout_error      <= 1'b0;
      abandon_error     <= 1'b0;
      fail_mark         <= 1'b0;
      clear_mark        <= 1'b0;
    end else begin
      state_q <= state_next;
      hold_q  <= hold_next || scan_abandon;

      // Issue and reject flags move with the header queue. A grant voids the
      // rejections, so those SCANs are checked again with the new settings.
      if (done) begin
        head_issued_q   <= next_issued_q || (issue && check_next);
        head_rejected_q <= next_rejected_q || (reject && check_next);
        next_issued_q   <= 1'b0;
        next_rejected_q <= 1'b0;
      end else if (reg_apply_grant) begin
        head_rejected_q <= 1'b0;
        next_rejected_q <= 1'b0;
      end else begin
        if (issue && check_head) head_issued_q <= 1'b1;
        if (reject && check_head) head_rejected_q <= 1'b1;
        if (issue && check_next) next_issued_q <= 1'b1;
        if (reject && check_next) next_rejected_q <= 1'b1;
      end

      // Register apply
      if (reg_apply_grant) begin
        apply_wait_q <= APPLY_W'(APPLY_WAIT);
      end else if (apply_wait_q != '0) begin
        apply_wait_q <= apply_wait_q - 1'b1;
      end
      if (tap_reset && head_field == RESET_TYPE_TRST) begin
        trst_hold_q <= 1'b1;
      end else if (reg_apply_grant) begin
        trst_hold_q <= 1'b0;
      end

      // Bridge job, entry and occupancy
      if (issue && check_bridge) begin
        bridge_job_valid       <= 1'b1;
        bridge_job             <= '0;
        bridge_job.desc.id     <= SCAN_ID_BRIDGE;
        bridge_job.desc.icsu   <= check_s_col[27:24];
        bridge_job.desc.frames <= check_in.frames;
        bridge_job.desc.cycles <= check_in.cycles;
        bridge_job.sel[0]      <= 1'b1;
        bridge_job.ilv         <= ilv;
        bridge_job.round_bits  <= (round_bits == '0) ? ROUND_BITS_W'(1) << ilv : round_bits;
      end else if (bridge_job_valid && bridge_job_ready) begin
        bridge_job_valid <= 1'b0;
      end
      if (chsel_valid && chsel.group == SCAN_ID_BRIDGE) begin
        bridge_entry_q <= chsel.entry[0];
      end
      if (issue && check_bridge) begin
        bridge_busy_q <= 1'b1;
      end else if (!head_issued_q && !bridge_job_valid && idle_ok) begin
        bridge_busy_q <= 1'b0;
      end

      // Capture outcome of the last SCAN handed to the engine
      if (issue && !check_bridge && CFG.has_capture && check_s_col[24+ICSU_C]) begin
        capture_pending_q <= 1'b1;
      end else if (scan_abandon || capture_resolved) begin
        capture_pending_q <= 1'b0;
      end

      // Descriptor
      if (issue && !check_bridge) begin
        scan_desc_valid  <= 1'b1;
        scan_desc.id     <= check_s_col[23:16];
        scan_desc.icsu   <= check_s_col[27:24];
        scan_desc.frames <= check_in.frames;
        scan_desc.cycles <= check_in.cycles;
        desc_next_q      <= check_next && !done;
      end else begin
        if (scan_desc_valid && scan_desc_ready) begin
          scan_desc_valid <= 1'b0;
        end
        if (done) begin
          desc_next_q <= 1'b0;
        end
      end

      // Engine activity and table settling
      if ((scan_desc_valid && scan_desc_ready) || (payload_valid && payload_ready) || chsel_valid ||
          (bridge_job_valid && bridge_job_ready) || (bridge_pay_valid && bridge_pay_ready)) begin
        guard_q <= GUARD_W'(IDLE_GUARD);
      end else if (guard_q != '0) begin
        guard_q <= guard_q - 1'b1;
      end
      if (state_q == ST_CHS_WRITE && done) begin
        tables_pending_q <= 1'b1;
      end else if (idle_ok) begin
        tables_pending_q <= 1'b0;
      end

      // RAW waits for its loop to start and then to end
      if (raw_taken) begin
        raw_wait_q <= 1'b1;
      end else if (raw_active) begin
        raw_wait_q <= 1'b0;
      end

      // CH-SELECT record and table writes
      if (gather) begin
        chs_q[gather_q] <= head_beat.beat.data;
        gather_q        <= head_beat.beat.last ? 2'd0 : gather_q + 1'b1;
      end
      if (chs_start) begin
        entry_q <= '0;
      end else if (chsel_valid) begin
        entry_q <= entry_q + 1'b1;
      end

      tap_reset_valid <= tap_reset;
      if (tap_reset) begin
        tap_reset_trst <= head_field == RESET_TYPE_TRST;
      end
      layout_error  <= layout_fail;
      abandon_error <= scan_abandon;
      fail_mark    <= fail_taken;
      clear_mark   <= clear_taken;
    end
  end

  assign error_hold = hold_q;
  // Markers produce no response, so they are left out of the busy flag. The
  // beats of a packet are queued only while its header is.
  assign busy       = packet_queued || !resp_empty || state_q != ST_HEAD ||
      scan_desc_valid || bridge_job_valid || bridge_busy_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  default clocking @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  // The FIFO head always starts the head record when a record begins
  assert property (state_q == ST_HEAD && head_beat_valid |-> head_beat.beat.first);
  assert property (state_q == ST_HEAD && head_valid |-> head_beat.kind == head.kind);
  // Handshakes hold until taken
  assert property (scan_desc_valid && !scan_desc_ready |=> scan_desc_valid && $stable(scan_desc));
  assert property (issue |-> !hold_q);
  assert property (payload_valid && !payload_ready |=> payload_valid && $stable(payload));
  assert property (bridge_job_valid && !bridge_job_ready |=> bridge_job_valid && $stable(
      bridge_job
  ));
  assert property (bridge_pay_valid && !bridge_pay_ready |=> bridge_pay_valid && $stable(
      bridge_pay
  ));
  // One hand-over per check, and a descriptor before its payload
  assert property (!(issue && reject));
  assert property (issue |-> !scan_desc_valid);
  assert property (payload_valid |-> head_issued_q && !(scan_desc_valid && !desc_next_q));
  assert property ($onehot0({check_head, check_next}));
  // Table writes, RESET, bridge jobs and grants only with the engine empty
  assert property (chs_start || tap_reset || raw_taken |-> idle_ok);
  assert property (chsel_valid |-> 32'(entry_q) < NUM_GROUPS);
  assert property (raw_taken |-> !raw_wait_q && !raw_active);
  if (!CFG.has_raw) begin : g_no_raw_check
    assert property (!raw_taken);
  end
  assert property (issue && check_bridge |-> idle_ok && check_head);
  assert property (reg_apply_grant |-> !payload_valid && !bridge_pay_valid && !scan_desc_valid);
  assert property (reg_apply_grant |-> !chs_start && !tap_reset && !issue && beat_pop == 1'b0);
  // From a RESET of type TRST to the grant that applies it no record starts
  assert property (tap_reset && head_field == RESET_TYPE_TRST |=> trst_hold_q);
  assert property (trst_hold_q && !reg_apply_grant |=> trst_hold_q);
  assert property (trst_hold_q |-> !check_head && !check_next && !(state_q == ST_HEAD && beat_pop));
  // One unresolved capture at a time, and an outcome only for it
  assert property (scan_abandon |-> capture_pending_q);
  assert property (capture_done |-> capture_pending_q && !scan_abandon);
  assert property (capture_pending_q |-> !issue);
  // Response queue
  assert property (!(issue && emit_load));
  assert property (bridge_pay_valid |-> bridge_busy_q);
  assert property (chsel_valid |-> 32'(chsel.group) <= NUM_GROUPS || chsel.group == GROUP_BCAST);
  // No SCAN with Capture or Update behind a FAIL marker in the stream, unless
  // a CLEAR marker came between. A shadow of the eight-entry header queue
  // holds that tag.
  logic       fail_open_q;
  logic [2:0] issue_slot;
  logic [7:0] poisoned_q;

  assign issue_slot = check_head ? u_records.header_head_q : u_records.header_head_q + 1'b1;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fail_open_q <= 1'b0;
      poisoned_q  <= '0;
    end else if (rec_valid && rec_ready) begin
      if (rec.beat.first) begin
        poisoned_q[u_records.header_tail_q] <= fail_open_q;
      end
      if (rec.kind == REC_FAIL) begin
        fail_open_q <= 1'b1;
      end else if (rec.kind == REC_CLEAR) begin
        fail_open_q <= 1'b0;
      end
    end
  end

  assert property (!(issue && (check_s_col[24+ICSU_C] || check_s_col[24+ICSU_U]) &&
      poisoned_q[issue_slot]));
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
