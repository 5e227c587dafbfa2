// =============================================================================
// ppr_scan_sample_fifo.sv : sample FIFO with first and last flags
// =============================================================================
module ppr_scan_sample_fifo
  import ppr_pkg::*;
#(
    parameter  int unsigned SAMPLE_DEPTH = 128,
    localparam int unsigned SAMPLE_PTR_W = $clog2(SAMPLE_DEPTH)
) (
    input logic core_clk,
    input logic core_rst_n,

    // Samples
    input logic                 sample,
    input logic [NUM_CHANS-1:0] chan_scan_out,
    input logic                 sample_first,
    input logic                 sample_last,

    // Head
    output logic                 fifo_head_valid,
    output logic                 fifo_head_first,
    output logic                 fifo_head_last,
    output logic [NUM_CHANS-1:0] fifo_head_data,
    input  logic                 pop,

    output logic [SAMPLE_PTR_W:0] fifo_count
);

  // The head is read again every cycle, so the RAM output holds it until it
  // is taken. A sample becomes the head one cycle after its write, because a
  // read of the row written in the same cycle returns the old data.
  logic [SAMPLE_DEPTH-1:0] fifo_first_q;
  logic [SAMPLE_DEPTH-1:0] fifo_last_q;
  logic [  SAMPLE_PTR_W:0] fifo_wr_ptr_q;
  logic [  SAMPLE_PTR_W:0] fifo_rd_ptr_q;
  logic [  SAMPLE_PTR_W:0] fifo_rd_ptr_next;
  logic                    fifo_head_valid_q;
  logic                    fifo_read;

  assign fifo_count = fifo_wr_ptr_q - fifo_rd_ptr_q;
  assign fifo_head_valid = fifo_head_valid_q;
  assign fifo_head_first = fifo_first_q[fifo_rd_ptr_q[SAMPLE_PTR_W-1:0]];
  assign fifo_head_last = fifo_last_q[fifo_rd_ptr_q[SAMPLE_PTR_W-1:0]];
  assign fifo_rd_ptr_next = fifo_rd_ptr_q + (SAMPLE_PTR_W + 1)'(pop);
  assign fifo_read = fifo_wr_ptr_q != fifo_rd_ptr_next;

  ppr_ram_1r1w #(
      .DEPTH(SAMPLE_DEPTH),
      .WIDTH(NUM_CHANS)
  ) u_sample_ram (
      .clk    (core_clk),
      .wr_en  (sample),
      .wr_addr(fifo_wr_ptr_q[SAMPLE_PTR_W-1:0]),
      .wr_data(chan_scan_out),
      .rd_en  (fifo_read),
      .rd_addr(fifo_rd_ptr_next[SAMPLE_PTR_W-1:0]),
      .rd_data(fifo_head_data)
  );

  always_ff @(posedge core_clk) begin
    if (sample) begin
      fifo_first_q[fifo_wr_ptr_q[SAMPLE_PTR_W-1:0]] <= sample_first;
      fifo_last_q[fifo_wr_ptr_q[SAMPLE_PTR_W-1:0]]  <= sample_last;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fifo_wr_ptr_q     <= '0;
      fifo_rd_ptr_q     <= '0;
      fifo_head_valid_q <= 1'b0;
    end else begin
      if (sample) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      fifo_rd_ptr_q     <= fifo_rd_ptr_next;
      fifo_head_valid_q <= fifo_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   sample |-> fifo_count < (SAMPLE_PTR_W + 1)'(SAMPLE_DEPTH));
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   fifo_count <= (SAMPLE_PTR_W + 1)'(SAMPLE_DEPTH));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
