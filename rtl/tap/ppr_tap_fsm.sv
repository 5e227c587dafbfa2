// =============================================================================
// ppr_tap_fsm.sv : IEEE 1149.1 TAP controller state machine
// =============================================================================
module ppr_tap_fsm
  import ppr_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       step,
    input  logic       tms,
    input  logic       force_reset,
    output tap_state_e state,
    output tap_state_e state_next
);

  tap_state_e state_q;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (state_q)
      TAP_RESET:      state_next = tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  state_next = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_next = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_next = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_next = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  state_next = tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_next = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_next = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_next = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      default:        state_next = TAP_RESET;
    endcase
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TAP_RESET;
    end else if (force_reset) begin
      state_q <= TAP_RESET;
    end else if (step) begin
      state_q <= state_next;
    end
  end

  assign state = state_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({step, force_reset}));
  assert property (@(posedge clk) disable iff (!rst_n) step && !force_reset |-> !$isunknown(tms));
  assert property (@(posedge clk) disable iff (!rst_n)
      step && !force_reset && tms && state_q == TAP_RESET |=> state_q == TAP_RESET);
  assert property (@(posedge clk) disable iff (!rst_n)
      (step && !force_reset && tms) [* 5] |=> state_q == TAP_RESET);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
