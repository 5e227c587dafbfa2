// =============================================================================
// ppr_scan_plane.sv : round buffer and plane select
// =============================================================================
module ppr_scan_plane
  import ppr_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH = 8,
    localparam int unsigned PLANE_W    = 4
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

    // Shift FIFO slots freed
    input logic vec_pop,

    // Vectors to the expand network
    output logic                 vec_valid,
    output logic [NUM_CHANS-1:0] vec_data,
    output logic                 vec_bypass,
    output logic                 vec_last,

    output logic idle
);

  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SLOT_W = $clog2(GROUP_CHANS);

  // ---------------------------------------------------------------------------
  // Round buffer
  // ---------------------------------------------------------------------------
  logic [MAX_ROUND_BITS-1:0]             round_q;
  logic                                  full_q;
  logic [       PLANE_W-1:0]             planes_q;
  logic [       PLANE_W-1:0]             plane_q;
  logic                                  last_q;
  logic                                  all_q;
  logic [   GROUP_CHANS-1:0][SLOT_W-1:0] slot_q;
  logic [   GROUP_CHANS-1:0][SLOT_W-1:0] slot_d;
  logic [      CREDIT_W-1:0]             credit_q;
  logic                                  issue;
  logic                                  final_plane;
  logic                                  load;

  assign issue       = full_q && credit_q != '0;
  assign final_plane = plane_q == planes_q - 1'b1;
  assign round_ready = !full_q || (issue && final_plane);
  assign load        = round_valid && round_ready;

  // Slot of each channel of a group in the packed vector
  always_comb begin
    for (int unsigned chan = 0; chan < GROUP_CHANS; chan++) begin
      slot_d[chan] = '0;
      for (int unsigned lower = 0; lower < chan; lower++) begin
        slot_d[chan] += SLOT_W'(round_mask[lower]);
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (load) begin
      round_q  <= round_data;
      planes_q <= round_planes;
      last_q   <= round_last;
      all_q    <= round_all;
      slot_q   <= slot_d;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      full_q   <= 1'b0;
      plane_q  <= '0;
      credit_q <= CREDIT_W'(FIFO_DEPTH);
    end else begin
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
  // Bit t of slot j sits at round bit j * I + t, wired for each I.
  logic [  NUM_CHANS-1:0] packed_bits;
  logic [GROUP_CHANS-1:0] low_slots;
  logic [GROUP_CHANS-1:0] group_bits;

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_CHANS; slot++) begin
      unique case (ilv)
        2'd0: packed_bits[slot] = round_q[slot];
        2'd1: packed_bits[slot] = round_q[2*slot+int'(plane_q[0])];
        2'd2: packed_bits[slot] = round_q[4*slot+int'(plane_q[1:0])];
        default: packed_bits[slot] = round_q[8*slot+int'(plane_q[2:0])];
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

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  logic                 vec_valid_q;
  logic [NUM_CHANS-1:0] vec_data_q;
  logic                 vec_bypass_q;
  logic                 vec_last_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      vec_valid_q  <= 1'b0;
      vec_bypass_q <= 1'b0;
      vec_last_q   <= 1'b0;
    end else begin
      vec_valid_q  <= issue;
      vec_bypass_q <= issue && !all_q;
      vec_last_q   <= issue && last_q && final_plane;
    end
  end

  always_ff @(posedge core_clk) begin
    if (issue) begin
      vec_data_q <= all_q ? packed_bits : {NUM_GROUPS{group_bits}};
    end
  end

  assign vec_valid = vec_valid_q;
  assign vec_data = vec_data_q;
  assign vec_bypass = vec_bypass_q;
  assign vec_last = vec_last_q;

  assign idle = !full_q && !vec_valid_q && credit_q == CREDIT_W'(FIFO_DEPTH);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic tags_known;

  assign tags_known = !$isunknown({round_planes, round_last, round_all, round_mask});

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
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
