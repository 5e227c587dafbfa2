// =============================================================================
// ppr_tx.sv : TX builder
// =============================================================================
module ppr_tx
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG    = CFG_BUILD,
    parameter type      fwd_t  = fwd_out_t,
    parameter type      resp_t = resp_col_t,
    parameter type      pay_t  = colword_t
) (
    input logic   core_clk,
    input logic   core_rst_n,
    input lanes_e lanes,

    // Forwarded stream
    input  logic       fwd_valid,
    input  fwd_t       fwd,
    output logic       fwd_ready,
    input  logic [8:0] fwd_fifo_free,
    input  logic [1:0] fwd_close = '0,
    output logic       fwd_close_ok,

    // Link event entering the forwarder
    input link_e fwd_in_evt,

    // Own response header columns
    input  logic  resp_valid,
    input  resp_t resp,
    output logic  resp_ready,

    // SCANR payload
    input  logic       pay_valid,
    input  pay_t       pay,
    output logic       pay_ready,
    input  logic [1:0] pay_complete,

    // Flow and error
    input logic own_xoff,
    input logic selected,
    input logic desel_pending,
    input logic error_word,
    input logic align_lost,

    // RAW loop source, after the elastic buffers
    input  logic  [NUM_LANES-1:0]                 rx_valid,
    input  link_e [NUM_LANES-1:0]                 rx_link,
    input  logic  [NUM_LANES-1:0][BLOCK_BITS-1:0] rx_plain,
    input  logic                                  tap_reset,
    output logic                                  raw_active,

    // Lanes and status
    output logic [NUM_LANES-1:0][BLOCK_BITS-1:0] tx_data,
    output logic                                 flow_xoff
);

  // ---------------------------------------------------------------------------
  // Response framing
  // ---------------------------------------------------------------------------
  logic        frame_ready;
  logic  [8:0] frame_words;
  logic        frame_start;
  logic        frame_valid;
  word_t       frame_word;
  logic        frame_last;
  logic        frame_pop;

  ppr_tx_frame #(
      .resp_t(resp_t),
      .pay_t (pay_t)
  ) u_frame (
      .core_clk    (core_clk),
      .core_rst_n  (core_rst_n),
      .resp_valid  (resp_valid),
      .resp        (resp),
      .resp_ready  (resp_ready),
      .pay_valid   (pay_valid),
      .pay         (pay),
      .pay_ready   (pay_ready),
      .pay_complete(pay_complete),
      .frame_ready (frame_ready),
      .frame_words (frame_words),
      .frame_start (frame_start),
      .frame_valid (frame_valid),
      .frame_word  (frame_word),
      .frame_last  (frame_last),
      .frame_pop   (frame_pop)
  );

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  word_t                                   slot_word;
  link_e                                   slot_link;
  logic   [          1:0]                  slot_blk;
  lanes_e                                  slot_lanes;
  logic   [NUM_LANES-1:0][WORD_COLS/2-1:0] slot_pick;
  logic   [NUM_LANES-1:0]                  slot_char;
  logic   [NUM_LANES-1:0]                  slot_bond_head;
  logic   [NUM_LANES-1:0]                  slot_bond_tail;
  logic   [NUM_LANES-1:0]                  slot_quiet;
  logic                                    rawr_sent;
  logic   [         31:0]                  rawr_count;

  ppr_tx_arb #(
      .CFG  (CFG),
      .fwd_t(fwd_t)
  ) u_arb (
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .lanes         (lanes),
      .fwd_valid     (fwd_valid),
      .fwd           (fwd),
      .fwd_ready     (fwd_ready),
      .fwd_fifo_free (fwd_fifo_free),
      .fwd_close     (fwd_close),
      .fwd_close_ok  (fwd_close_ok),
      .fwd_in_evt    (fwd_in_evt),
      .frame_ready   (frame_ready),
      .frame_words   (frame_words),
      .frame_start   (frame_start),
      .frame_valid   (frame_valid),
      .frame_word    (frame_word),
      .frame_last    (frame_last),
      .frame_pop     (frame_pop),
      .own_xoff      (own_xoff),
      .selected      (selected),
      .desel_pending (desel_pending),
      .error_word    (error_word),
      .align_lost    (align_lost),
      .flow_xoff     (flow_xoff),
      .raw_active    (raw_active),
      .rawr_sent     (rawr_sent),
      .rawr_count    (rawr_count),
      .slot_word     (slot_word),
      .slot_link     (slot_link),
      .slot_blk      (slot_blk),
      .slot_lanes    (slot_lanes),
      .slot_pick     (slot_pick),
      .slot_char     (slot_char),
      .slot_bond_head(slot_bond_head),
      .slot_bond_tail(slot_bond_tail),
      .slot_quiet    (slot_quiet)
  );

  // ---------------------------------------------------------------------------
  // RAW loop
  // ---------------------------------------------------------------------------
  logic                                 loop_active;
  logic [NUM_LANES-1:0]                 loop_send;
  logic [NUM_LANES-1:0][BLOCK_BITS-1:0] loop_plain;

  if (CFG.has_raw) begin : g_loop
    ppr_tx_loop u_loop (
        .core_clk  (core_clk),
        .core_rst_n(core_rst_n),
        .lanes     (lanes),
        .start     (rawr_sent),
        .count     (rawr_count),
        .rx_valid  (rx_valid),
        .rx_link   (rx_link),
        .rx_plain  (rx_plain),
        .tap_reset (tap_reset),
        .active    (loop_active),
        .send      (loop_send),
        .plain     (loop_plain)
    );
  end else begin : g_no_loop
    // RAW is a format error in this build, so the loop inputs go unread
    logic unused_loop;
    assign unused_loop = ^{rawr_sent, rawr_count, rx_valid, rx_link, rx_plain, tap_reset};
    assign loop_active = 1'b0;
    assign loop_send   = '0;
    assign loop_plain  = '0;
  end

  assign raw_active = loop_active;

  // ---------------------------------------------------------------------------
  // Encode
  // ---------------------------------------------------------------------------
  ppr_tx_encode u_encode (
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .slot_word     (slot_word),
      .slot_link     (slot_link),
      .slot_blk      (slot_blk),
      .slot_lanes    (slot_lanes),
      .slot_pick     (slot_pick),
      .slot_char     (slot_char),
      .slot_bond_head(slot_bond_head),
      .slot_bond_tail(slot_bond_tail),
      .slot_quiet    (slot_quiet),
      .loop_active   (loop_active),
      .loop_send     (loop_send),
      .loop_plain    (loop_plain),
      .tx_data       (tx_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_quiet_in_reset :
  assert property (@(posedge core_clk) !core_rst_n |-> tx_data == '0);

  a_no_transfer_in_reset :
  assert property (@(posedge core_clk) !core_rst_n |-> !fwd_ready && !resp_ready && !pay_ready);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
