// =============================================================================
// ppr_bridge.sv : packet-driven TAP controller behind SCAN ID 0
// =============================================================================
module ppr_bridge
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG    = CFG_BUILD,
    parameter type      job_t  = scan_job_t,
    parameter type      beat_t = colword_t
) (
    input logic core_clk,
    input logic core_rst_n,

    // SCAN to ID 0 from the executor
    input  logic job_valid,
    input  job_t job,
    output logic job_ready,

    // Its payload columns
    input  logic  pay_valid,
    input  beat_t pay,
    output logic  pay_ready,

    // SCANR payload to the response buffer
    output logic  wr_valid,
    output beat_t wr,
    input  logic  wr_ready,

    output logic idle,

    // RESET of type TMS
    input logic tms_reset,

    // Capture values and register writes
    input  reg_words_t                   words,
    input  logic       [STATUS_BITS-1:0] status,
    input  cmp_snap_t                    compare,
    output logic                         reg_wr_valid,
    output reg_wr_t                      reg_wr
);

  localparam int unsigned POS_BITS = $clog2(MAX_PAYLOAD_FRAMES * COL_BITS) + 1;
  localparam int unsigned BEAT_POS_BITS = $clog2(WORD_BITS);
  localparam int unsigned BEAT_FILL_BITS = BEAT_POS_BITS + 1;

  typedef logic [POS_BITS-1:0] pos_t;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_CAPTURE,
    PHASE_ENTER,
    PHASE_SHIFT,
    PHASE_FINISH,
    PHASE_DRAIN
  } phase_e;

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  phase_e                        phase_q;
  logic                          ir_scan_q;
  logic                          update_q;
  logic                          shift_q;
  logic       [            15:0] shifts_low_q;
  logic       [            15:0] shifts_high_q;
  logic       [             3:0] slot_bits_q;
  logic       [ROUND_BITS_W-1:0] round_bits_q;
  pos_t                          total_bits_q;
  logic                          job_take;
  tap_state_e                    state;
  tap_state_e                    state_next;
  logic                          tdo_bit;
  logic                          parked;
  logic       [             3:0] job_slot_bits;
  logic                          job_ir;

  // One channel needs no selection, and beats are counted by position
  logic                          unused_inputs;
  assign unused_inputs = ^{job.sel, job.desc.id, pay.first};

  assign job_ready     = phase_q == PHASE_IDLE && !wr_valid;
  assign job_take      = job_valid && job_ready;
  assign job_ir        = job.desc.icsu[ICSU_I];
  assign job_slot_bits = 4'(1) << job.ilv;
  assign parked        = state == (job_ir ? TAP_PAUSE_IR : TAP_PAUSE_DR);

  // ---------------------------------------------------------------------------
  // Controller moves
  // ---------------------------------------------------------------------------
  // A capture is reached through Update of whatever scan is open. A SCAN
  // without C continues a scan parked in Pause of the same register, and
  // otherwise passes Capture because the controller has no other way in.
  logic step;
  logic tms;
  logic shift_step;
  logic last_shift;
  logic at_capture;
  logic in_bit_ready;
  logic out_room;
  logic tdi_bit;

  assign at_capture = state == (ir_scan_q ? TAP_CAPTURE_IR : TAP_CAPTURE_DR);
  // The shifts left are counted down in two halves, so no carry runs through
  // all 32 bits in one cycle.
  assign last_shift = shifts_low_q == 16'd1 && shifts_high_q == '0;
  assign shift_step = phase_q == PHASE_SHIFT && in_bit_ready && out_room;

  always_comb begin
    step = 1'b0;
    tms  = 1'b0;
    unique case (phase_q)
      PHASE_CAPTURE: begin
        step = !at_capture;
        unique case (state)
          TAP_RESET:     tms = 1'b0;
          TAP_SELECT_DR: tms = ir_scan_q;
          TAP_SELECT_IR: tms = !ir_scan_q;
          default:       tms = 1'b1;
        endcase
      end
      PHASE_ENTER: begin
        step = state != TAP_SHIFT_DR && state != TAP_SHIFT_IR;
        tms  = state == TAP_PAUSE_DR || state == TAP_PAUSE_IR;
      end
      PHASE_SHIFT: begin
        step = shift_step;
        tms  = last_shift;
      end
      PHASE_FINISH: begin
        if (update_q) begin
          step = state != TAP_IDLE;
          tms  = state != TAP_UPDATE_DR && state != TAP_UPDATE_IR;
        end else begin
          step = state != TAP_PAUSE_DR && state != TAP_PAUSE_IR;
          tms  = state != TAP_EXIT1_DR && state != TAP_EXIT1_IR;
        end
      end
      default: ;
    endcase
  end

  ppr_tap_shift u_shift (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .step       (step),
      .tms        (tms),
      .tdi        (tdi_bit),
      .force_reset(tms_reset),
      .idcode     (CFG.idcode),
      .words      (words),
      .status     (status),
      .compare    (compare),
      .state      (state),
      .state_next (state_next),
      .tdo_bit    (tdo_bit),
      .wr_valid   (reg_wr_valid),
      .wr         (reg_wr)
  );

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  logic in_done;
  logic out_done;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      phase_q       <= PHASE_IDLE;
      ir_scan_q     <= 1'b0;
      update_q      <= 1'b0;
      shift_q       <= 1'b0;
      shifts_low_q  <= '0;
      shifts_high_q <= '0;
      slot_bits_q   <= 4'd1;
      round_bits_q  <= '0;
      total_bits_q  <= '0;
    end else begin
      unique case (phase_q)
        PHASE_IDLE: begin
          if (job_take) begin
            ir_scan_q     <= job_ir;
            update_q      <= job.desc.icsu[ICSU_U];
            shift_q       <= job.desc.icsu[ICSU_S];
            shifts_low_q  <= job.desc.cycles[15:0];
            shifts_high_q <= job.desc.cycles[31:16];
            slot_bits_q   <= job_slot_bits;
            round_bits_q  <= (job.round_bits == '0) ? ROUND_BITS_W'(job_slot_bits) : job.round_bits;
            total_bits_q  <= pos_t'(job.desc.frames) << $clog2(COL_BITS);
            if (job.desc.icsu[ICSU_C:ICSU_U] == '0) begin
              phase_q <= PHASE_DRAIN;
            end else if (job.desc.icsu[ICSU_C] || !parked) begin
              phase_q <= PHASE_CAPTURE;
            end else if (job.desc.icsu[ICSU_S]) begin
              phase_q <= PHASE_ENTER;
            end else begin
              phase_q <= PHASE_FINISH;
            end
          end
        end
        PHASE_CAPTURE: begin
          if (at_capture) begin
            phase_q <= shift_q ? PHASE_ENTER : PHASE_FINISH;
          end
        end
        PHASE_ENTER: begin
          if (!step) begin
            phase_q <= PHASE_SHIFT;
          end
        end
        PHASE_SHIFT: begin
          if (shift_step) begin
            shifts_low_q <= shifts_low_q - 1'b1;
            if (shifts_low_q == '0) begin
              shifts_high_q <= shifts_high_q - 1'b1;
            end
            if (last_shift) begin
              phase_q <= PHASE_FINISH;
            end
          end
        end
        PHASE_FINISH: begin
          if (!step) begin
            phase_q <= PHASE_DRAIN;
          end
        end
        default: begin
          if (in_done && out_done) begin
            phase_q <= PHASE_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Bit position
  // ---------------------------------------------------------------------------
  // SCAN and SCANR share the layout of one channel, so one position serves
  // both payloads. Slot bits are followed by padding up to the round size.
  pos_t       pos_q;
  pos_t       round_start_q;
  logic [3:0] slot_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pos_q         <= '0;
      round_start_q <= '0;
      slot_q        <= '0;
    end else if (job_take) begin
      pos_q         <= '0;
      round_start_q <= '0;
      slot_q        <= '0;
    end else if (shift_step) begin
      if (slot_q == slot_bits_q - 1'b1) begin
        slot_q        <= '0;
        round_start_q <= round_start_q + pos_t'(round_bits_q);
        pos_q         <= round_start_q + pos_t'(round_bits_q);
      end else begin
        slot_q <= slot_q + 1'b1;
        pos_q  <= pos_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Payload in
  // ---------------------------------------------------------------------------
  // The head beat is stored with its first payload column at bit 0, and
  // head_base_q is the payload position of that bit.
  logic [     WORD_BITS-1:0] head_data_q;
  logic                      head_valid_q;
  logic [BEAT_FILL_BITS-1:0] head_bits_q;
  pos_t                      head_base_q;
  pos_t                      next_base_q;
  logic                      last_taken_q;
  pos_t                      head_rel;
  logic                      head_pop;
  logic                      pay_take;
  logic [  COL_IDX_BITS-1:0] pay_low_col;
  logic [BEAT_FILL_BITS-1:0] pay_bits;

  assign head_rel = pos_q - head_base_q;
  assign in_bit_ready = head_valid_q && head_rel < pos_t'(head_bits_q);
  assign tdi_bit = head_data_q[head_rel[BEAT_POS_BITS-1:0]];
  assign head_pop     = head_valid_q && (phase_q == PHASE_DRAIN
      || (phase_q == PHASE_SHIFT && head_rel >= pos_t'(head_bits_q)));
  assign pay_ready = phase_q != PHASE_IDLE && !last_taken_q && (!head_valid_q || head_pop);
  assign pay_take = pay_valid && pay_ready;
  assign in_done = last_taken_q && !head_valid_q;

  always_comb begin
    pay_low_col = '0;
    for (int col = WORD_COLS - 1; col >= 0; col--) begin
      if (pay.col_valid[col]) begin
        pay_low_col = COL_IDX_BITS'(col);
      end
    end
    pay_bits = BEAT_FILL_BITS'($countones(pay.col_valid)) << $clog2(COL_BITS);
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      head_valid_q <= 1'b0;
      head_bits_q  <= '0;
      head_base_q  <= '0;
      next_base_q  <= '0;
      last_taken_q <= 1'b1;
    end else if (job_take) begin
      head_valid_q <= 1'b0;
      next_base_q  <= '0;
      last_taken_q <= job.desc.frames == '0;
    end else begin
      if (pay_take) begin
        head_valid_q <= 1'b1;
        head_bits_q  <= pay_bits;
        head_base_q  <= next_base_q;
        next_base_q  <= next_base_q + pos_t'(pay_bits);
        last_taken_q <= pay.last;
      end else if (head_pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (pay_take) begin
      head_data_q <= pay.data >> (32'(pay_low_col) * COL_BITS);
    end
  end

  // ---------------------------------------------------------------------------
  // Payload out
  // ---------------------------------------------------------------------------
  // One beat is gathered at a time. A beat is sent when the next bit falls
  // past it and, after the last shift, until every column is out.
  logic [WORD_BITS-1:0] out_data_q;
  pos_t                 out_base_q;
  pos_t                 out_rel;
  logic                 emit;
  logic                 emit_free;
  logic                 emit_last;
  pos_t                 emit_rest;

  assign out_rel = pos_q - out_base_q;
  assign out_room = out_rel < pos_t'(WORD_BITS);
  assign out_done = out_base_q >= total_bits_q && !wr_valid;
  assign emit_free = !wr_valid || wr_ready;
  assign emit      = emit_free && out_base_q < total_bits_q
      && ((phase_q == PHASE_SHIFT && !out_room) || phase_q == PHASE_DRAIN);
  assign emit_rest = total_bits_q - out_base_q;
  assign emit_last = emit_rest <= pos_t'(WORD_BITS);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_base_q <= '0;
      wr_valid   <= 1'b0;
    end else begin
      if (job_take) begin
        out_base_q <= '0;
      end else if (emit) begin
        out_base_q <= out_base_q + pos_t'(WORD_BITS);
      end
      if (emit) begin
        wr_valid <= 1'b1;
      end else if (wr_ready) begin
        wr_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (job_take || emit) begin
      out_data_q <= '0;
    end else if (shift_step) begin
      out_data_q[out_rel[BEAT_POS_BITS-1:0]] <= tdo_bit;
    end
    if (emit) begin
      wr.first     <= out_base_q == '0;
      wr.last      <= emit_last;
      wr.col_valid <= emit_last ? WORD_COLS'((1 << (emit_rest >> $clog2(COL_BITS))) - 1) : '1;
      wr.data      <= out_data_q;
    end
  end

  assign idle = phase_q == PHASE_IDLE && !wr_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {job_valid, pay_valid, wr_ready}
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      job_take |-> job.desc.id == SCAN_ID_BRIDGE && job.desc.frames <= FRAMES_BITS'(MAX_PAYLOAD_FRAMES));
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      job_take && job.desc.icsu[ICSU_S] |-> job.desc.cycles != '0 && job.desc.frames != '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) wr_valid && !wr_ready |=> wr_valid && $stable(
      wr
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) wr_valid && !wr.last |-> wr.col_valid == '1);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) pay_take |-> pay.col_valid != '0);
  // Every shifted bit lies inside both payloads
  assert property (@(posedge core_clk) disable iff (!core_rst_n) shift_step |-> pos_q < total_bits_q);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      phase_q == PHASE_SHIFT && head_valid_q && !head_pop |-> head_rel < pos_t'(head_bits_q) || !in_bit_ready);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) tms_reset |-> phase_q == PHASE_IDLE);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      step && !tms_reset |=> state == $past(
      state_next
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
