// =============================================================================
// tb_ram_1r1w_bench.sv : random traffic on one 1R1W RAM
// =============================================================================
module tb_ram_1r1w_bench #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    parameter  bit          MACROS = 1'b0,
    parameter  int unsigned CYCLES = 4000,
    parameter  bit          BYPASS = 1'b1,
    localparam int unsigned AW     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned checks,
    output int unsigned errors
);

  logic             wr_en;
  logic [   AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic             rd_en;
  logic [   AW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  ppr_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .USE_MACROS(MACROS),
      .BYPASS    (BYPASS)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ---------------------------------------------------------------------------
  // Reference array
  // ---------------------------------------------------------------------------
  logic        [WIDTH-1:0] model        [DEPTH];
  bit                      written      [DEPTH];
  bit                      expect_valid;
  logic        [WIDTH-1:0] expected;
  int unsigned             expect_addr;
  int unsigned             same_address;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Addresses come from the whole array or, in bursts, from a window of four
  // so that reads meet writes to the same word in the same and next cycles.
  int unsigned window_base;
  int unsigned burst_left;
  bit          window_mode;

  function automatic logic [AW-1:0] random_addr();
    if (window_mode) begin
      return AW'(window_base + $urandom_range(0, 3));
    end
    return AW'($urandom_range(0, DEPTH - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and check
  // ---------------------------------------------------------------------------
  int unsigned          cycle;
  logic        [AW-1:0] next_rd_addr;
  bit                   next_rd_en;

  initial begin
    wr_en        = 1'b0;
    rd_en        = 1'b0;
    wr_addr      = '0;
    rd_addr      = '0;
    wr_data      = '0;
    done         = 1'b0;
    checks       = 0;
    errors       = 0;
    expect_valid = 1'b0;
    cycle        = 0;
    burst_left   = 0;
    same_address = 0;
  end

  always @(posedge clk) begin
    if (!done) begin
      // Read result of the previous cycle
      if (expect_valid) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          $error("ram_1r1w %0dx%0d: address %0d read %h, expected %h", DEPTH, WIDTH, expect_addr,
                 rd_data, expected);
        end
      end

      // Read sees the array before the write of the same edge
      expect_valid = 1'b0;
      if (rd_en && written[rd_addr]) begin
        expect_valid = 1'b1;
        expected     = model[rd_addr];
        expect_addr  = rd_addr;
        if (wr_en && wr_addr == rd_addr) begin
          same_address++;
        end
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end

      // Next operation
      cycle++;
      if (burst_left == 0) begin
        burst_left  = 8 + $urandom_range(0, 56);
        window_mode = ($urandom_range(0, 1) == 1);
        window_base = $urandom_range(0, DEPTH - 4);
      end
      burst_left--;
      if (cycle >= CYCLES) begin
        wr_en <= 1'b0;
        rd_en <= 1'b0;
        done  <= 1'b1;
      end else begin
        // Without the bypass the word written now is not read next cycle
        next_rd_addr = random_addr();
        next_rd_en   = ($urandom_range(0, 9) < 7);
        if (!BYPASS && wr_en && next_rd_addr == wr_addr) begin
          next_rd_en = 1'b0;
        end
        wr_en   <= ($urandom_range(0, 9) < 7);
        rd_en   <= next_rd_en;
        wr_addr <= random_addr();
        rd_addr <= next_rd_addr;
        wr_data <= random_word();
      end
    end
  end

endmodule
