// =============================================================================
// fakeregfile_128x64.sv : simulation model of the 128x64 register file macro
// =============================================================================
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned WORDS = 128;

  logic [63:0] mem[WORDS];

  // Write port
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < WORDS; word++) begin
        mem[word] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port
  // A read of the row written at the same edge returns X, because the macro
  // does not define its data. Both ports are taken to share one clock, as the
  // RAM wrapper connects them.
  always_ff @(posedge rclk) begin
    rdata_out <= 'x;
    if (ren_in === 1'b1 && !(wen_in !== 1'b0 && waddr_in === raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
