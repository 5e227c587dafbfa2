// =============================================================================
// ppr_tap_shift.sv : TAP controller with instruction and data registers
// =============================================================================
module ppr_tap_shift
  import ppr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Controller inputs, taken when step is high
    input logic step,
    input logic tms,
    input logic tdi,
    input logic force_reset,

    // Capture values
    input logic       [IDCODE_BITS-1:0] idcode,
    input reg_words_t                   words,
    input logic       [STATUS_BITS-1:0] status,
    input cmp_snap_t                    compare,

    // Controller view
    output tap_state_e state,
    output tap_state_e state_next,
    output logic       tdo_bit,

    // Update-DR of a writable register
    output logic    wr_valid,
    output reg_wr_t wr
);

  tap_state_e                   state_q;
  logic       [    IR_BITS-1:0] ir_q;
  logic       [    IR_BITS-1:0] ir_shift_q;
  logic       [DR_MAX_BITS-1:0] dr_q;

  ppr_tap_fsm u_fsm (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .tms        (tms),
      .force_reset(force_reset),
      .state      (state_q),
      .state_next (state_next)
  );

  // ---------------------------------------------------------------------------
  // Instruction register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_q       <= IR_IDCODE;
      ir_shift_q <= IR_CAPTURE_VALUE;
    end else if (force_reset) begin
      ir_q <= IR_IDCODE;
    end else if (step) begin
      unique case (state_q)
        TAP_RESET:      ir_q <= IR_IDCODE;
        TAP_CAPTURE_IR: ir_shift_q <= IR_CAPTURE_VALUE;
        TAP_SHIFT_IR:   ir_shift_q <= {tdi, ir_shift_q[IR_BITS-1:1]};
        TAP_UPDATE_IR:  ir_q <= ir_shift_q;
        default:        ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Data register selection
  // ---------------------------------------------------------------------------
  // Every code without a register of its own selects BYPASS.
  typedef enum logic [2:0] {
    LEN_BYPASS,
    LEN_LINK,
    LEN_WORD,
    LEN_STATUS,
    LEN_COMPARE
  } dr_len_e;

  dr_len_e                    dr_len;
  logic                       writable;
  reg_sel_e                   target;
  logic     [DR_MAX_BITS-1:0] captured;

  always_comb begin
    dr_len   = LEN_BYPASS;
    writable = 1'b0;
    target   = REG_LINK;
    captured = '0;
    unique case (ir_q)
      IR_IDCODE: begin
        dr_len   = LEN_WORD;
        captured = DR_MAX_BITS'(idcode);
      end
      IR_LINK: begin
        dr_len   = LEN_LINK;
        writable = 1'b1;
        target   = REG_LINK;
        captured = DR_MAX_BITS'(words[REG_LINK][LINK_BITS-1:0]);
      end
      IR_SCAN: begin
        dr_len   = LEN_WORD;
        writable = 1'b1;
        target   = REG_SCAN;
        captured = DR_MAX_BITS'(words[REG_SCAN]);
      end
      IR_GROUP: begin
        dr_len   = LEN_WORD;
        writable = 1'b1;
        target   = REG_GROUP;
        captured = DR_MAX_BITS'(words[REG_GROUP]);
      end
      IR_CAPTURE: begin
        dr_len   = LEN_WORD;
        writable = 1'b1;
        target   = REG_CAPTURE;
        captured = DR_MAX_BITS'(words[REG_CAPTURE]);
      end
      IR_STATUS: begin
        dr_len   = LEN_STATUS;
        captured = DR_MAX_BITS'(status);
      end
      IR_COMPARE: begin
        dr_len   = LEN_COMPARE;
        writable = 1'b1;
        target   = REG_COMPARE;
        captured = {compare, words[REG_COMPARE]};
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Data register
  // ---------------------------------------------------------------------------
  // TDI enters at the top bit of the selected length, so the register is
  // exactly as long as the instruction's register.
  logic [DR_MAX_BITS-1:0] shifted;

  always_comb begin
    shifted = {1'b0, dr_q[DR_MAX_BITS-1:1]};
    unique case (dr_len)
      LEN_LINK:    shifted[LINK_BITS-1] = tdi;
      LEN_WORD:    shifted[REG_WORD_BITS-1] = tdi;
      LEN_STATUS:  shifted[STATUS_BITS-1] = tdi;
      LEN_COMPARE: shifted[COMPARE_BITS-1] = tdi;
      default:     shifted[0] = tdi;
    endcase
  end

  always_ff @(posedge clk) begin
    if (step && !force_reset) begin
      if (state_q == TAP_CAPTURE_DR) begin
        dr_q <= captured;
      end else if (state_q == TAP_SHIFT_DR) begin
        dr_q <= shifted;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign state = state_q;
  assign tdo_bit = (state_q == TAP_SHIFT_IR) ? ir_shift_q[0] : dr_q[0];
  assign wr_valid = step && !force_reset && state_q == TAP_UPDATE_DR && writable;
  assign wr.sel = target;
  assign wr.value = (dr_len == LEN_LINK) ? REG_WORD_BITS'(dr_q[LINK_BITS-1:0])
                                         : dr_q[REG_WORD_BITS-1:0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ir_q));
  assert property (@(posedge clk) disable iff (!rst_n)
      step && state_q == TAP_RESET |=> ir_q == IR_IDCODE);
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !$isunknown(wr));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
