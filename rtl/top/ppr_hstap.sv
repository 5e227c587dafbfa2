// =============================================================================
// ppr_hstap.sv : high-speed test access block, top level
// =============================================================================
module ppr_hstap
  import ppr_pkg::*;
#(
  parameter ppr_cfg_t CFG = CFG_BUILD
) (
  // Core clock and reset
  input  logic                                 core_clk,
  input  logic                                 core_rst_n,

  // Receive lanes
  input  logic [NUM_LANES-1:0]                 rx_clk,
  input  logic [NUM_LANES-1:0]                 rx_rst_n,
  input  logic [NUM_LANES-1:0][BLOCK_BITS-1:0] rx_data,

  // Transmit lanes, in core_clk
  output logic [NUM_LANES-1:0][BLOCK_BITS-1:0] tx_data,

  // Tile functional clocks
  input  logic [NUM_GROUPS-1:0]                func_clk,
  input  logic [NUM_GROUPS-1:0]                func_rst_n,

  // Pin TAP
  input  logic                                 tck,
  input  logic                                 tms,
  input  logic                                 tdi,
  input  logic                                 trst_n,
  output logic                                 tdo,
  output logic                                 tdo_en,

  // Scan channels
  output logic [NUM_CHANS-1:0]                 chan_clk,
  output logic [NUM_CHANS-1:0]                 chan_scan_in,
  input  logic [NUM_CHANS-1:0]                 chan_scan_out,

  // Tile scan controls
  output logic [NUM_GROUPS-1:0]                tile_scan_en,
  output logic [NUM_GROUPS-1:0]                tile_scan_update
);

  assign tx_data          = '0;
  assign tdo              = 1'b0;
  assign tdo_en           = 1'b0;
  assign chan_clk         = '0;
  assign chan_scan_in     = '0;
  assign tile_scan_en     = '1;
  assign tile_scan_update = '0;

endmodule
