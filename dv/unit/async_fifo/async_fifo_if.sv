// =============================================================================
// async_fifo_if.sv : both ports of one FIFO under test
// =============================================================================
interface async_fifo_if;
  import async_fifo_tb_pkg::*;

  logic        wr_clk;
  logic        wr_rst_n;
  logic        wr_valid;
  logic        wr_ready;
  item_t       wr_data;
  logic  [7:0] wr_level;
  logic        rd_clk;
  logic        rd_rst_n;
  logic        rd_valid;
  logic        rd_ready;
  item_t       rd_data;
  logic  [7:0] rd_level;
endinterface
