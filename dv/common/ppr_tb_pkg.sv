// =============================================================================
// ppr_tb_pkg.sv : testbench classes for the test access block
// =============================================================================
package ppr_tb_pkg;
  import ppr_pkg::*;

  `include "ppr_tb_util.svh"
  `include "ppr_tb_codec.svh"
  `include "ppr_tb_jtag.svh"
  `include "ppr_tb_packet.svh"
  `include "ppr_tb_lane.svh"
  `include "ppr_tb_link_rx.svh"
  `include "ppr_tb_ate.svh"
  `include "ppr_tb_chain.svh"
  `include "ppr_tb_capture.svh"
  `include "ppr_tb_scoreboard.svh"
  `include "ppr_tb_model.svh"
  `include "ppr_tb_meter.svh"
  `include "ppr_tb_coverage.svh"
  `include "ppr_tb_env.svh"

endpackage
