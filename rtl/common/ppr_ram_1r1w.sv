// =============================================================================
// ppr_ram_1r1w.sv : one-read one-write RAM, flops or register file macros
// =============================================================================
module ppr_ram_1r1w
  import ppr_pkg::*;
#(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 64,
    parameter  bit          USE_MACROS = 1'b0,
    parameter  bit          BYPASS     = 1'b1,
    localparam int unsigned AW         = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  // An array over RAM_FLOP_LIMIT bits is built from register file macros, and
  // so is a smaller one whose owner sets USE_MACROS. Every other array is
  // built from flops.
  if (!USE_MACROS && DEPTH * WIDTH <= RAM_FLOP_LIMIT) begin : g_flops

    // ---------------------------------------------------------------------------
    // Flop array
    // ---------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_macros

    // ---------------------------------------------------------------------------
    // Macro tiles
    // ---------------------------------------------------------------------------
    // Arrays up to 64 words deep use the 64x64 macro, deeper ones a column of
    // 128x64 macros. The last column is padded to the macro width.
    localparam int unsigned MACRO_WORDS = (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MACRO_BITS = 64;
    localparam int unsigned MACRO_AW = $clog2(MACRO_WORDS);
    localparam int unsigned ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_AW = MACRO_AW + ROW_BITS;
    localparam int unsigned ROW_SLOTS = 1 << ROW_BITS;
    localparam int unsigned PAD_WIDTH = COLS * MACRO_BITS;

    // Held write
    // Every write reaches the macro one cycle late, so a read that meets it on
    // the same row takes the held data instead of the macro's undefined output.
    // The held and read-select registers load every cycle, with no enable, so
    // that wr_en, rd_en and the bypass compare each drive a few flops only.
    // Like the macro output, rd_data is then valid only in the cycle after
    // rd_en. An owner that never reads a word in the cycle after its write
    // builds the wrapper without BYPASS, which leaves out the address compare
    // and the bypass register on its read path. hold_valid copies wr_en and
    // needs no reset.
    logic                                hold_valid;
    logic [  FULL_AW-1:0]                hold_addr;
    logic [PAD_WIDTH-1:0]                hold_data;
    logic [  FULL_AW-1:0]                rd_addr_full;
    logic [ ROW_BITS-1:0]                hold_row;
    logic [ ROW_BITS-1:0]                rd_row;
    logic [ ROW_BITS-1:0]                rd_row_q;
    logic [ROW_SLOTS-1:0][PAD_WIDTH-1:0] row_data;
    // Padding bits of the last column are written as zero and never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [PAD_WIDTH-1:0]                macro_data;
    // verilator lint_on UNUSEDSIGNAL

    always_ff @(posedge clk) begin
      hold_valid <= wr_en;
      hold_addr  <= FULL_AW'(wr_addr);
      hold_data  <= PAD_WIDTH'(wr_data);
    end

    assign rd_addr_full = FULL_AW'(rd_addr);
    assign hold_row     = hold_addr[FULL_AW-1:MACRO_AW];
    assign rd_row       = rd_addr_full[FULL_AW-1:MACRO_AW];

    always_ff @(posedge clk) begin
      rd_row_q <= rd_row;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_WORDS == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (hold_valid && hold_row == ROW_BITS'(r)),
              .waddr_in (hold_addr[MACRO_AW-1:0]),
              .wdata_in (hold_data[c*MACRO_BITS+:MACRO_BITS]),
              .wmask_in ({MACRO_BITS{1'b1}}),
              .rclk     (clk),
              .ren_in   (rd_en && rd_row == ROW_BITS'(r)),
              .raddr_in (rd_addr_full[MACRO_AW-1:0]),
              .rdata_out(row_data[r][c*MACRO_BITS+:MACRO_BITS])
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (hold_valid && hold_row == ROW_BITS'(r)),
              .waddr_in (hold_addr[MACRO_AW-1:0]),
              .wdata_in (hold_data[c*MACRO_BITS+:MACRO_BITS]),
              .wmask_in ({MACRO_BITS{1'b1}}),
              .rclk     (clk),
              .ren_in   (rd_en && rd_row == ROW_BITS'(r)),
              .raddr_in (rd_addr_full[MACRO_AW-1:0]),
              .rdata_out(row_data[r][c*MACRO_BITS+:MACRO_BITS])
          );
        end
      end
    end

    // Row slots past ROWS are never addressed and read as zero.
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
      assign row_data[r] = '0;
    end

    assign macro_data = row_data[rd_row_q];

    // Read select
    if (BYPASS) begin : g_bypass
      logic             bypass;
      logic             bypass_q;
      logic [WIDTH-1:0] bypass_data;

      assign bypass = hold_valid && hold_addr == rd_addr_full;

      always_ff @(posedge clk) begin
        bypass_q    <= bypass;
        bypass_data <= hold_data[WIDTH-1:0];
      end

      assign rd_data = bypass_q ? bypass_data : macro_data[WIDTH-1:0];
    end else begin : g_direct
      assign rd_data = macro_data[WIDTH-1:0];
    end

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Control is X only before the owner leaves reset, and never again after.
  assert property (@(posedge clk) !$isunknown(wr_en) |=> !$isunknown(wr_en));
  assert property (@(posedge clk) !$isunknown(rd_en) |=> !$isunknown(rd_en));
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr) && 32'(wr_addr) < DEPTH);
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr) && 32'(rd_addr) < DEPTH);

  // Without BYPASS the word written in the cycle before is not read
  if (!BYPASS) begin : g_held_read_check
    assert property (@(posedge clk) rd_en && $past(wr_en) |-> $past(wr_addr) != rd_addr);
  end
`endif

endmodule
