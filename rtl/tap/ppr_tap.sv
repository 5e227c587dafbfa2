// =============================================================================
// ppr_tap.sv : pin TAP in the test clock domain
// =============================================================================
module ppr_tap
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG = CFG_BUILD
) (
    // Core side of a RESET of type TRST
    input logic core_clk,
    input logic core_rst_n,
    input logic tap_reset_valid,
    input logic tap_reset_trst,

    // Pins
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // Capture values; status and compare are held while snap_hold is high
    input reg_words_t                   words,
    input logic       [STATUS_BITS-1:0] status,
    input cmp_snap_t                    compare,

    // Test clock domain outputs
    output logic    tap_rst_n,
    output logic    snap_hold,
    output logic    wr_valid,
    output reg_wr_t wr
);

  // ---------------------------------------------------------------------------
  // TAP reset
  // ---------------------------------------------------------------------------
  // Neither reset has a release synchronizer, so the first TCK edge after
  // either is followed. A RESET of type TRST drives the reset from a core
  // flop, which cannot glitch and needs no TCK edge to act.
  logic trst_request_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      trst_request_q <= 1'b0;
    end else begin
      trst_request_q <= tap_reset_valid && tap_reset_trst;
    end
  end

  assign tap_rst_n = trst_n && !trst_request_q;

  // ---------------------------------------------------------------------------
  // Controller and registers
  // ---------------------------------------------------------------------------
  tap_state_e state;
  tap_state_e state_next;
  logic       tdo_bit;
  reg_wr_t    shift_wr;

  ppr_tap_shift u_shift (
      .clk        (tck),
      .rst_n      (tap_rst_n),
      .step       (1'b1),
      .tms        (tms),
      .tdi        (tdi),
      .force_reset(1'b0),
      .idcode     (CFG.idcode),
      .words      (words),
      .status     (status),
      .compare    (compare),
      .state      (state),
      .state_next (state_next),
      .tdo_bit    (tdo_bit),
      .wr_valid   (wr_valid),
      .wr         (shift_wr)
  );

  // ---------------------------------------------------------------------------
  // Pin write
  // ---------------------------------------------------------------------------
  // The write is copied on the edge into Update-DR to flops that a TAP reset
  // leaves alone, so it is stable whenever wr_valid can be sampled high. A TAP
  // reset on that edge may leave the copy part loaded, but wr_valid then stays
  // low until the next copy.
  always_ff @(posedge tck) begin
    if (state_next == TAP_UPDATE_DR) begin
      wr <= shift_wr;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot hold
  // ---------------------------------------------------------------------------
  // The core stops refreshing the STATUS and COMPARE snapshot from
  // Select-DR-Scan, so it is stable for a whole TCK cycle at the capture edge.
  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      snap_hold <= 1'b0;
    end else begin
      snap_hold <= state_next == TAP_SELECT_DR || state_next == TAP_CAPTURE_DR;
    end
  end

  // ---------------------------------------------------------------------------
  // Test data out
  // ---------------------------------------------------------------------------
  logic shifting;
  logic tdo_en_q;

  assign shifting = state == TAP_SHIFT_DR || state == TAP_SHIFT_IR;

  always_ff @(negedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tdo      <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_en_q <= shifting;
      if (shifting) begin
        tdo <= tdo_bit;
      end
    end
  end

  // The pad stays off while trst_n is low, also at power-up before any TCK
  // edge has let the reset reach the flop. A RESET of type TRST clears the
  // flop through its reset pin instead, so no core flop drives the pad
  // enable through logic, because the layout estimate times such a path
  // against TCK.
  assign tdo_en = tdo_en_q && trst_n;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge tck) disable iff (!tap_rst_n) !$isunknown({tms, tdi}));
  assert property (@(negedge tck) disable iff (!tap_rst_n) tdo_en |-> !$isunknown(tdo));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
