// =============================================================================
// m088.sv : carried column and CLEAR never meet a column word
// =============================================================================
// The fault drops !s2_restart from carry_out. With a CLEAR in stage 2 the
// stage holds no word and no end of the old record, so old_kind is a drop and
// carry_out is low with the term or without it. The framer never gives a
// column word together with a CLEAR, which is assumed at the input.
module ppr_mutant_m088
  import ppr_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,
    input frm_t frm,
    input logic s2_restart,
    input frm_t s2_frm,
    input logic s2_end_old,
    input logic s2_over
);

  // Reset first
  logic first = 1'b1;

  always @(posedge core_clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!core_rst_n);
    assume (!(frm.valid && frm.evt == LINK_CLEAR));
  end

  always @(posedge core_clk) begin
    if (!first && core_rst_n) assert (!(s2_restart && (s2_frm.valid || s2_end_old || s2_over)));
  end

endmodule

bind ppr_cmd_ingress ppr_mutant_m088 u_mutant_m088 (.*);
