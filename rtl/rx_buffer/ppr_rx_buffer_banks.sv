// =============================================================================
// ppr_rx_buffer_banks.sv : banked record store with write queues
// =============================================================================
module ppr_rx_buffer_banks
  import ppr_pkg::*;
#(
    parameter  ppr_cfg_t    CFG     = CFG_BUILD,
    localparam int unsigned WORD_AW = $clog2(32'(CFG.rx_buffer_words))
) (
    input  logic                                core_clk,
    input  logic                                core_rst_n,
    input  logic [          1:0]                wr_valid,
    input  logic [          1:0][  WORD_AW-1:0] wr_word,
    input  logic [          1:0][WORD_BITS-1:0] wr_data,
    input  logic                                rd_req,
    input  logic [  WORD_AW-1:0]                rd_word,
    output logic                                rd_grant,
    output logic                                rd_data_valid,
    output logic [WORD_BITS-1:0]                rd_data
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  localparam int unsigned ROWS = 32'(CFG.rx_buffer_words) / BANKS;
  localparam int unsigned ROW_AW = WORD_AW - BANK_BITS;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_AW = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_CW = QUEUE_AW + 1;

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------
  logic [BANK_BITS-1:0] rd_bank;
  logic [   ROW_AW-1:0] rd_row;

  assign rd_bank = rd_word[BANK_BITS-1:0];
  assign rd_row  = rd_word[WORD_AW-1:BANK_BITS];

  logic [    BANKS-1:0]                bank_read;
  logic [BANK_BITS-1:0]                rd_bank_q;
  logic [    BANKS-1:0][WORD_BITS-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank

    // -------------------------------------------------------------------------
    // Write queue
    // -------------------------------------------------------------------------
    logic [QUEUE_DEPTH-1:0][   ROW_AW-1:0] queue_row_q;
    logic [QUEUE_DEPTH-1:0][WORD_BITS-1:0] queue_data_q;
    logic [   QUEUE_AW-1:0]                head_q;
    logic [   QUEUE_AW-1:0]                tail_q;
    logic [   QUEUE_CW-1:0]                count_q;
    logic [   QUEUE_AW-1:0]                newest;

    logic                                  in_valid;
    logic [     ROW_AW-1:0]                in_row;
    logic [  WORD_BITS-1:0]                in_data;

    always_comb begin
      in_valid = 1'b0;
      in_row   = '0;
      in_data  = '0;
      for (int s = 0; s < 2; s++) begin
        if (wr_valid[s] && wr_word[s][BANK_BITS-1:0] == BANK_BITS'(b)) begin
          in_valid = 1'b1;
          in_row   = wr_word[s][WORD_AW-1:BANK_BITS];
          in_data  = wr_data[s];
        end
      end
    end

    assign newest = tail_q - 1'b1;

    // -------------------------------------------------------------------------
    // Arbitration
    // -------------------------------------------------------------------------
    // A read waits while a write to its row is queued or arriving, because the
    // queued word is newer than the macro contents.
    logic read_here;
    logic hazard;
    logic do_write;
    logic do_read;
    logic merge;

    always_comb begin
      hazard = in_valid && in_row == rd_row;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (QUEUE_CW'(e) < count_q && queue_row_q[QUEUE_AW'(head_q+QUEUE_AW'(e))] == rd_row) begin
          hazard = 1'b1;
        end
      end
    end

    assign read_here = rd_req && rd_bank == BANK_BITS'(b);
    assign do_write     = count_q != '0 && (!read_here || hazard || count_q >= QUEUE_CW'(QUEUE_DEPTH - 1));
    assign do_read = read_here && !do_write && !hazard;
    assign bank_read[b] = do_read;

    // A word written twice in a row replaces the queued copy, unless that copy
    // leaves the queue in this cycle.
    assign merge = in_valid && count_q != '0 && queue_row_q[newest] == in_row &&
        !(do_write && count_q == QUEUE_CW'(1));

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        head_q  <= '0;
        tail_q  <= '0;
        count_q <= '0;
      end else begin
        if (do_write) begin
          head_q <= head_q + 1'b1;
        end
        if (in_valid && !merge) begin
          tail_q <= tail_q + 1'b1;
        end
        count_q <= count_q + QUEUE_CW'(in_valid && !merge) - QUEUE_CW'(do_write);
      end
    end

    always_ff @(posedge core_clk) begin
      if (in_valid) begin
        queue_row_q[merge?newest : tail_q]  <= in_row;
        queue_data_q[merge?newest : tail_q] <= in_data;
      end
    end

    // -------------------------------------------------------------------------
    // Macro
    // -------------------------------------------------------------------------
    ppr_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(WORD_BITS)
    ) u_ram (
        .clk  (core_clk),
        .en   (do_write || do_read),
        .we   (do_write),
        .addr (do_write ? queue_row_q[head_q] : rd_row),
        .wdata(queue_data_q[head_q]),
        .rdata(bank_rdata[b])
    );

`ifndef SYNTHESIS
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        count_q <= QUEUE_CW'(QUEUE_DEPTH));
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        count_q == QUEUE_CW'(QUEUE_DEPTH) |-> !in_valid || merge || do_write);
`endif

  end

  // ---------------------------------------------------------------------------
  // Read return
  // ---------------------------------------------------------------------------
  assign rd_grant = |bank_read;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_data_valid <= 1'b0;
      rd_bank_q     <= '0;
    end else begin
      rd_data_valid <= rd_grant;
      if (rd_grant) begin
        rd_bank_q <= rd_bank;
      end
    end
  end

  assign rd_data = bank_rdata[rd_bank_q];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  default clocking @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  // The two writes of a cycle go to different banks
  assert property (&wr_valid |-> wr_word[0][BANK_BITS-1:0] != wr_word[1][BANK_BITS-1:0]);
  assert property ($onehot0(bank_read));
  assert property (rd_grant |-> rd_req);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
