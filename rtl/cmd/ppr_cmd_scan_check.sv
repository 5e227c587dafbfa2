// =============================================================================
// ppr_cmd_scan_check.sv : settled layout check of one SCAN header
// =============================================================================
module ppr_cmd_scan_check
  import ppr_pkg::*;
  import ppr_cmd_exec_pkg::*;
#(
    parameter ppr_cfg_t CFG     = CFG_BUILD,
    parameter type      check_t = check_in_t
) (
    input  logic                     core_clk,
    input  logic                     core_rst_n,
    input  logic                     check_head,
    input  logic                     check_next,
    input  check_t                   check_in,
    input  logic                     tables_pending,
    output logic                     check_done,
    output logic                     check_pass,
    output logic   [FRAMES_BITS-1:0] check_resp_frames
);

  // ---------------------------------------------------------------------------
  // Settling
  // ---------------------------------------------------------------------------
  check_t       check_in_q;
  logic         check_change;
  logic         active_q;
  logic   [1:0] stable_q;

  assign check_change = check_in != check_in_q;
  // A result is taken once the inputs have held for the last four clock edges,
  // which covers the four register stages of the layout check. The count
  // restarts in the first cycle of a check whatever the inputs did before,
  // because inputs left over from the cycle before may match by chance, or be
  // unknown in simulation, and then look steady.
  assign check_done   = (check_head || check_next) && stable_q == 2'd3 && !check_change && !tables_pending;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      check_in_q <= '0;
      active_q   <= 1'b0;
      stable_q   <= '0;
    end else begin
      check_in_q <= check_in;
      active_q   <= check_head || check_next;
      if (check_change || !(check_head || check_next) || !active_q) begin
        stable_q <= '0;
      end else if (stable_q != 2'd3) begin
        stable_q <= stable_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Layout check
  // ---------------------------------------------------------------------------
  ppr_cmd_layout #(
      .CFG(CFG)
  ) u_layout (
      .core_clk    (core_clk),
      .core_rst_n  (core_rst_n),
      .valid       (check_head || check_next),
      .id          (check_in.id),
      .frames      (check_in.frames),
      .cycles      (check_in.cycles),
      .ilv         (check_in.ilv),
      .round_bits  (check_in.round_bits),
      .group_set   (check_in.group_set),
      .compare_mode(check_in.compare_mode),
      .bridge_entry(check_in.bridge_entry),
      .sel_count   (check_in.counts),
      .pass        (check_pass),
      .resp_frames (check_resp_frames)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  default clocking @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  // A taken result belongs to the inputs that entered the layout check
  assert property (check_done |-> $past(check_in, 4) == check_in);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
