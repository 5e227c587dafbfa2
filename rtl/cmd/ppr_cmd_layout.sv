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
    input  logic                          valid,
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
  localparam int unsigned PARTS = 4;
  localparam int unsigned SLICE_W = ROUNDS_W / PARTS;
  localparam int unsigned ROUND_W = ROUND_BITS_W;
  localparam int unsigned PART_W = SLICE_W + ROUND_W;
  localparam int unsigned PRODUCT_W = ROUNDS_W + ROUND_W;
  localparam int unsigned NEED_W = PRODUCT_W + 2;
  localparam int unsigned COL_SHIFT = $clog2(COL_BITS);
  localparam int unsigned BACK_W = COL_SHIFT + FRAMES_BITS;
  localparam int unsigned GROUP_W = $clog2(NUM_GROUPS);

  // ---------------------------------------------------------------------------
  // Stage 1: round size and rounds
  // ---------------------------------------------------------------------------
  // Entry k of the group table holds the count of ID k, so the select takes no
  // decrement.
  logic [  NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] count_by_id;
  logic [CHAN_COUNT_W-1:0]                    count;
  logic                                       id_ok;
  logic [            31:0]                    whole_rounds;
  logic                                       part_round;
  logic                                       rounds_over;

  always_comb begin
    for (int k = 0; k < NUM_GROUPS; k++) begin
      count_by_id[k] = sel_count.group[(k+NUM_GROUPS-1)%NUM_GROUPS];
    end
    count = '0;
    id_ok = 1'b1;
    if (id >= 8'd1 && id <= 8'(NUM_GROUPS)) begin
      count = CHAN_COUNT_W'(count_by_id[id[GROUP_W-1:0]]);
    end else if (id == SCAN_ID_ALL) begin
      count = sel_count.all;
    end else if (id == SCAN_ID_BCAST && CFG.has_compare) begin
      count = CHAN_COUNT_W'(sel_count.bcast);
    end else if (id == SCAN_ID_BRIDGE) begin
      count = CHAN_COUNT_W'(bridge_entry);
    end else begin
      id_ok = 1'b0;
    end
  end

  // Rounds are CYCLES over the interleave, rounded up. The round that the
  // rounding adds is kept apart and joins the product as one more partial
  // product, so no carry chain is needed here.
  assign whole_rounds = cycles >> ilv;
  assign part_round = (cycles & ((32'd1 << ilv) - 32'd1)) != '0;
  assign rounds_over = whole_rounds[31:ROUNDS_W] != '0 || (whole_rounds[ROUNDS_W-1:0] == '1 && part_round);

  logic [ROUND_W-1:0] slot_bits;
  logic [ROUND_W-1:0] round_size;

  assign slot_bits  = ROUND_W'(count) << ilv;
  assign round_size = (round_bits == '0) ? slot_bits : round_bits;

  logic [   ROUNDS_W-1:0] s1_rounds;
  logic                   s1_part_round;
  logic [    ROUND_W-1:0] s1_slot_bits;
  logic [    ROUND_W-1:0] s1_round_size;
  logic                   s1_bad;
  logic                   s1_triple;
  logic [FRAMES_BITS-1:0] s1_frames;

  // Outside a check the fields may come from a queue entry not yet written, so
  // the bad and triple flags are forced there to keep the control flags known.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s1_rounds     <= '0;
      s1_part_round <= 1'b0;
      s1_slot_bits  <= '0;
      s1_round_size <= '0;
      s1_bad        <= 1'b1;
      s1_triple     <= 1'b0;
      s1_frames     <= '0;
    end else begin
      s1_rounds <= whole_rounds[ROUNDS_W-1:0];
      s1_part_round <= part_round;
      s1_slot_bits <= slot_bits;
      s1_round_size <= round_size;
      s1_bad <= !valid || !id_ok || rounds_over || (id == SCAN_ID_BCAST && group_set == '0);
      s1_triple <= CFG.has_compare && valid && id == SCAN_ID_BCAST && compare_mode == 2'd2;
      s1_frames <= frames;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial products
  // ---------------------------------------------------------------------------
  // The multiply is split into slices of the round count, and the partial
  // products are added in stage 3.
  logic [      PARTS-1:0][PART_W-1:0] s2_parts;
  logic [    ROUND_W-1:0]             s2_part_round;
  logic                               s2_bad;
  logic                               s2_triple;
  logic [FRAMES_BITS-1:0]             s2_frames;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s2_parts      <= '0;
      s2_part_round <= '0;
      s2_bad        <= 1'b1;
      s2_triple     <= 1'b0;
      s2_frames     <= '0;
    end else begin
      for (int k = 0; k < PARTS; k++) begin
        s2_parts[k] <= PART_W'(s1_rounds[k*SLICE_W+:SLICE_W]) * PART_W'(s1_round_size);
      end
      s2_part_round <= s1_part_round ? s1_round_size : '0;
      s2_bad <= s1_bad || s1_slot_bits == '0 || s1_round_size < s1_slot_bits ||
          32'(s1_round_size) > MAX_ROUND_BITS;
      s2_triple <= s1_triple;
      s2_frames <= s1_frames;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: product
  // ---------------------------------------------------------------------------

  logic [  PRODUCT_W-1:0] product;
  logic [     BACK_W-1:0] back_bits;
  logic [FRAMES_BITS-1:0] back_frames;

  // A passing SCAN returns at most 1,024 frames, so the high bits of the
  // product are dropped
  always_comb begin
    product   = PRODUCT_W'(s2_part_round);
    back_bits = BACK_W'(s2_part_round);
    for (int k = 0; k < PARTS; k++) begin
      product   = product + (PRODUCT_W'(s2_parts[k]) << (k * SLICE_W));
      back_bits = back_bits + BACK_W'(BACK_W'(s2_parts[k]) << (k * SLICE_W));
    end
    back_frames = back_bits[COL_SHIFT+:FRAMES_BITS] + FRAMES_BITS'(back_bits[COL_SHIFT-1:0] != '0);
  end

  logic [  PRODUCT_W-1:0] s3_product;
  logic                   s3_triple;
  logic                   s3_bad;
  logic [FRAMES_BITS-1:0] s3_frames;
  logic [FRAMES_BITS-1:0] s3_frames_less;
  logic [FRAMES_BITS-1:0] s3_back_frames;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s3_product     <= '0;
      s3_triple      <= 1'b0;
      s3_bad         <= 1'b1;
      s3_frames      <= '0;
      s3_frames_less <= '0;
      s3_back_frames <= '0;
    end else begin
      s3_product     <= product;
      s3_triple      <= s2_triple;
      s3_bad         <= s2_bad;
      s3_frames      <= s2_frames;
      s3_frames_less <= s2_frames - 1'b1;
      s3_back_frames <= back_frames;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: frame count
  // ---------------------------------------------------------------------------
  // A triple-compare SCAN sends three bits per result bit. The frame count
  // rounds up, so a bit count with a partial last frame is compared against
  // FRAMES less one, which keeps a second carry chain out of the stage.
  logic [          NEED_W-1:0] sent_bits;
  logic [NEED_W-COL_SHIFT-1:0] sent_frames;
  logic                        sent_part;
  logic                        frames_match;

  assign sent_bits = NEED_W'(s3_product) + (s3_triple ? NEED_W'(s3_product) << 1 : '0);
  assign sent_frames = sent_bits[NEED_W-1:COL_SHIFT];
  assign sent_part = sent_bits[COL_SHIFT-1:0] != '0;
  assign frames_match = sent_part ?
      s3_frames != '0 && sent_frames == (NEED_W - COL_SHIFT)'(s3_frames_less) :
      sent_frames == (NEED_W - COL_SHIFT)'(s3_frames);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pass        <= 1'b0;
      resp_frames <= '0;
    end else begin
      pass        <= !s3_bad && frames_match;
      resp_frames <= s3_back_frames;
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

  // The stages agree with a plain multiply and rounded-up divisions
  logic [NEED_W-1:0] need_frames;

  assign need_frames = (sent_bits + NEED_W'(COL_BITS - 1)) >> COL_SHIFT;

  assert property (!s1_bad |=> product == $past(
      (PRODUCT_W'(s1_rounds) + PRODUCT_W'(s1_part_round)) * PRODUCT_W'(s1_round_size)
  ));
  assert property (!s3_bad |-> sent_bits == (s3_triple ? NEED_W'(s3_product) * 3 : NEED_W'(s3_product)));
  assert property (!s2_bad |-> back_frames == FRAMES_BITS'((product + PRODUCT_W'(COL_BITS - 1)) >> COL_SHIFT));
  assert property (!s3_bad |-> frames_match == (need_frames == NEED_W'(s3_frames)));

  // A passing SCAN stays within the frame limit
  assert property (pass |-> 32'(resp_frames) <= MAX_PAYLOAD_FRAMES);
  assert property (!s3_bad |-> s3_frames <= FRAMES_BITS'(MAX_PAYLOAD_FRAMES) || need_frames != NEED_W'(s3_frames));
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
