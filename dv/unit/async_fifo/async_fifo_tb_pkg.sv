// =============================================================================
// async_fifo_tb_pkg.sv : item carried through the FIFO under test
// =============================================================================
package async_fifo_tb_pkg;

  typedef struct packed {
    logic [7:0]  epoch;
    logic [23:0] seq;
    logic [31:0] payload;
  } item_t;

endpackage
