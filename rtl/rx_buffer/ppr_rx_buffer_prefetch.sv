// =============================================================================
// ppr_rx_buffer_prefetch.sv : committed record FIFO in front of the executor
// =============================================================================
module ppr_rx_buffer_prefetch
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG = CFG_BUILD
) (
    input  logic      core_clk,
    input  logic      core_rst_n,
    input  logic      in_valid,
    input  rec_beat_t in_beat,
    output logic      in_ready,
    output logic      out_valid,
    output rec_beat_t out_beat,
    input  logic      out_ready
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  // Beats alternate between two single-port banks, so a read and a write meet
  // on one bank only when both pointers have the same parity.
  localparam int unsigned DEPTH = 32'(CFG.prefetch_words);
  localparam int unsigned BANKS = 2;
  localparam int unsigned ROWS = DEPTH / BANKS;
  localparam int unsigned ROW_AW = $clog2(ROWS);
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_IW = $clog2(OUT_DEPTH);
  // The output slots are rounded up to a power of two, so that every head
  // value reads a slot. The slots past OUT_DEPTH are never written.
  localparam int unsigned OUT_SLOTS = 1 << OUT_IW;
  localparam int unsigned COUNT_W = $clog2(WORD_COLS + 1);
  localparam int unsigned SIDE_BITS = 2 + 2 + COUNT_W;

  typedef struct packed {
    rec_kind_e          kind;
    logic               first;
    logic               last;
    logic [COUNT_W-1:0] cols;
  } side_t;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  // A beat is written to the banks from a register, because the write enables
  // of the flop banks fan out too far to follow the parser in the same cycle.
  // The register counts as one entry of the FIFO, and a read in the same cycle
  // makes room for it, so a full FIFO still takes a beat every second cycle.
  logic                   stage_valid_q;
  rec_beat_t              stage_beat_q;

  // ---------------------------------------------------------------------------
  // Pointers and arbitration
  // ---------------------------------------------------------------------------
  logic      [ PTR_W-1:0] wr_ptr_q;
  logic      [ PTR_W-1:0] rd_ptr_q;
  logic      [ PTR_W-1:0] used;
  logic                   rd_fire;
  logic                   wr_fire;
  logic      [OUT_CW-1:0] out_count_q;
  logic                   inflight_q;

  // A write wins a bank conflict. With the read first, a consumer at half a
  // word per cycle locks both pointers to one parity and the FIFO never fills.
  assign used = wr_ptr_q - rd_ptr_q;
  assign in_ready = 32'(used) + 32'(stage_valid_q) - 32'(rd_fire) < DEPTH;
  assign wr_fire = stage_valid_q;
  assign rd_fire  = used != '0 && 32'(out_count_q) + 32'(inflight_q) < OUT_DEPTH &&
      !(wr_fire && rd_ptr_q[0] == wr_ptr_q[0]);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= in_valid && in_ready;
    end
  end

  always_ff @(posedge core_clk) begin
    if (in_valid && in_ready) begin
      stage_beat_q <= in_beat;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      inflight_q <= 1'b0;
    end else begin
      if (wr_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_fire) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      inflight_q <= rd_fire;
    end
  end

  // ---------------------------------------------------------------------------
  // Side information
  // ---------------------------------------------------------------------------
  side_t in_side;

  always_comb begin
    in_side.kind  = stage_beat_q.kind;
    in_side.first = stage_beat_q.beat.first;
    in_side.last  = stage_beat_q.beat.last;
    in_side.cols  = '0;
    for (int c = 0; c < WORD_COLS; c++) begin
      if (stage_beat_q.beat.col_valid[c]) begin
        in_side.cols = COUNT_W'(c + 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // The side information sits in flops with a write and a read port of their
  // own, so their row enables and read select come straight from the
  // pointers rather than through the address pick of the data banks.
  localparam int unsigned AW = PTR_W - 1;

  logic [    BANKS-1:0][WORD_BITS-1:0] bank_data;
  logic [SIDE_BITS-1:0]                side_data;
  logic                                rd_bank_q;

  ppr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(SIDE_BITS)
  ) u_side (
      .clk    (core_clk),
      .wr_en  (wr_fire),
      .wr_addr(wr_ptr_q[AW-1:0]),
      .wr_data(in_side),
      .rd_en  (rd_fire),
      .rd_addr(rd_ptr_q[AW-1:0]),
      .rd_data(side_data)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic              bank_write;
    logic              bank_read;
    logic [ROW_AW-1:0] bank_addr;

    assign bank_write = wr_fire && wr_ptr_q[0] == 1'(b);
    assign bank_read  = rd_fire && rd_ptr_q[0] == 1'(b);
    assign bank_addr  = bank_write ? wr_ptr_q[ROW_AW:1] : rd_ptr_q[ROW_AW:1];

    ppr_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(WORD_BITS)
    ) u_data (
        .clk  (core_clk),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(stage_beat_q.beat.data),
        .rdata(bank_data[b])
    );
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_bank_q <= 1'b0;
    end else if (rd_fire) begin
      rd_bank_q <= rd_ptr_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  side_t                     rd_side;
  rec_beat_t                 rd_beat;
  rec_beat_t [OUT_SLOTS-1:0] out_q;
  logic      [   OUT_IW-1:0] out_head_q;
  logic      [   OUT_IW-1:0] out_tail_q;
  logic                      out_pop;

  assign rd_side = side_t'(side_data);

  always_comb begin
    rd_beat                = '0;
    rd_beat.kind           = rd_side.kind;
    rd_beat.beat.first     = rd_side.first;
    rd_beat.beat.last      = rd_side.last;
    rd_beat.beat.col_valid = WORD_COLS'((1 << rd_side.cols) - 1);
    rd_beat.beat.data      = bank_data[rd_bank_q];
  end

  assign out_valid = out_count_q != '0;
  assign out_beat  = out_q[out_head_q];
  assign out_pop   = out_valid && out_ready;

  function automatic logic [OUT_IW-1:0] out_next(logic [OUT_IW-1:0] index);
    return (32'(index) == OUT_DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_head_q  <= '0;
      out_tail_q  <= '0;
      out_count_q <= '0;
      out_q       <= '0;
    end else begin
      if (inflight_q) begin
        out_q[out_tail_q] <= rd_beat;
        out_tail_q        <= out_next(out_tail_q);
      end
      if (out_pop) begin
        out_head_q <= out_next(out_head_q);
      end
      out_count_q <= out_count_q + OUT_CW'(inflight_q) - OUT_CW'(out_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  default clocking @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  assert property (32'(used) + 32'(stage_valid_q) <= DEPTH);
  assert property (32'(out_count_q) <= OUT_DEPTH);
  assert property (32'(out_head_q) < OUT_DEPTH && 32'(out_tail_q) < OUT_DEPTH);
  // One access per bank and cycle
  assert property (!(wr_fire && rd_fire && rd_ptr_q[0] == wr_ptr_q[0]));
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_beat));
  // Valid columns of a beat are contiguous from column 0
  assert property (in_valid |-> (in_beat.beat.col_valid & (in_beat.beat.col_valid + 1'b1)) == '0);
  assert property (in_valid && in_beat.kind != REC_PACKET |->
      in_beat.beat.first && in_beat.beat.last && in_beat.beat.col_valid == '0);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
