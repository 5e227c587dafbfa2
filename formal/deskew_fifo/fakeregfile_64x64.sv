// =============================================================================
// fakeregfile_64x64.sv : register file macro cut down for proofs
// =============================================================================
module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  // Only the rows that the reduced FIFO addresses are kept. A write past them
  // is lost and a read past them returns a free value, which the order check
  // of the harness would catch.
  localparam int unsigned WORDS = 4;
  localparam int unsigned AW = $clog2(WORDS);

  logic [63:0] mem[WORDS];

  // A read of the row written at the same edge is undefined in the macro, so
  // the model returns a free value there.
  (* anyseq *) logic [63:0] undefined_data;

  always_ff @(posedge wclk) begin
    if (wen_in && waddr_in < 6'(WORDS)) begin
      mem[waddr_in[AW-1:0]] <= (mem[waddr_in[AW-1:0]] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && raddr_in < 6'(WORDS) && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in[AW-1:0]];
    end else begin
      rdata_out <= undefined_data;
    end
  end

endmodule
