// =============================================================================
// tap_fsm_formal.sv : TAP controller against the IEEE 1149.1 state table
// =============================================================================
module tap_fsm_formal
  import ppr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic tms,
    input logic force_reset
);

  tap_state_e state;
  tap_state_e state_next;

  ppr_tap_fsm u_fsm (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .tms        (tms),
      .force_reset(force_reset),
      .state      (state),
      .state_next (state_next)
  );

  // ---------------------------------------------------------------------------
  // Reference table
  // ---------------------------------------------------------------------------
  // Rows of the standard's state diagram: the state reached with TMS low and
  // with TMS high. The DR and IR columns share their shape.
  function automatic tap_state_e table_next(tap_state_e from, logic tms_bit);
    tap_state_e low;
    tap_state_e high;
    case (from)
      TAP_RESET: begin
        low  = TAP_IDLE;
        high = TAP_RESET;
      end
      TAP_IDLE: begin
        low  = TAP_IDLE;
        high = TAP_SELECT_DR;
      end
      TAP_SELECT_DR: begin
        low  = TAP_CAPTURE_DR;
        high = TAP_SELECT_IR;
      end
      TAP_SELECT_IR: begin
        low  = TAP_CAPTURE_IR;
        high = TAP_RESET;
      end
      TAP_CAPTURE_DR, TAP_SHIFT_DR, TAP_EXIT2_DR: begin
        low  = TAP_SHIFT_DR;
        high = from == TAP_EXIT2_DR ? TAP_UPDATE_DR : TAP_EXIT1_DR;
      end
      TAP_CAPTURE_IR, TAP_SHIFT_IR, TAP_EXIT2_IR: begin
        low  = TAP_SHIFT_IR;
        high = from == TAP_EXIT2_IR ? TAP_UPDATE_IR : TAP_EXIT1_IR;
      end
      TAP_EXIT1_DR, TAP_PAUSE_DR: begin
        low  = TAP_PAUSE_DR;
        high = from == TAP_EXIT1_DR ? TAP_UPDATE_DR : TAP_EXIT2_DR;
      end
      TAP_EXIT1_IR, TAP_PAUSE_IR: begin
        low  = TAP_PAUSE_IR;
        high = from == TAP_EXIT1_IR ? TAP_UPDATE_IR : TAP_EXIT2_IR;
      end
      default: begin
        // Update-DR and Update-IR
        low  = TAP_IDLE;
        high = TAP_SELECT_DR;
      end
    endcase
    return tms_bit ? high : low;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic             init_q = 1'b1;
  tap_state_e       expect_q;
  logic       [2:0] tms_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q  <= TAP_RESET;
      tms_run_q <= '0;
    end else if (force_reset) begin
      expect_q  <= TAP_RESET;
      tms_run_q <= '0;
    end else if (step) begin
      expect_q  <= table_next(expect_q, tms);
      tms_run_q <= !tms ? '0 : tms_run_q == 3'd5 ? 3'd5 : tms_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (!init_q) begin
      assert (state == expect_q);
      assert (state_next == table_next(state, tms));
      // Five steps with TMS high reach Test-Logic-Reset from any state
      if (tms_run_q == 3'd5) begin
        assert (state == TAP_RESET);
      end
    end
  end

endmodule
