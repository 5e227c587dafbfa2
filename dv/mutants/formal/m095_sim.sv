// =============================================================================
// m095_sim.sv : framer guarantee of m095.sv checked in simulation
// =============================================================================
// The assumption of m095.sv becomes a check on the words that reach the
// ingress, and the invariant is checked as well. The file is added to a copy
// of a file list and is never part of a regular build. Define M095_CONTROL to
// invert the invariant check, which must then fail the run.
module ppr_mutant_m095_check
  import ppr_pkg::*;
(
    input logic                 core_clk,
    input logic                 core_rst_n,
    input frm_t                 frm,
    input logic                 open_q,
    input logic [WORD_COLS-1:0] ahead_body
);

  logic                        shadow_q;
  logic                        start;
  logic        [WORD_COLS-1:0] before_start;
  logic                        end_old;
  logic                        end_new;
  int unsigned                 open_words = 0;
  int unsigned                 closed_words = 0;
  int unsigned                 closed_bodies = 0;
  int unsigned                 closed_starts = 0;
  int unsigned                 ahead_starts = 0;
  int unsigned                 aborts = 0;
  int unsigned                 open_aborts = 0;
  int unsigned                 inside_starts = 0;

  // Packet state from the frm fields
  assign start = frm.valid && frm.sop;
  assign before_start = start ? WORD_COLS'((1 << frm.sop_col) - 1) : '1;
  assign end_old = shadow_q && frm.valid && frm.eop[0] && (!start || frm.eop_col[0] < frm.sop_col);
  assign end_new = start && (end_old ? frm.eop[1] : frm.eop[0]);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shadow_q <= 1'b0;
    end else if (end_new) begin
      shadow_q <= 1'b0;
    end else if (start) begin
      shadow_q <= 1'b1;
    end else if (end_old || (shadow_q && frm.abort)) begin
      shadow_q <= 1'b0;
    end
  end

  // Guarantee and invariant
  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (frm.valid && !shadow_q && (frm.body & before_start) != '0) begin
        $error("m095: body marks ahead of the S while no packet is open");
      end
`ifdef M095_CONTROL
      if (shadow_q == open_q) $error("m095 control: shadow equals open_q");
`else
      if (shadow_q != open_q) $error("m095: shadow differs from open_q");
`endif
      if (frm.valid && !open_q && ahead_body != '0) $error("m095: faulted line differs");
      open_words += 32'(frm.valid && shadow_q);
      closed_words += 32'(frm.valid && !shadow_q);
      closed_bodies += 32'(frm.valid && !shadow_q && frm.body != '0);
      closed_starts += 32'(start && !shadow_q);
      ahead_starts += 32'(start && shadow_q && (frm.body & before_start) != '0);
      aborts += 32'(frm.abort);
      open_aborts += 32'(frm.abort && shadow_q);
      inside_starts += 32'(frm.abort && shadow_q && start);
    end
  end

  final begin
    $display("m095 %m: %0d words open, %0d closed, %0d closed with body marks, %0d starts closed",
             open_words, closed_words, closed_bodies, closed_starts);
    $display("m095 %m: %0d starts with body ahead, %0d aborts, %0d of an open packet, %0d by an S",
             ahead_starts, aborts, open_aborts, inside_starts);
  end

endmodule

bind ppr_cmd_ingress ppr_mutant_m095_check u_mutant_m095 (
    .core_clk  (core_clk),
    .core_rst_n(core_rst_n),
    .frm       (frm),
    .open_q    (open_q),
    .ahead_body(ahead_body)
);
