// =============================================================================
// ppr_scan_compress.sv : pipelined inverse butterfly packing selected channels
// =============================================================================
module ppr_scan_compress
  import ppr_pkg::*;
#(
    parameter  type         side_t     = logic,
    localparam int unsigned LEVELS     = $clog2(NUM_CHANS),
    localparam int unsigned HALF_CHANS = NUM_CHANS / 2
) (
    input logic core_clk,
    input logic core_rst_n,

    // Controls of the next job
    input  logic [LEVELS-1:0][HALF_CHANS-1:0] ctrl,
    output logic                              ctrl_released,

    // Sampled scan-out
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic                  in_first,
    input  logic  [NUM_CHANS-1:0] in_data,
    input  side_t                 in_side,

    // Packed vector, bit j from the j-th selected channel
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic  [NUM_CHANS-1:0] out_data,
    output side_t                 out_side,

    output logic busy
);

  // Three levels per stage. Each stage holds the controls of the job whose
  // data it works on, loaded from ctrl as the first vector of a job enters.
  localparam int unsigned STAGES = 3;
  localparam int unsigned STAGE_LEVELS = LEVELS / STAGES;

  if (STAGES * STAGE_LEVELS != LEVELS) begin : g_levels_check
    $error("ppr_scan_compress: LEVELS must split evenly over the stages");
  end

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  // Register s feeds the levels of stage s, and register STAGES is the output.
  logic  [  STAGES:0]                                   valid_q;
  logic  [  STAGES:0]                                   first_q;
  logic  [  STAGES:0][   NUM_CHANS-1:0]                 data_q;
  side_t                                                side_q      [STAGES+1];
  logic  [STAGES-1:0][STAGE_LEVELS-1:0][HALF_CHANS-1:0] active_q;
  logic  [STAGES-1:0][   NUM_CHANS-1:0]                 network_out;
  logic                                                 advance;

  assign advance  = !valid_q[STAGES] || out_ready;
  assign in_ready = advance;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_q <= '0;
      first_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[STAGES-1:0], in_valid};
      first_q <= {first_q[STAGES-1:0], in_valid && in_first};
    end
  end

  always_ff @(posedge core_clk) begin
    if (advance) begin
      data_q[0] <= in_data;
      side_q[0] <= in_side;
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        data_q[stage+1] <= network_out[stage];
        side_q[stage+1] <= side_q[stage];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control loads
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] load;

  assign load[0] = advance && in_valid && in_first;
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_load
    assign load[stage] = advance && valid_q[stage-1] && first_q[stage-1];
  end

  always_ff @(posedge core_clk) begin
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (load[stage]) begin
        active_q[stage] <= ctrl[stage*STAGE_LEVELS+:STAGE_LEVELS];
      end
    end
  end

  assign ctrl_released = load[STAGES-1];

  // ---------------------------------------------------------------------------
  // Network
  // ---------------------------------------------------------------------------
  // Level j swaps element p of the lower half of every 2^j block with
  // element p of its upper half.
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [STAGE_LEVELS:0][NUM_CHANS-1:0] level_data;

    assign level_data[0] = data_q[stage];

    for (genvar l = 0; l < STAGE_LEVELS; l++) begin : g_level
      localparam int unsigned HALF = 1 << (stage * STAGE_LEVELS + l);

      for (genvar b = 0; b < HALF_CHANS / HALF; b++) begin : g_block
        for (genvar p = 0; p < HALF; p++) begin : g_pair
          logic swap;

          assign swap = active_q[stage][l][b*HALF+p];
          assign level_data[l+1][b*2*HALF+p] =
              swap ? level_data[l][b*2*HALF+HALF+p] : level_data[l][b*2*HALF+p];
          assign level_data[l+1][b*2*HALF+HALF+p] =
              swap ? level_data[l][b*2*HALF+p] : level_data[l][b*2*HALF+HALF+p];
        end
      end
    end

    assign network_out[stage] = level_data[STAGE_LEVELS];
  end

  assign out_valid = valid_q[STAGES];
  assign out_data  = data_q[STAGES];
  assign out_side  = side_q[STAGES];
  assign busy      = |valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown({valid_q, first_q}));
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
