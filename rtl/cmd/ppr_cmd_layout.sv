// =============================================================================
// ppr_cmd_layout.sv : SCAN layout check against the tables in force
// =============================================================================
module ppr_cmd_layout
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG = CFG_BUILD
) (
    input  logic                          core_clk,
    input  logic                          core_rst_n,
    input  logic       [             7:0] id,
    input  logic       [ FRAMES_BITS-1:0] frames,
    input  logic       [            31:0] cycles,
    input  logic       [             1:0] ilv,
    input  logic       [ROUND_BITS_W-1:0] round_bits,
    input  logic       [  NUM_GROUPS-1:0] group_set,
    input  logic       [             1:0] compare_mode,
    input  logic                          bridge_entry,
    input  sel_count_t                    sel_count,
    output logic                          pass,
    output logic       [ FRAMES_BITS-1:0] resp_frames
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // More than 2^15 rounds of at least one bit exceed the frame limit, so the
  // multiply takes 16 bits of the round count.
  localparam int unsigned ROUNDS_W = 16;
  localparam int unsigned ROUND_W = ROUND_BITS_W;
  localparam int unsigned PRODUCT_W = ROUNDS_W + ROUND_W;
  localparam int unsigned NEED_W = PRODUCT_W + 2;

  // ---------------------------------------------------------------------------
  // Stage 1: channel count and rounds
  // ---------------------------------------------------------------------------
  logic [CHAN_COUNT_W-1:0] count;
  logic [            32:0] rounds;
  logic                    id_ok;

  always_comb begin
    count = '0;
    id_ok = 1'b1;
    if (id >= 8'd1 && id <= 8'(NUM_GROUPS)) begin
      count = CHAN_COUNT_W'(sel_count.group[5'(id-8'd1)]);
    end else if (id == SCAN_ID_ALL) begin
      count = sel_count.all;
    end else if (id == SCAN_ID_BCAST && CFG.has_compare) begin
      count = CHAN_COUNT_W'(sel_count.bcast);
    end else if (id == SCAN_ID_BRIDGE) begin
      count = CHAN_COUNT_W'(bridge_entry);
    end else begin
      id_ok = 1'b0;
    end
    rounds = ({1'b0, cycles} + ((33'd1 << ilv) - 33'd1)) >> ilv;
  end

  logic [CHAN_COUNT_W-1:0] s1_count;
  logic [    ROUNDS_W-1:0] s1_rounds;
  logic                    s1_bad;
  logic [             1:0] s1_ilv;
  logic [     ROUND_W-1:0] s1_round_bits;
  logic                    s1_triple;
  logic [ FRAMES_BITS-1:0] s1_frames;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s1_count      <= '0;
      s1_rounds     <= '0;
      s1_bad        <= 1'b1;
      s1_ilv        <= '0;
      s1_round_bits <= '0;
      s1_triple     <= 1'b0;
      s1_frames     <= '0;
    end else begin
      s1_count <= count;
      s1_rounds <= rounds[ROUNDS_W-1:0];
      s1_bad <= !id_ok || rounds[32:ROUNDS_W] != '0 || (id == SCAN_ID_BCAST && group_set == '0);
      s1_ilv <= ilv;
      s1_round_bits <= round_bits;
      s1_triple <= CFG.has_compare && id == SCAN_ID_BCAST && compare_mode == 2'd2;
      s1_frames <= frames;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: round size and product
  // ---------------------------------------------------------------------------
  logic [ROUND_W-1:0] slot_bits;
  logic [ROUND_W-1:0] round_size;

  assign slot_bits  = ROUND_W'(s1_count) << s1_ilv;
  assign round_size = (s1_round_bits == '0) ? slot_bits : s1_round_bits;

  logic [  PRODUCT_W-1:0] s2_product;
  logic                   s2_bad;
  logic                   s2_triple;
  logic [FRAMES_BITS-1:0] s2_frames;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s2_product <= '0;
      s2_bad     <= 1'b1;
      s2_triple  <= 1'b0;
      s2_frames  <= '0;
    end else begin
      s2_product <= PRODUCT_W'(s1_rounds) * PRODUCT_W'(round_size);
      s2_bad     <= s1_bad || s1_count == '0 || round_size < slot_bits ||
          32'(round_size) > MAX_ROUND_BITS;
      s2_triple <= s1_triple;
      s2_frames <= s1_frames;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: frame counts
  // ---------------------------------------------------------------------------
  logic [NEED_W-1:0] sent_bits;
  logic [NEED_W-1:0] need_frames;
  // A passing SCAN returns at most 1,024 frames, so the high bits are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [NEED_W-1:0] back_frames;
  // verilator lint_on UNUSEDSIGNAL

  assign sent_bits   = s2_triple ? NEED_W'(s2_product) + (NEED_W'(s2_product) << 1) : NEED_W'(s2_product);
  assign need_frames = (sent_bits + NEED_W'(COL_BITS - 1)) >> $clog2(COL_BITS);
  assign back_frames = (NEED_W'(s2_product) + NEED_W'(COL_BITS - 1)) >> $clog2(COL_BITS);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pass        <= 1'b0;
      resp_frames <= '0;
    end else begin
      pass        <= !s2_bad && need_frames == NEED_W'(s2_frames);
      resp_frames <= FRAMES_BITS'(back_frames);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  default clocking @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  // A passing SCAN stays within the frame limit
  assert property (pass |-> 32'(resp_frames) <= MAX_PAYLOAD_FRAMES);
  assert property (!s2_bad |-> s2_frames <= FRAMES_BITS'(MAX_PAYLOAD_FRAMES) || need_frames != NEED_W'(s2_frames));
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
