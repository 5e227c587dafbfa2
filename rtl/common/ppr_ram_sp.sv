// =============================================================================
// ppr_ram_sp.sv : single-port RAM, flops or SRAM macro tiles
// =============================================================================
module ppr_ram_sp
  import ppr_pkg::*;
#(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 256,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  if (DEPTH * WIDTH <= RAM_FLOP_LIMIT) begin : g_flops

    // ---------------------------------------------------------------------------
    // Flop array
    // ---------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macros

    // ---------------------------------------------------------------------------
    // Macro tiles
    // ---------------------------------------------------------------------------
    localparam int unsigned MACRO_AW = $clog2(RAM_MACRO_WORDS);
    localparam int unsigned ROWS = DEPTH / RAM_MACRO_WORDS;
    localparam int unsigned COLS = WIDTH / RAM_MACRO_BITS;
    localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_AW = MACRO_AW + ROW_BITS;
    localparam int unsigned ROW_SLOTS = 1 << ROW_BITS;

    if (DEPTH % RAM_MACRO_WORDS != 0 || WIDTH % RAM_MACRO_BITS != 0) begin : g_shape_check
      $error("ppr_ram_sp: DEPTH and WIDTH over the flop limit must be multiples of the macro size");
    end

    logic [  FULL_AW-1:0]            addr_full;
    logic [ ROW_BITS-1:0]            row;
    logic [ ROW_BITS-1:0]            row_q;
    logic [ROW_SLOTS-1:0][WIDTH-1:0] row_data;

    assign addr_full = FULL_AW'(addr);
    assign row       = addr_full[FULL_AW-1:MACRO_AW];

    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en && row == ROW_BITS'(r)),
            .we_in  (we),
            .addr_in(addr_full[MACRO_AW-1:0]),
            .wd_in  (wdata[c*RAM_MACRO_BITS+:RAM_MACRO_BITS]),
            .rd_out (row_data[r][c*RAM_MACRO_BITS+:RAM_MACRO_BITS])
        );
      end
    end

    // Row slots past ROWS are never addressed and read as zero.
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
      assign row_data[r] = '0;
    end

    assign rdata = row_data[row_q];

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Control is X only before the owner leaves reset, and never again after.
  assert property (@(posedge clk) !$isunknown(en) |=> !$isunknown(en));
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH);

endmodule
