// =============================================================================
// ppr_deskew_fifo.sv : lane FIFO showing its two oldest entries
// =============================================================================
module ppr_deskew_fifo #(
    parameter  type         T     = logic,
    parameter  int unsigned DEPTH = 96,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic core_clk,
    input logic core_rst_n,

    // Write side
    input  logic flush,
    input  logic wr_valid,
    input  T     wr_data,
    output logic overflow,

    // Oldest entries
    output logic       head_valid,
    output T           head,
    output logic       next_valid,
    output T           next,
    input  logic [1:0] pop
);

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // Three entries in flops in front of the RAM keep one read per cycle going
  // with the RAM's read latency, and a write into an empty FIFO lands here
  // directly so that it is visible in the next cycle.
  localparam int unsigned QUEUE = 3;
  localparam int unsigned QUEUE_BITS = $clog2(QUEUE + 1);
  localparam int unsigned WIDTH = $bits(T);

  typedef logic [QUEUE_BITS-1:0] queue_count_t;
  typedef logic [AW:0] ram_count_t;

  T                         queue_q       [QUEUE];
  T                         queue_d       [QUEUE];
  queue_count_t             queue_count_q;
  queue_count_t             queue_base;
  logic         [   AW-1:0] wr_ptr_q;
  logic         [   AW-1:0] rd_ptr_q;
  ram_count_t               ram_count_q;
  logic                     inflight_q;
  logic                     bypass;
  logic                     ram_write;
  logic                     ram_read;
  logic                     append;
  T                         append_data;
  logic         [WIDTH-1:0] ram_rd_data;

  assign bypass      = wr_valid && ram_count_q == '0 && !inflight_q
                       && queue_count_q != queue_count_t'(QUEUE);
  assign ram_write = wr_valid && !bypass && ram_count_q != ram_count_t'(DEPTH) && !flush;
  assign ram_read = ram_count_q != '0 && 32'(queue_count_q) + 32'(inflight_q) < QUEUE;
  assign append = bypass || inflight_q;
  assign append_data = inflight_q ? T'(ram_rd_data) : wr_data;
  assign queue_base = queue_count_q - queue_count_t'(pop);

  always_comb begin
    for (int unsigned i = 0; i < QUEUE; i++) begin
      queue_d[i] = queue_q[i];
      if (i + 32'(pop) < QUEUE) begin
        queue_d[i] = queue_q[i+32'(pop)];
      end
    end
    if (append) begin
      queue_d[queue_base] = append_data;
    end
  end

  always_ff @(posedge core_clk) begin
    for (int unsigned i = 0; i < QUEUE; i++) begin
      queue_q[i] <= queue_d[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers and counts
  // ---------------------------------------------------------------------------
  function automatic logic [AW-1:0] advance(logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      queue_count_q <= '0;
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      ram_count_q   <= '0;
      inflight_q    <= 1'b0;
      overflow      <= 1'b0;
    end else if (flush) begin
      queue_count_q <= '0;
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      ram_count_q   <= '0;
      inflight_q    <= 1'b0;
      overflow      <= 1'b0;
    end else begin
      queue_count_q <= queue_base + queue_count_t'(append);
      inflight_q    <= ram_read;
      overflow      <= wr_valid && !bypass && !ram_write;
      if (ram_write) begin
        wr_ptr_q <= advance(wr_ptr_q);
      end
      if (ram_read) begin
        rd_ptr_q <= advance(rd_ptr_q);
      end
      ram_count_q <= ram_count_q + ram_count_t'(ram_write) - ram_count_t'(ram_read);
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  ppr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (core_clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign head_valid = queue_count_q != '0;
  assign head       = queue_q[0];
  assign next_valid = queue_count_q > queue_count_t'(1);
  assign next       = queue_q[1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_pop_available :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   queue_count_t'(pop) <= queue_count_q);

  a_ram_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   ram_count_q <= ram_count_t'(DEPTH));

  a_landing_has_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   inflight_q |-> queue_base < queue_count_t'(QUEUE));

  a_order_kept :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   bypass |-> !inflight_q && ram_count_q == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
