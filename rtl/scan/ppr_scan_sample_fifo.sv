// =============================================================================
// ppr_scan_sample_fifo.sv : sample FIFO in front of the compress network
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

    // Head
    output logic                 fifo_head_valid,
    output logic [NUM_CHANS-1:0] fifo_head_data,
    input  logic                 pop,

    output logic [SAMPLE_PTR_W:0] fifo_count
);

  // The RAM address and read enable come straight from registers, because
  // they drive every macro of the array. The sample at the RAM output is
  // the head for one cycle. One that is not taken is dropped together with
  // the read behind it and read again, which costs two cycles whenever the
  // compress network holds back. A sample is read two cycles after its write
  // at the earliest, once the RAM wrapper has passed it on to the macro, so
  // the RAM is built without its bypass.
  logic [SAMPLE_PTR_W:0] fifo_wr_ptr_q;
  logic [SAMPLE_PTR_W:0] fifo_take_ptr_q;
  logic [SAMPLE_PTR_W:0] read_ptr_q;
  logic [SAMPLE_PTR_W:0] read_ptr_d;
  logic                  read_q;
  logic                  head_valid_q;
  logic                  drop;
  logic                  retry_ready;
  logic                  next_ready;

  assign fifo_count      = fifo_wr_ptr_q - fifo_take_ptr_q;
  assign fifo_head_valid = head_valid_q;

  // A head left standing is read again right away, else the reads run on.
  assign drop            = head_valid_q && !pop;
  assign read_ptr_d      = drop ? fifo_take_ptr_q : read_ptr_q + (SAMPLE_PTR_W + 1)'(read_q);
  assign retry_ready     = fifo_take_ptr_q != fifo_wr_ptr_q;
  assign next_ready      = read_ptr_q + (SAMPLE_PTR_W + 1)'(read_q) != fifo_wr_ptr_q;

  ppr_ram_1r1w #(
      .DEPTH (SAMPLE_DEPTH),
      .WIDTH (NUM_CHANS),
      .BYPASS(1'b0)
  ) u_sample_ram (
      .clk    (core_clk),
      .wr_en  (sample),
      .wr_addr(fifo_wr_ptr_q[SAMPLE_PTR_W-1:0]),
      .wr_data(chan_scan_out),
      .rd_en  (read_q),
      .rd_addr(read_ptr_q[SAMPLE_PTR_W-1:0]),
      .rd_data(fifo_head_data)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fifo_wr_ptr_q   <= '0;
      fifo_take_ptr_q <= '0;
      read_ptr_q      <= '0;
      read_q          <= 1'b0;
      head_valid_q    <= 1'b0;
    end else begin
      if (sample) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      if (pop) begin
        fifo_take_ptr_q <= fifo_take_ptr_q + 1'b1;
      end
      read_ptr_q   <= read_ptr_d;
      read_q       <= drop ? retry_ready : next_ready;
      head_valid_q <= read_q && !drop;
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
  assert property (@(posedge core_clk) disable iff (!core_rst_n) pop |-> fifo_head_valid);

  // The head is always the oldest sample not taken, and reads stay in order.
  logic [SAMPLE_PTR_W:0] head_ptr_q;

  always_ff @(posedge core_clk) begin
    head_ptr_q <= read_ptr_q;
  end

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   fifo_head_valid |-> head_ptr_q == fifo_take_ptr_q);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   read_q |-> read_ptr_q - fifo_take_ptr_q < fifo_count);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
