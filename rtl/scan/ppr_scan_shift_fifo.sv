// =============================================================================
// ppr_scan_shift_fifo.sv : shift FIFO and drain of abandoned vectors
// =============================================================================
module ppr_scan_shift_fifo
  import ppr_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(FIFO_DEPTH)
) (
    input logic core_clk,
    input logic core_rst_n,

    // Vectors from the expand network
    input  logic                 vec_valid,
    input  logic [NUM_CHANS-1:0] vec_data,
    input  logic                 vec_last,
    output logic                 vec_pop,

    // Sequencer side
    input  logic                 pop,
    input  logic                 plan_tick,
    input  logic                 drain,
    output logic [      PTR_W:0] fifo_count,
    output logic [NUM_CHANS-1:0] head_data,
    output logic                 head_last,
    output logic                 draining
);

  // ---------------------------------------------------------------------------
  // Shift FIFO
  // ---------------------------------------------------------------------------
  // All channels shift together, so one pair of pointers serves every channel.
  logic [ NUM_CHANS-1:0] fifo_q      [FIFO_DEPTH];
  logic [FIFO_DEPTH-1:0] fifo_last_q;
  logic [       PTR_W:0] wr_ptr_q;
  logic [       PTR_W:0] rd_ptr_q;
  logic                  drop;
  logic                  drain_q;

  assign fifo_count = wr_ptr_q - rd_ptr_q;

  always_ff @(posedge core_clk) begin
    if (vec_valid) begin
      fifo_q[wr_ptr_q[PTR_W-1:0]]      <= vec_data;
      fifo_last_q[wr_ptr_q[PTR_W-1:0]] <= vec_last;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + (PTR_W + 1)'(vec_valid);
      rd_ptr_q <= rd_ptr_q + (PTR_W + 1)'(pop || drop);
    end
  end

  assign vec_pop = pop || drop;
  assign head_data = fifo_q[rd_ptr_q[PTR_W-1:0]];
  assign head_last = fifo_last_q[rd_ptr_q[PTR_W-1:0]];

  // Vectors of an abandoned SCAN are dropped at the core rate, up to the one
  // tagged last.
  assign drop = drain_q && fifo_count != '0;

  // ---------------------------------------------------------------------------
  // Drain of an abandoned SCAN's vectors
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      drain_q <= 1'b0;
    end else if (plan_tick && drain) begin
      drain_q <= 1'b1;
    end else if (drop && fifo_last_q[rd_ptr_q[PTR_W-1:0]]) begin
      drain_q <= 1'b0;
    end
  end

  assign draining = drain_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_fifo_no_overflow :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      vec_valid |-> fifo_count < (PTR_W + 1)'(FIFO_DEPTH));

  a_fifo_no_underflow :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) pop |-> fifo_count != '0);

  a_drain_alone :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) drain_q |-> !pop);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
