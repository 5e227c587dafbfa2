// =============================================================================
// ppr_scan_plane.sv : round buffer and plane select
// =============================================================================
module ppr_scan_plane
  import ppr_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH    = 8,
    localparam int unsigned PLANE_W       = 4,
    localparam int unsigned JOIN_OFFSET_W = $clog2(WORD_BITS / 3 + 1)
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic [1:0] ilv,

    // Completed rounds
    input  logic                      round_valid,
    output logic                      round_ready,
    input  logic [MAX_ROUND_BITS-1:0] round_data,
    input  logic [       PLANE_W-1:0] round_planes,
    input  logic                      round_last,
    input  logic                      round_all,
    input  logic [   GROUP_CHANS-1:0] round_mask,
    input  logic                      round_split,
    input  logic [               1:0] round_sub,
    input  logic                      round_joined,
    input  logic [ JOIN_OFFSET_W-1:0] round_offset,

    // Shift FIFO slots freed
    input logic vec_pop,

    // Expected data and mask of the vector that left the shift FIFO last
    output logic [GROUP_CHANS-1:0] pop_expected,
    output logic [GROUP_CHANS-1:0] pop_mask,

    // Vectors to the expand network
    output logic                 vec_valid,
    output logic [NUM_CHANS-1:0] vec_data,
    output logic                 vec_bypass,
    output logic                 vec_last,

    output logic idle
);

  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SLOT_W = $clog2(GROUP_CHANS);
  localparam int unsigned MAX_ILV = 8;
  localparam int unsigned SUB_BITS = GROUP_CHANS * MAX_ILV;
  localparam int unsigned CMP_PTR_W = $clog2(FIFO_DEPTH);

  localparam logic [1:0] SUB_STIMULUS = 2'd0;
  localparam logic [1:0] SUB_EXPECTED = 2'd1;
  localparam logic [1:0] SUB_MASK = 2'd2;

  // ---------------------------------------------------------------------------
  // Round buffer
  // ---------------------------------------------------------------------------
  logic [MAX_ROUND_BITS-1:0]             round_q;
  logic                                  full_q;
  logic [       PLANE_W-1:0]             planes_q;
  logic [       PLANE_W-1:0]             plane_q;
  logic                                  last_q;
  logic                                  all_q;
  logic                                  split_q;
  logic [   GROUP_CHANS-1:0]             mask_sel_q;
  logic [   GROUP_CHANS-1:0][SLOT_W-1:0] slot_q;
  logic [   GROUP_CHANS-1:0][SLOT_W-1:0] slot_d;
  logic [      CREDIT_W-1:0]             credit_q;
  logic                                  issue;
  logic                                  final_plane;
  logic                                  load;
  logic                                  load_sub;
  logic [               1:0]             owed_q;
  logic [      SUB_BITS-1:0]             expected_q;
  logic [      SUB_BITS-1:0]             mask_q;

  // A joined round carries its expected and mask sub-rounds at R and 2R.
  logic [      SUB_BITS-1:0]             joined_expected;
  logic [      SUB_BITS-1:0]             joined_mask;

  assign joined_expected = SUB_BITS'(round_data[WORD_BITS-1:0] >> round_offset);
  assign joined_mask     = SUB_BITS'(round_data[WORD_BITS-1:0] >> {round_offset, 1'b0});

  // A split round issues only once its expected and mask sub-rounds, which
  // follow the stimulus, are held.
  assign issue           = full_q && owed_q == '0 && credit_q != '0;
  assign final_plane     = plane_q == planes_q - 1'b1;

  always_comb begin
    unique case (round_sub)
      SUB_EXPECTED: round_ready = full_q && owed_q == 2'd2;
      SUB_MASK:     round_ready = full_q && owed_q == 2'd1;
      default:      round_ready = !full_q || (issue && final_plane);
    endcase
  end
  assign load     = round_valid && round_ready && round_sub == SUB_STIMULUS;
  assign load_sub = round_valid && round_ready && round_sub != SUB_STIMULUS;

  // Slot of each channel of a group in the packed vector
  always_comb begin
    for (int unsigned chan = 0; chan < GROUP_CHANS; chan++) begin
      slot_d[chan] = SLOT_W'($countones(round_mask & GROUP_CHANS'((1 << chan) - 1)));
    end
  end

  // Every issue moves the round down by one bit, so the next plane always
  // sits at bit j * I of slot j and no select follows the plane count.
  always_ff @(posedge core_clk) begin
    if (load) begin
      round_q    <= round_data;
      planes_q   <= round_planes;
      last_q     <= round_last;
      all_q      <= round_all;
      split_q    <= round_split;
      mask_sel_q <= round_mask;
      slot_q     <= slot_d;
    end else if (issue) begin
      round_q <= round_q >> 1;
    end
    if ((load && round_joined) || (load_sub && round_sub == SUB_EXPECTED)) begin
      expected_q <= round_joined ? joined_expected : round_data[SUB_BITS-1:0];
    end else if (issue) begin
      expected_q <= expected_q >> 1;
    end
    if ((load && round_joined) || (load_sub && round_sub == SUB_MASK)) begin
      mask_q <= round_joined ? joined_mask : round_data[SUB_BITS-1:0];
    end else if (issue) begin
      mask_q <= mask_q >> 1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      full_q   <= 1'b0;
      plane_q  <= '0;
      credit_q <= CREDIT_W'(FIFO_DEPTH);
      owed_q   <= '0;
    end else begin
      if (load) begin
        owed_q <= round_split && !round_joined ? 2'd2 : 2'd0;
      end else if (load_sub) begin
        owed_q <= owed_q - 1'b1;
      end
      if (load) begin
        full_q <= 1'b1;
      end else if (issue && final_plane) begin
        full_q <= 1'b0;
      end
      if (load || (issue && final_plane)) begin
        plane_q <= '0;
      end else if (issue) begin
        plane_q <= plane_q + 1'b1;
      end
      credit_q <= credit_q + CREDIT_W'(vec_pop) - CREDIT_W'(issue);
    end
  end

  // ---------------------------------------------------------------------------
  // Plane select
  // ---------------------------------------------------------------------------
  // The plane in turn of slot j sits at round bit j * I, wired for each I.
  logic [  NUM_CHANS-1:0] packed_bits;
  logic [GROUP_CHANS-1:0] low_slots;
  logic [GROUP_CHANS-1:0] group_bits;

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_CHANS; slot++) begin
      unique case (ilv)
        2'd0: packed_bits[slot] = round_q[slot];
        2'd1: packed_bits[slot] = round_q[2*slot];
        2'd2: packed_bits[slot] = round_q[4*slot];
        default: packed_bits[slot] = round_q[8*slot];
      endcase
    end
  end

  // One group or broadcast: place up to 16 slots here and copy to every
  // tile. Unselected channels get no clock and are masked at the output.
  assign low_slots = packed_bits[GROUP_CHANS-1:0];

  always_comb begin
    for (int unsigned chan = 0; chan < GROUP_CHANS; chan++) begin
      group_bits[chan] = low_slots[slot_q[chan]];
    end
  end

  // Expected data and mask, placed as the stimulus of a group
  logic [GROUP_CHANS-1:0] expected_slots;
  logic [GROUP_CHANS-1:0] mask_slots;
  logic [GROUP_CHANS-1:0] expected_bits;
  logic [GROUP_CHANS-1:0] mask_bits;

  always_comb begin
    for (int unsigned slot = 0; slot < GROUP_CHANS; slot++) begin
      unique case (ilv)
        2'd0: begin
          expected_slots[slot] = expected_q[slot];
          mask_slots[slot]     = mask_q[slot];
        end
        2'd1: begin
          expected_slots[slot] = expected_q[2*slot];
          mask_slots[slot]     = mask_q[2*slot];
        end
        2'd2: begin
          expected_slots[slot] = expected_q[4*slot];
          mask_slots[slot]     = mask_q[4*slot];
        end
        default: begin
          expected_slots[slot] = expected_q[8*slot];
          mask_slots[slot]     = mask_q[8*slot];
        end
      endcase
    end
    for (int unsigned chan = 0; chan < GROUP_CHANS; chan++) begin
      expected_bits[chan] = expected_slots[slot_q[chan]];
      mask_bits[chan]     = mask_slots[slot_q[chan]] && split_q && mask_sel_q[chan];
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // The plane select feeds the first register stage of the expand network.
  assign vec_valid  = issue;
  assign vec_data   = all_q ? packed_bits : {NUM_GROUPS{group_bits}};
  assign vec_bypass = issue && !all_q;
  assign vec_last   = issue && last_q && final_plane;

  // ---------------------------------------------------------------------------
  // Compare FIFO
  // ---------------------------------------------------------------------------
  // Vectors leave the shift FIFO in issue order, and the credits keep at most
  // FIFO_DEPTH of them between issue and pop, so this FIFO never fills.
  logic [GROUP_CHANS-1:0] cmp_expected_q[FIFO_DEPTH];
  logic [GROUP_CHANS-1:0] cmp_mask_q    [FIFO_DEPTH];
  logic [    CMP_PTR_W:0] cmp_wr_ptr_q;
  logic [    CMP_PTR_W:0] cmp_rd_ptr_q;

  always_ff @(posedge core_clk) begin
    if (issue) begin
      cmp_expected_q[cmp_wr_ptr_q[CMP_PTR_W-1:0]] <= expected_bits;
      cmp_mask_q[cmp_wr_ptr_q[CMP_PTR_W-1:0]]     <= mask_bits;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cmp_wr_ptr_q <= '0;
      cmp_rd_ptr_q <= '0;
    end else begin
      cmp_wr_ptr_q <= cmp_wr_ptr_q + (CMP_PTR_W + 1)'(issue);
      cmp_rd_ptr_q <= cmp_rd_ptr_q + (CMP_PTR_W + 1)'(vec_pop);
    end
  end

  // A vector's response is sampled in the cycle after its pop, so its
  // expected data and mask are held from the pop on.
  logic [GROUP_CHANS-1:0] pop_expected_q;
  logic [GROUP_CHANS-1:0] pop_mask_q;

  always_ff @(posedge core_clk) begin
    if (vec_pop) begin
      pop_expected_q <= cmp_expected_q[cmp_rd_ptr_q[CMP_PTR_W-1:0]];
      pop_mask_q     <= cmp_mask_q[cmp_rd_ptr_q[CMP_PTR_W-1:0]];
    end
  end

  assign pop_expected = pop_expected_q;
  assign pop_mask = pop_mask_q;

  assign idle = !full_q && credit_q == CREDIT_W'(FIFO_DEPTH) && owed_q == '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic tags_known;

  assign tags_known = !$isunknown({round_planes, round_last, round_all, round_mask, round_split});

  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_credit_in_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) credit_q <= CREDIT_W'(FIFO_DEPTH));

  a_no_pop_without_vector :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      vec_pop |-> credit_q != CREDIT_W'(FIFO_DEPTH) || issue);

  a_planes_in_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      full_q |-> planes_q != '0 && planes_q <= PLANE_W'(1 << ilv));

  a_round_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) load |-> tags_known);

  a_sub_rounds_in_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      round_valid && round_sub != SUB_STIMULUS |-> full_q && split_q && owed_q != '0);

  a_cmp_fifo_bounded :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      cmp_wr_ptr_q - cmp_rd_ptr_q <= (CMP_PTR_W + 1)'(FIFO_DEPTH)
          && (!vec_pop || cmp_wr_ptr_q != cmp_rd_ptr_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
