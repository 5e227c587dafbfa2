// =============================================================================
// tb_ram_sp_bench.sv : random traffic on one single-port RAM
// =============================================================================
module tb_ram_sp_bench #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned CYCLES = 4000,
    localparam int unsigned AW     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned checks,
    output int unsigned errors
);

  logic             en;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  ppr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Reference array
  // ---------------------------------------------------------------------------
  logic        [WIDTH-1:0] model        [DEPTH];
  bit                      written      [DEPTH];
  bit                      expect_valid;
  logic        [WIDTH-1:0] expected;
  int unsigned             expect_addr;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Addresses come from the whole array or, in bursts, from a window of four
  // so that reads follow writes to the same word.
  int unsigned window_base;
  int unsigned burst_left;
  bit          window_mode;

  function automatic logic [AW-1:0] random_addr();
    if (burst_left == 0) begin
      burst_left  = 8 + $urandom_range(0, 56);
      window_mode = ($urandom_range(0, 1) == 1);
      window_base = $urandom_range(0, DEPTH - 4);
    end
    burst_left--;
    if (window_mode) begin
      return AW'(window_base + $urandom_range(0, 3));
    end
    return AW'($urandom_range(0, DEPTH - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and check
  // ---------------------------------------------------------------------------
  int unsigned cycle;

  initial begin
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    done         = 1'b0;
    checks       = 0;
    errors       = 0;
    expect_valid = 1'b0;
    cycle        = 0;
    burst_left   = 0;
  end

  always @(posedge clk) begin
    if (!done) begin
      // Read result of the previous cycle
      if (expect_valid) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          $error("ram_sp %0dx%0d: address %0d read %h, expected %h", DEPTH, WIDTH, expect_addr,
                 rdata, expected);
        end
      end

      // Operation sampled at this edge
      expect_valid = 1'b0;
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en && written[addr]) begin
        expect_valid = 1'b1;
        expected     = model[addr];
        expect_addr  = addr;
      end

      // Next operation
      cycle++;
      if (cycle >= CYCLES) begin
        en   <= 1'b0;
        done <= 1'b1;
      end else begin
        en    <= ($urandom_range(0, 9) < 8);
        we    <= ($urandom_range(0, 1) == 1);
        addr  <= random_addr();
        wdata <= random_word();
      end
    end
  end

endmodule
