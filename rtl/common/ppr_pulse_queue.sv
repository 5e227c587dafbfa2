// =============================================================================
// ppr_pulse_queue.sv : events counted out as one pulse a cycle
// =============================================================================
module ppr_pulse_queue #(
    parameter int unsigned PENDING_BITS = 8,
    parameter int unsigned COUNT_BITS   = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [COUNT_BITS-1:0] count,
    output logic                  pulse
);

  // Events beyond what the pending count holds are dropped, so the queue
  // saturates like the counters it feeds.
  localparam int unsigned TOTAL_BITS = (PENDING_BITS > COUNT_BITS ? PENDING_BITS : COUNT_BITS) + 1;

  logic [PENDING_BITS-1:0] pending_q;
  logic [  TOTAL_BITS-1:0] total;
  logic [  TOTAL_BITS-1:0] left;

  assign total = TOTAL_BITS'(pending_q) + TOTAL_BITS'(count);
  assign left  = (total == '0) ? '0 : total - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      pulse     <= 1'b0;
    end else begin
      pending_q <= (left > TOTAL_BITS'({PENDING_BITS{1'b1}})) ? '1 : PENDING_BITS'(left);
      pulse     <= total != '0;
    end
  end

endmodule
