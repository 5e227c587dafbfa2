// =============================================================================
// m090.sv : end flag of the forwarded packet after an event-only item
// =============================================================================
// The fault lets an item without a word (a link event only) write
// fwd_ended_q, and such an item then skips the slot close as well. The flag
// is read only while fwd_open_q is set, and an event-only take sets
// fwd_open_q from the item's open mark, so only an open event-only item can
// leave a wrong flag to be read. A shadow of the flag follows the faulted
// line, and it must equal the flag whenever fwd_open_q is set.
//
// Three guarantees of the forwarder are assumed for an open event-only item
// that is being taken.
//  1. Its word holds no T in column 7. The forwarder fills every column of an
//     item that has no column to send, and it places a close into the tail of
//     a word only when that word is marked valid.
//  2. fwd_ended_q is low. The flag is set only by a word that left with a T in
//     column 7 or by the slot close. A T of the packet closes the line of the
//     forwarder in its column walk, and a close in the tail or in the slot
//     comes from a CLEAR or a restart, which closes the line as well. Every
//     item up to the next word is then marked closed. A T that the arbiter
//     puts into the first part of a split word is followed by the rest of
//     that word, which writes the flag again.
//  3. No slot close comes in the same cycle. The forwarder offers a slot close
//     only while it holds no item, so nothing is taken in that cycle.
module ppr_mutant_m090
  import ppr_pkg::*;
(
    input logic       core_clk,
    input logic       core_rst_n,
    input logic       take,
    input logic       fwd_take,
    input logic       item_valid,
    input logic       item_open,
    input logic       item_end,
    input logic       second_end,
    input logic [1:0] fwd_close,
    input logic       fwd_close_ok,
    input logic       fwd_open_q,
    input logic       fwd_ended_q
);

  // Reset first
  logic first = 1'b1;

  always @(posedge core_clk) first <= 1'b0;

  // Flag as the faulted line writes it
  logic shadow_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shadow_q <= 1'b0;
    end else if (take) begin
      shadow_q <= second_end;
    end else if (fwd_close_ok && fwd_close == 2'd1) begin
      shadow_q <= 1'b1;
    end
  end

  // Forwarder guarantees
  logic open_event;

  assign open_event = fwd_take && !item_valid && item_open;

  always_comb begin
    if (first) assume (!core_rst_n);
    assume (!(open_event && item_end));
    assume (!(open_event && fwd_ended_q));
    assume (!(open_event && fwd_close_ok && fwd_close == 2'd1));
  end

  always @(posedge core_clk) begin
    if (!first && core_rst_n) assert (!fwd_open_q || shadow_q == fwd_ended_q);
  end

endmodule

bind ppr_tx_arb ppr_mutant_m090 u_mutant_m090 (
    .core_clk    (core_clk),
    .core_rst_n  (core_rst_n),
    .take        (take),
    .fwd_take    (fwd_take),
    .item_valid  (fwd.valid),
    .item_open   (fwd.open),
    .item_end    (fwd.word[WORD_COLS-1].kind == COL_T),
    .second_end  (fwd_second.word[WORD_COLS-1].kind == COL_T),
    .fwd_close   (fwd_close),
    .fwd_close_ok(fwd_close_ok),
    .fwd_open_q  (fwd_open_q),
    .fwd_ended_q (fwd_ended_q)
);
