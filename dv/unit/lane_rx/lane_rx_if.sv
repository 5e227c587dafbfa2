// =============================================================================
// lane_rx_if.sv : signals of one lane under test
// =============================================================================
interface lane_rx_if;
  import ppr_pkg::*;

  logic                    rx_clk;
  logic                    rx_rst_n;
  logic   [BLOCK_BITS-1:0] rx_data;
  logic                    core_clk;
  logic                    core_rst_n;
  logic                    blk_valid;
  block_t                  blk;
  logic                    locked;
  logic                    code_err;
  logic                    lock_lost;

  // Fill of both sides and read-side state, probed from the design
  logic   [           4:0] fill;
  logic   [           4:0] write_fill;
  logic                    running;
endinterface
