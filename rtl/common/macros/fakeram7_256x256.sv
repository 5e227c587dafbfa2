// =============================================================================
// fakeram7_256x256.sv : simulation model of the 256x256 SRAM macro
// =============================================================================
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned WORDS = 256;

  logic [255:0] mem[WORDS];

  // Read data is held only for the cycle after a read, so the output is X
  // after a write or an idle cycle. Unknown control loses the contents.
  always_ff @(posedge clk) begin
    rd_out <= 'x;
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int word = 0; word < WORDS; word++) begin
        mem[word] <= 'x;
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
