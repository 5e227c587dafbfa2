// =============================================================================
// async_fifo_formal.sv : order and occupancy proof of the async FIFO
// =============================================================================
module async_fifo_formal #(
    parameter bit HOLD = 1'b1
) (
    (* gclk *) input logic gclk,
               input logic wr_clk,
               input logic rd_clk,
               input logic wr_rst_n,
               input logic rd_rst_n,
               input logic wr_valid,
               input logic rd_ready
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_BITS = 4;

  typedef logic [COUNT_BITS-1:0] count_t;

  logic         wr_ready;
  logic         rd_valid;
  count_t       wr_data;
  count_t       rd_data;
  logic   [2:0] wr_level;
  logic   [2:0] rd_level;

  ppr_async_fifo #(
      .T             (count_t),
      .DEPTH         (DEPTH),
      .HOLD_READ_SIDE(HOLD)
  ) u_fifo (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .wr_level(wr_level),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .rd_level(rd_level)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge gclk) begin
    init_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Numbered words
  // ---------------------------------------------------------------------------
  // Each word carries its push number, so a lost, repeated or reordered word
  // shows as a read number that differs from the pop count.
  count_t pushed_q;
  count_t popped_q;

  assign wr_data = pushed_q;

  always_ff @(posedge wr_clk or negedge u_fifo.wr_side_rst_n) begin
    if (!u_fifo.wr_side_rst_n) begin
      pushed_q <= '0;
    end else if (wr_valid && wr_ready) begin
      pushed_q <= pushed_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk or negedge u_fifo.rd_side_rst_n) begin
    if (!u_fifo.rd_side_rst_n) begin
      popped_q <= '0;
    end else if (rd_valid && rd_ready) begin
      popped_q <= popped_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [2:0] occupancy;
  logic       both_active;

  assign occupancy   = u_fifo.wr_ptr_q - u_fifo.rd_ptr_q;
  // With the hold, the read side counts as active only once it is proven
  assign both_active = (HOLD ? u_fifo.wr_open : u_fifo.wr_side_rst_n) && u_fifo.rd_side_rst_n;

  always_comb begin
    if (init_q) begin
      assume (!wr_rst_n && !rd_rst_n);
    end
    if (both_active) begin
      assert (occupancy <= 3'(DEPTH));
      if (rd_valid) begin
        assert (rd_data == popped_q);
        assert (occupancy != '0);
      end
      if (wr_ready) begin
        assert (occupancy < 3'(DEPTH));
      end
    end
  end

endmodule
