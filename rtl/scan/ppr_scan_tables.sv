// =============================================================================
// ppr_scan_tables.sv : CH-SELECT tables and selection counts
// =============================================================================
module ppr_scan_tables
  import ppr_pkg::*;
#(
    parameter type table_wr_t = chsel_wr_t,
    parameter type count_t    = sel_count_t
) (
    input logic core_clk,
    input logic core_rst_n,

    // Table writes
    input logic      chsel_valid,
    input table_wr_t chsel,

    // Tables
    output logic [ NUM_GROUPS-1:0][GROUP_CHANS-1:0] entry,
    output logic [GROUP_CHANS-1:0]                  bcast,
    output logic                                    bridge,

    // Popcounts, one cycle behind the tables (the total two)
    output count_t sel_count
);

  localparam int unsigned GROUP_IDX_W = $clog2(NUM_GROUPS);
  localparam int unsigned GROUP_SUM_W = GROUP_IDX_W + GROUP_COUNT_W;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic [ NUM_GROUPS-1:0][GROUP_CHANS-1:0] entry_q;
  logic [GROUP_CHANS-1:0]                  bcast_q;
  logic                                    bridge_q;
  logic                                    write_group;

  assign write_group = chsel.group >= 8'd1 && chsel.group <= 8'(NUM_GROUPS);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      entry_q  <= '0;
      bcast_q  <= '0;
      bridge_q <= 1'b0;
    end else if (chsel_valid) begin
      if (write_group) begin
        entry_q[GROUP_IDX_W'(chsel.group-8'd1)] <= chsel.entry;
      end
      if (chsel.group == GROUP_BCAST) begin
        bcast_q <= chsel.entry;
      end
      if (chsel.group == SCAN_ID_BRIDGE) begin
        bridge_q <= chsel.entry[0];
      end
    end
  end

  assign entry  = entry_q;
  assign bcast  = bcast_q;
  assign bridge = bridge_q;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  logic [   NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_q;
  logic [GROUP_COUNT_W-1:0]                    bcast_count_q;
  logic [ CHAN_COUNT_W-1:0]                    all_count_q;
  logic [  GROUP_SUM_W-1:0]                    group_sum;

  always_comb begin
    group_sum = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      group_sum += GROUP_SUM_W'(group_count_q[group]);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      group_count_q <= '0;
      bcast_count_q <= '0;
      all_count_q   <= '0;
    end else begin
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        group_count_q[group] <= GROUP_COUNT_W'($countones(entry_q[group]));
      end
      bcast_count_q <= GROUP_COUNT_W'($countones(bcast_q));
      all_count_q   <= CHAN_COUNT_W'(group_sum);
    end
  end

  assign sel_count.group = group_count_q;
  assign sel_count.bcast = bcast_count_q;
  assign sel_count.all   = all_count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Scan_Group values other than 0, 1 to 32 and 0xFE never pass the ingress checks.
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      chsel_valid |-> write_group || chsel.group == GROUP_BCAST || chsel.group == SCAN_ID_BRIDGE);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      chsel_valid && chsel.group == SCAN_ID_BRIDGE |-> chsel.entry[GROUP_CHANS-1:1] == '0);
`endif

endmodule
