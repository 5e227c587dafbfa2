// =============================================================================
// ppr_scan_select.sv : channel selection of one SCAN ID
// =============================================================================
module ppr_scan_select
  import ppr_pkg::*;
(
    input  logic [            7:0]                  id,
    input  logic [ NUM_GROUPS-1:0][GROUP_CHANS-1:0] entry,
    input  logic [GROUP_CHANS-1:0]                  bcast,
    input  logic [ NUM_GROUPS-1:0]                  group_set,
    output logic [  NUM_CHANS-1:0]                  sel,
    output logic [ NUM_GROUPS-1:0]                  tiles
);

  logic all_groups;
  logic broadcast;

  assign all_groups = id == SCAN_ID_ALL;
  assign broadcast  = id == SCAN_ID_BCAST;

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (all_groups || id == 8'(group + 1)) begin
        sel[group*GROUP_CHANS+:GROUP_CHANS] = entry[group];
      end else if (broadcast && group_set[group]) begin
        sel[group*GROUP_CHANS+:GROUP_CHANS] = bcast;
      end else begin
        sel[group*GROUP_CHANS+:GROUP_CHANS] = '0;
      end
      tiles[group] = |sel[group*GROUP_CHANS+:GROUP_CHANS];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    a_tiles_in_target :
    assert final (broadcast ? (tiles & ~group_set) == '0 : all_groups || $onehot0(tiles));
  end
`endif

endmodule
