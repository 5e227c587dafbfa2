// =============================================================================
// ppr_tb_ctrl_if.sv : clocks, resets and TAP pins of the harness
// =============================================================================
interface ppr_tb_ctrl_if #(
`ifdef PPR_TB_ONE_DEVICE
    parameter int unsigned DEVICES = 1,
`else
    parameter int unsigned DEVICES = 3,
`endif
    parameter int unsigned LANES   = 4
);
  // Clocks: index 0 is the ATE, index d + 1 is device d
  logic                                        ate_clk;
  logic [DEVICES-1:0]                          core_clk;
  logic                                        func_clk;
  bit                                          clock_on        [DEVICES+1];
  real                                         ppm             [DEVICES+1];
  real                                         phase_ps        [DEVICES+1];

  // ATE lanes 1 to 3 transmit on clocks of their own, lane 0 on ate_clk
  logic [  LANES-1:0]                          ate_lane_clk;
  bit                                          lane_clock_on   [    LANES];
  real                                         lane_ppm        [    LANES];
  real                                         lane_phase_ps   [    LANES];

  // Resets, where lane_rst_n[d] = 1 releases lane 0 alone as x1 needs
  logic [DEVICES-1:0]                          core_rst_n;
  logic [DEVICES-1:0][              LANES-1:0] lane_rst_n;
  logic [DEVICES-1:0]                          func_rst_n;
  logic [DEVICES-1:0]                          func_stop;

  // Functional clock and reset of every tile, driven by the tile clock models
  logic [DEVICES-1:0][ppr_pkg::NUM_GROUPS-1:0] tile_clk = '0;
  logic [DEVICES-1:0][ppr_pkg::NUM_GROUPS-1:0] tile_rst_n = '1;

  // Pin TAP of each device
  logic [DEVICES-1:0]                          tck;
  logic [DEVICES-1:0]                          tms;
  logic [DEVICES-1:0]                          tdi;
  logic [DEVICES-1:0]                          trst_n;
  logic [DEVICES-1:0]                          tdo;
  logic [DEVICES-1:0]                          tdo_en;
endinterface
