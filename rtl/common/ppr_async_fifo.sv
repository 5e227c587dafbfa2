// =============================================================================
// ppr_async_fifo.sv : gray-pointer FIFO between two clock domains
// =============================================================================
module ppr_async_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 16,
    parameter bit HOLD_READ_SIDE = 1'b0,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    // Write side
    input  logic        wr_clk,
    input  logic        wr_rst_n,
    input  logic        wr_valid,
    output logic        wr_ready,
    input  T            wr_data,
    output logic [AW:0] wr_level,

    // Read side
    input  logic        rd_clk,
    input  logic        rd_rst_n,
    output logic        rd_valid,
    input  logic        rd_ready,
    output T            rd_data,
    output logic [AW:0] rd_level
);

  typedef logic [AW:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[AW] = gray[AW];
    for (int i = int'(AW) - 1; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset crossing
  // ---------------------------------------------------------------------------
  // Either reset clears both sides. Each side sees the other's reset at once
  // and releases through its own synchronizer, so both pointers restart from
  // zero and each side stays closed until both resets are gone. The write side
  // opens on the edge that releases its synchronizer, and writes made before
  // the read side opens wait for it.
  //
  // A reset that is low from power-up acts on a flop only at its own clock
  // edge, and a read clock such as TCK may not run until long after the
  // release. With HOLD_READ_SIDE the write side therefore holds the read side
  // in reset until it has sampled the read side reset low, and opens only
  // when it then sees it rise. This costs a few cycles after each reset.
  logic both_rst_n;
  logic rd_arst_n;
  logic wr_side_rst_n;
  logic rd_side_rst_n;
  logic wr_hold_n_q;

  assign both_rst_n = wr_rst_n & rd_rst_n;
  assign rd_arst_n  = both_rst_n & wr_hold_n_q;

  ppr_reset_sync u_wr_reset_sync (
      .clk   (wr_clk),
      .arst_n(both_rst_n),
      .rst_n (wr_side_rst_n)
  );

  ppr_reset_sync u_rd_reset_sync (
      .clk   (rd_clk),
      .arst_n(rd_arst_n),
      .rst_n (rd_side_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  T     mem_q    [DEPTH];
  ptr_t wr_ptr_q;
  ptr_t rd_ptr_q;
  logic push;
  logic pop;

  always_ff @(posedge wr_clk) begin
    if (push) begin
      mem_q[wr_ptr_q[AW-1:0]] <= wr_data;
    end
  end

  assign rd_data = mem_q[rd_ptr_q[AW-1:0]];

  // ---------------------------------------------------------------------------
  // Pointer crossing
  // ---------------------------------------------------------------------------
  ptr_t wr_ptr_gray_q;
  ptr_t rd_ptr_gray_q;
  ptr_t wr_ptr_gray_sync;
  ptr_t rd_ptr_gray_sync;

  for (genvar i = 0; i <= AW; i++) begin : g_ptr_sync
    ppr_sync_bit u_wr_ptr_sync (
        .clk  (rd_clk),
        .rst_n(rd_side_rst_n),
        .d    (wr_ptr_gray_q[i]),
        .q    (wr_ptr_gray_sync[i])
    );

    ppr_sync_bit u_rd_ptr_sync (
        .clk  (wr_clk),
        .rst_n(wr_side_rst_n),
        .d    (rd_ptr_gray_q[i]),
        .q    (rd_ptr_gray_sync[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  ptr_t wr_ptr_next;
  logic wr_open;

  if (HOLD_READ_SIDE) begin : g_hold
    ppr_reset_hold u_read_side_hold (
        .clk      (wr_clk),
        .rst_n    (wr_side_rst_n),
        .far_rst_n(rd_side_rst_n),
        .hold_n   (wr_hold_n_q),
        .far_ready(wr_open)
    );
  end else begin : g_no_hold
    assign wr_hold_n_q = 1'b1;
    assign wr_open     = wr_side_rst_n;
  end

  assign wr_ptr_next = wr_ptr_q + ptr_t'(push);

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_ptr_q      <= '0;
      wr_ptr_gray_q <= '0;
    end else begin
      wr_ptr_q      <= wr_ptr_next;
      wr_ptr_gray_q <= bin_to_gray(wr_ptr_next);
    end
  end

  assign wr_level = wr_ptr_q - gray_to_bin(rd_ptr_gray_sync);
  assign wr_ready = wr_open & ~wr_level[AW];
  assign push     = wr_valid & wr_ready;

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  ptr_t rd_ptr_next;

  assign rd_ptr_next = rd_ptr_q + ptr_t'(pop);

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_ptr_q      <= '0;
      rd_ptr_gray_q <= '0;
    end else begin
      rd_ptr_q      <= rd_ptr_next;
      rd_ptr_gray_q <= bin_to_gray(rd_ptr_next);
    end
  end

  assign rd_level = gray_to_bin(wr_ptr_gray_sync) - rd_ptr_q;
  assign rd_valid = (rd_level != '0);
  assign pop      = rd_valid & rd_ready;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read resets as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET

  // Occupancy from both raw pointers, for checking only
  ptr_t occupancy;
  logic both_active;

  assign occupancy   = wr_ptr_q - rd_ptr_q;
  // With the hold, the read side counts as active only once it is proven
  assign both_active = (HOLD_READ_SIDE ? wr_open : wr_side_rst_n) & rd_side_rst_n;

  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "ppr_async_fifo: DEPTH %0d is not a power of two", DEPTH);
  end

  a_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!both_active) push |-> occupancy < ptr_t'(DEPTH));

  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!both_active) occupancy <= ptr_t'(DEPTH));

  a_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!both_active) pop |-> occupancy != '0);

  a_rd_level_lags :
  assert property (@(posedge rd_clk) disable iff (!both_active) rd_level <= occupancy);

  a_wr_level_leads :
  assert property (@(posedge wr_clk) disable iff (!both_active) wr_level >= occupancy);

  a_wr_ptr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) $countones(
      wr_ptr_gray_q ^ $past(wr_ptr_gray_q)
  ) <= 1);

  a_rd_ptr_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) $countones(
      rd_ptr_gray_q ^ $past(rd_ptr_gray_q)
  ) <= 1);

  // Checked from the second reset cycle, as a reset that is low from the
  // start acts only at the first clock edge
  a_rd_closed_in_reset :
  assert property (@(posedge rd_clk) !rd_side_rst_n |=> !rd_valid);

  a_wr_closed_in_reset :
  assert property (@(posedge wr_clk) ##1 !wr_side_rst_n |-> !wr_ready);

  if (!HOLD_READ_SIDE) begin : g_open_check
    a_wr_open_at_release :
    assert property (@(posedge wr_clk) wr_side_rst_n && !wr_level[AW] |-> wr_ready);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
