// =============================================================================
// m095.sv : body marks ahead of the S need an open packet
// =============================================================================
// The fault drops open_q from the gate of old_body, so the two differ only for
// a valid word with body marks ahead of its S, or anywhere in a word without
// an S, while open_q is low. A shadow of open_q is formed from the frm fields
// alone by the rule of open_q, and it must equal open_q. The framer guarantees
// that no such word comes while the shadow is closed, which is assumed at the
// input, and the faulted line then gives the same marks.
//
// The guarantee holds because of the three facts below.
//  1. The framer marks a column ahead of the accepted S as packet only when it
//     is a live column or the closing T of the packet open ahead of the word.
//     Both need its line in a packet, after a restart in that word is taken
//     into account. Body marks are a subset of the packet marks.
//  2. The line and open_q take the same step for the same word. A word with an
//     S leaves both open, or both closed when the new packet ends in it. In a
//     word without an S, a T of the open packet closes both, and so does a
//     restart, which sets the abort mark. Any other word, idle or not, keeps
//     both.
//  3. Both start closed at reset, and the three framer stages between them
//     pass every word, idle ones included, and reset to idle words.
// The line ahead of each word therefore equals the shadow as that word reaches
// the ingress, and a word with body marks ahead of its S finds it open.
module ppr_mutant_m095
  import ppr_pkg::*;
(
    input logic                 core_clk,
    input logic                 core_rst_n,
    input frm_t                 frm,
    input logic                 open_q,
    input logic [WORD_COLS-1:0] ahead_body
);

  // Reset first
  logic first = 1'b1;

  always @(posedge core_clk) first <= 1'b0;

  // Packet state from the frm fields
  logic                 shadow_q;
  logic                 start;
  logic [WORD_COLS-1:0] before_start;
  logic                 end_old;
  logic                 end_new;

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

  // Framer guarantee
  always_comb begin
    if (first) assume (!core_rst_n);
    if (core_rst_n) assume (!(frm.valid && !shadow_q && (frm.body & before_start) != '0));
  end

  always @(posedge core_clk) begin
    if (!first && core_rst_n) begin
      assert (shadow_q == open_q);
      assert (!(frm.valid && !open_q && ahead_body != '0));
    end
  end

endmodule

bind ppr_cmd_ingress ppr_mutant_m095 u_mutant_m095 (.*);
