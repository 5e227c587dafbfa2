// =============================================================================
// m090_sim.sv : forwarder guarantees of m090.sv checked in simulation
// =============================================================================
// The assumptions of m090.sv become checks on the real forwarder, and the
// invariant is checked as well. The file is added to a copy of a file list
// and is never part of a regular build. Define M090_CONTROL to invert the
// invariant check, which must then fail the run.
module ppr_mutant_m090_arb_check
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

  logic        shadow_q;
  logic        open_event;
  int unsigned event_takes = 0;
  int unsigned open_events = 0;
  int unsigned ended_events = 0;
  int unsigned slot_closes = 0;
  int unsigned apart_cycles = 0;
  int unsigned open_cycles = 0;

  assign open_event = fwd_take && !item_valid && item_open;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shadow_q <= 1'b0;
    end else if (take) begin
      shadow_q <= second_end;
    end else if (fwd_close_ok && fwd_close == 2'd1) begin
      shadow_q <= 1'b1;
    end
  end

  // Guarantees and invariant
  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (open_event && item_end) $error("m090: open event-only item with T in column 7");
      if (open_event && fwd_ended_q) $error("m090: open event-only item after an ended packet");
      if (open_event && fwd_close_ok && fwd_close == 2'd1) begin
        $error("m090: slot close while an open event-only item is taken");
      end
`ifdef M090_CONTROL
      if (fwd_open_q && shadow_q == fwd_ended_q) $error("m090 control: flags equal while open");
`else
      if (fwd_open_q && shadow_q != fwd_ended_q) $error("m090: faulted flag differs while open");
`endif
      event_takes += 32'(fwd_take && !item_valid);
      open_events += 32'(open_event);
      ended_events += 32'(fwd_take && !item_valid && fwd_ended_q);
      slot_closes += 32'(fwd_close_ok && fwd_close == 2'd1);
      apart_cycles += 32'(!fwd_open_q && shadow_q != fwd_ended_q);
      open_cycles += 32'(fwd_open_q);
    end
  end

  final begin
    $display("m090 %m: %0d event-only takes, %0d open, %0d behind an ended packet", event_takes,
             open_events, ended_events);
    $display("m090 %m: %0d slot closes, %0d cycles open, %0d cycles apart while closed",
             slot_closes, open_cycles, apart_cycles);
  end

endmodule

module ppr_mutant_m090_forward_check
  import ppr_pkg::*;
(
    input logic       core_clk,
    input logic       core_rst_n,
    input logic       out_valid,
    input logic       out_ready,
    input logic       item_valid,
    input logic       item_open,
    input logic       item_end,
    input logic       item_fill,
    input logic [1:0] slot_close,
    input logic       slot_close_ok
);

  // End flag of the items taken, as the arbiter keeps it without a split
  logic        ended_q;
  int unsigned open_events = 0;
  int unsigned slot_closes = 0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ended_q <= 1'b0;
    end else if (out_valid && out_ready && item_valid) begin
      ended_q <= item_end;
    end else if (slot_close_ok && slot_close == 2'd1) begin
      ended_q <= 1'b1;
    end
  end

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (out_valid && !item_valid && !item_fill) $error("m090: event-only item with a column");
      if (slot_close != '0 && out_valid) $error("m090: slot close while an item is offered");
      if (out_valid && out_ready && !item_valid && item_open && ended_q) begin
        $error("m090: open event-only item after an ended packet");
      end
      open_events += 32'(out_valid && out_ready && !item_valid && item_open);
      slot_closes += 32'(slot_close != '0);
    end
  end

  final begin
    $display("m090 %m: %0d open event-only items taken, %0d slot closes", open_events, slot_closes);
  end

endmodule

bind ppr_tx_arb ppr_mutant_m090_arb_check u_mutant_m090 (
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

bind ppr_forward ppr_mutant_m090_forward_check u_mutant_m090 (
    .core_clk     (core_clk),
    .core_rst_n   (core_rst_n),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .item_valid   (out.valid),
    .item_open    (out.open),
    .item_end     (out.word[WORD_COLS-1].kind == COL_T),
    .item_fill    (out.word == {WORD_COLS{FILL_COL}}),
    .slot_close   (slot_close),
    .slot_close_ok(slot_close_ok)
);
