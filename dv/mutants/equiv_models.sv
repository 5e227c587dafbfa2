// =============================================================================
// equiv_models.sv : flop models of the RAM wrappers for reset proofs
// =============================================================================
// Both copies of a module hold the same model, so a RAM write that is never
// read back cannot count as a difference, which it would at black box pins.
// The models take the flop array of the wrappers at every size.
module ppr_ram_1r1w #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 64,
    parameter  bit          USE_MACROS = 1'b0,
    parameter  bit          BYPASS     = 1'b1,
    localparam int unsigned AW         = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule

module ppr_ram_sp #(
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

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
    if (en && !we) begin
      rdata <= mem[addr];
    end
  end

endmodule
