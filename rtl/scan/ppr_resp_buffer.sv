// =============================================================================
// ppr_resp_buffer.sv : SCANR payload store between collector and TX
// =============================================================================
module ppr_resp_buffer
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG   = CFG_BUILD,
    parameter type      pay_t = colword_t
) (
    input logic core_clk,
    input logic core_rst_n,

    // From the collector
    input  logic wr_valid,
    input  pay_t wr,
    output logic wr_ready,

    // To the TX builder
    output logic rd_valid,
    output pay_t rd,
    input  logic rd_ready,

    output logic [1:0] complete,
    output logic       released
);

  // Two beats form one RAM row. Every payload starts on a new row, and the
  // flags of its last beat are kept in a descriptor beside the RAM. The
  // buffer holds at most SLOTS payloads, the most that complete can count.
  localparam int unsigned ROW_BITS = 2 * WORD_BITS;
  localparam int unsigned ROWS = 32'(CFG.resp_buffer_words) / 2;
  localparam int unsigned ROW_AW = $clog2(ROWS);
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_AW = $clog2(DESC_DEPTH);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_AW = $clog2(OUT_DEPTH);
  localparam logic WRITE_PHASE = 1'b0;

  typedef struct packed {
    logic [ROW_AW-1:0]    row;
    logic                 two_beats;
    logic [WORD_COLS-1:0] col_valid;
  } desc_t;

  // ---------------------------------------------------------------------------
  // RAM access phase
  // ---------------------------------------------------------------------------
  logic phase_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      phase_q <= WRITE_PHASE;
    end else begin
      phase_q <= !phase_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Row assembly
  // ---------------------------------------------------------------------------
  logic                  wr_take;
  logic                  in_payload_q;
  logic  [   SLOT_W-1:0] held_q;
  logic                  pair_valid_q;
  logic  [WORD_BITS-1:0] pair_data_q;
  logic                  row_valid_q;
  logic  [ ROW_BITS-1:0] row_data_q;
  logic  [   ROW_AW-1:0] row_addr_q;
  logic                  row_end_q;
  desc_t                 row_desc_q;
  logic  [     ROW_AW:0] formed_q;
  logic  [     ROW_AW:0] written_q;
  logic  [     ROW_AW:0] issued_q;
  logic                  row_write;
  logic                  row_done;
  logic                  slot_free;
  logic                  row_free;
  logic                  row_reg_free;
  logic                  read_last;

  assign row_write    = row_valid_q && phase_q == WRITE_PHASE;
  // The flags of an idle input are not read, because a writer that has
  // sent nothing since reset leaves them unknown.
  assign row_done     = pair_valid_q || (wr_valid && wr.last);
  assign slot_free    = in_payload_q || held_q != SLOT_W'(SLOTS);
  assign row_free     = formed_q - issued_q != (ROW_AW + 1)'(ROWS);
  assign row_reg_free = !row_valid_q || row_write;
  assign wr_ready     = core_rst_n && slot_free && row_free && (!row_done || row_reg_free);
  assign wr_take      = wr_valid && wr_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_payload_q <= 1'b0;
      held_q       <= '0;
      pair_valid_q <= 1'b0;
      row_valid_q  <= 1'b0;
      formed_q     <= '0;
    end else begin
      if (wr_take) begin
        in_payload_q <= !wr.last;
        pair_valid_q <= !row_done;
      end

      if (wr_take && !in_payload_q && !read_last) begin
        held_q <= held_q + 1'b1;
      end else if (!(wr_take && !in_payload_q) && read_last) begin
        held_q <= held_q - 1'b1;
      end

      if (wr_take && row_done) begin
        row_valid_q <= 1'b1;
        formed_q    <= formed_q + 1'b1;
      end else if (row_write) begin
        row_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (wr_take && !row_done) begin
      pair_data_q <= wr.data;
    end
    if (wr_take && row_done) begin
      row_data_q <= pair_valid_q ? {wr.data, pair_data_q} : {{WORD_BITS{1'b0}}, wr.data};
      row_addr_q <= formed_q[ROW_AW-1:0];
      row_end_q  <= wr.last;
      row_desc_q <= '{row: formed_q[ROW_AW-1:0], two_beats: pair_valid_q, col_valid: wr.col_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  // A descriptor is written with the last row of its payload. The read side
  // uses it when that row is read, and complete drops when the last beat
  // leaves.
  desc_t              desc_q       [DESC_DEPTH];
  logic  [ DESC_AW:0] desc_wr_q;
  logic  [ DESC_AW:0] desc_issue_q;
  logic  [SLOT_W-1:0] complete_q;
  logic               desc_push;
  logic               desc_use;
  desc_t              desc_head;

  assign desc_push = row_write && row_end_q;
  assign desc_head = desc_q[desc_issue_q[DESC_AW-1:0]];

  always_ff @(posedge core_clk) begin
    if (desc_push) begin
      desc_q[desc_wr_q[DESC_AW-1:0]] <= row_desc_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      desc_wr_q    <= '0;
      desc_issue_q <= '0;
      complete_q   <= '0;
      written_q    <= '0;
    end else begin
      if (desc_push) begin
        desc_wr_q <= desc_wr_q + 1'b1;
      end
      if (desc_use) begin
        desc_issue_q <= desc_issue_q + 1'b1;
      end
      if (desc_push && !read_last) begin
        complete_q <= complete_q + 1'b1;
      end else if (!desc_push && read_last) begin
        complete_q <= complete_q - 1'b1;
      end
      if (row_write) begin
        written_q <= written_q + 1'b1;
      end
    end
  end

  assign complete = complete_q;
  assign released = read_last;

  // ---------------------------------------------------------------------------
  // Row reads
  // ---------------------------------------------------------------------------
  // A row is read only when the output queue has room for both of its beats
  // on top of what is already there.
  pay_t                 out_q          [OUT_DEPTH];
  logic [     OUT_AW:0] out_wr_q;
  logic [     OUT_AW:0] out_rd_q;
  logic [     OUT_AW:0] out_count;
  logic                 row_read;
  logic                 read_pending_q;
  logic                 read_end_q;
  logic                 read_two_q;
  logic [WORD_COLS-1:0] read_cols_q;
  logic                 read_first_q;
  logic                 head_ends_row;
  logic [ ROW_BITS-1:0] ram_rdata;
  logic                 ram_en;
  logic [   ROW_AW-1:0] ram_addr;

  assign out_count = out_wr_q - out_rd_q;
  assign head_ends_row = desc_wr_q != desc_issue_q && desc_head.row == issued_q[ROW_AW-1:0];
  assign row_read      = phase_q != WRITE_PHASE && written_q != issued_q && !read_pending_q
                         && out_count <= (OUT_AW + 1)'(OUT_DEPTH - 2);
  assign desc_use = row_read && head_ends_row;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      issued_q       <= '0;
      read_pending_q <= 1'b0;
      read_first_q   <= 1'b1;
    end else begin
      read_pending_q <= row_read;
      if (row_read) begin
        issued_q <= issued_q + 1'b1;
      end
      if (read_pending_q) begin
        read_first_q <= read_end_q;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (row_read) begin
      read_end_q  <= head_ends_row;
      read_two_q  <= !head_ends_row || desc_head.two_beats;
      read_cols_q <= head_ends_row ? desc_head.col_valid : '1;
    end
  end

  assign ram_en   = row_write || row_read;
  assign ram_addr = row_write ? row_addr_q : issued_q[ROW_AW-1:0];

  ppr_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .clk  (core_clk),
      .en   (ram_en),
      .we   (row_write),
      .addr (ram_addr),
      .wdata(row_data_q),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  logic rd_take;

  assign rd_take   = rd_valid && rd_ready;
  assign rd_valid  = out_count != '0;
  assign rd        = out_q[out_rd_q[OUT_AW-1:0]];
  assign read_last = rd_take && rd.last;

  always_ff @(posedge core_clk) begin
    if (read_pending_q) begin
      out_q[out_wr_q[OUT_AW-1:0]] <= '{
          first: read_first_q,
          last: read_end_q && !read_two_q,
          col_valid: (read_end_q && !read_two_q) ? read_cols_q : '1,
          data: ram_rdata[WORD_BITS-1:0]
      };
      if (read_two_q) begin
        out_q[out_wr_q[OUT_AW-1:0]+1'b1] <= '{
            first: 1'b0,
            last: read_end_q,
            col_valid: read_end_q ? read_cols_q : '1,
            data: ram_rdata[ROW_BITS-1:WORD_BITS]
        };
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_wr_q <= '0;
      out_rd_q <= '0;
    end else begin
      if (read_pending_q) begin
        out_wr_q <= out_wr_q + (read_two_q ? (OUT_AW + 1)'(2) : (OUT_AW + 1)'(1));
      end
      if (rd_take) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {wr_ready, rd_valid, complete, held_q, ram_en}
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(wr_valid));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) wr_valid && !wr_ready |=> wr_valid && $stable(
      wr
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rd_valid && !rd_ready |=> rd_valid && $stable(
      rd
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) wr_take |-> wr.first == !in_payload_q);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) wr_take && !wr.last |-> wr.col_valid == '1);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) wr_take && wr.last |-> wr.col_valid != '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) complete_q <= held_q);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) formed_q - issued_q <= (ROW_AW + 1)'(ROWS));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) out_count <= (OUT_AW + 1)'(OUT_DEPTH));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) row_write |-> !row_read);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) wr_take && row_done |-> row_reg_free);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) read_last |-> complete_q != '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
