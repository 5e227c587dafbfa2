// =============================================================================
// ppr_scan_expand.sv : pipelined butterfly expand network
// =============================================================================
module ppr_scan_expand
  import ppr_pkg::*;
#(
    localparam int unsigned EXPAND_STAGES = $clog2(NUM_CHANS),
    localparam int unsigned PAIRS         = NUM_CHANS / 2
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic [EXPAND_STAGES-1:0][PAIRS-1:0] swap,

    input logic                 in_valid,
    input logic [NUM_CHANS-1:0] in_data,
    input logic                 in_bypass,
    input logic                 in_last,

    output logic                 out_valid,
    output logic [NUM_CHANS-1:0] out_data,
    output logic                 out_last,

    output logic idle
);

  // Three stages per core cycle, a register after each group
  localparam int unsigned STAGES_PER_CYCLE = 3;
  localparam int unsigned CYCLES = EXPAND_STAGES / STAGES_PER_CYCLE;

  logic [CYCLES-1:0]                valid_q;
  logic [CYCLES-1:0]                bypass_q;
  logic [CYCLES-1:0]                last_q;
  logic [CYCLES-1:0][NUM_CHANS-1:0] data_q;
  logic [CYCLES-1:0]                group_valid;
  logic [CYCLES-1:0]                group_bypass;
  logic [CYCLES-1:0]                group_last;
  logic [CYCLES-1:0][NUM_CHANS-1:0] group_in;
  logic [CYCLES-1:0][NUM_CHANS-1:0] group_out;

  assign group_valid  = {valid_q[CYCLES-2:0], in_valid};
  assign group_bypass = {bypass_q[CYCLES-2:0], in_bypass};
  assign group_last   = {last_q[CYCLES-2:0], in_last};
  assign group_in     = {data_q[CYCLES-2:0], in_data};

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // Stage s exchanges positions lo and lo + n/2 of every block of
  // n = NUM_CHANS >> s positions.
  for (genvar stage = 0; stage < EXPAND_STAGES; stage++) begin : g_stage
    localparam int unsigned HALF = NUM_CHANS >> (stage + 1);
    localparam int unsigned GROUP = stage / STAGES_PER_CYCLE;

    logic [NUM_CHANS-1:0] stage_in;
    logic [NUM_CHANS-1:0] stage_out;

    if (stage % STAGES_PER_CYCLE == 0) begin : g_first
      assign stage_in = group_in[GROUP];
    end else begin : g_next
      assign stage_in = g_stage[stage-1].stage_out;
    end

    always_comb begin
      stage_out = stage_in;
      if (!group_bypass[GROUP]) begin
        for (int unsigned pair = 0; pair < PAIRS; pair++) begin
          if (swap[stage][pair]) begin
            stage_out[(pair/HALF)*2*HALF+pair%HALF] = stage_in[(pair/HALF)*2*HALF+pair%HALF+HALF];
            stage_out[(pair/HALF)*2*HALF+pair%HALF+HALF] = stage_in[(pair/HALF)*2*HALF+pair%HALF];
          end
        end
      end
    end

    if (stage % STAGES_PER_CYCLE == STAGES_PER_CYCLE - 1) begin : g_last
      assign group_out[GROUP] = stage_out;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_q  <= '0;
      bypass_q <= '0;
      last_q   <= '0;
    end else begin
      valid_q  <= group_valid;
      bypass_q <= group_valid & group_bypass;
      last_q   <= group_valid & group_last;
    end
  end

  always_ff @(posedge core_clk) begin
    for (int unsigned group = 0; group < CYCLES; group++) begin
      if (group_valid[group]) begin
        data_q[group] <= group_out[group];
      end
    end
  end

  assign out_valid = valid_q[CYCLES-1];
  assign out_data = data_q[CYCLES-1];
  assign out_last = last_q[CYCLES-1];

  assign idle = valid_q == '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_last_with_valid :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) out_last |-> out_valid);

  a_bypass_with_valid :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (bypass_q & ~valid_q) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
