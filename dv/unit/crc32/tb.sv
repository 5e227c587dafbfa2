// =============================================================================
// tb.sv : CRC-32 engine against zlib
// =============================================================================
module tb;
  import ppr_pkg::*;

  import "DPI-C" function int unsigned ppr_crc32_col(
    input int unsigned crc,
    input int unsigned col,
    input int          n
  );

  localparam int unsigned NUM_PACKETS = 3000;
  localparam int unsigned MIN_CHECKS = 3000;
  localparam int unsigned MAX_CYCLES = 400_000;

  typedef logic [WORD_COLS-1:0][COL_BITS-1:0] word_data_t;

  typedef struct {
    word_data_t              data;
    logic                    update;
    logic                    start;
    logic [COL_IDX_BITS-1:0] start_col;
    logic [WORD_COLS-1:0]    mask;
    logic [COL_IDX_BITS-1:0] check_col;
    logic                    check;
    logic                    expect_match;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and engine
  // ---------------------------------------------------------------------------
  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  word_data_t                    data;
  logic                          update;
  logic                          start;
  logic       [COL_IDX_BITS-1:0] start_col;
  logic       [   WORD_COLS-1:0] mask;
  logic       [COL_IDX_BITS-1:0] check_col;
  logic                          match;

  always #1.28 clk = ~clk;

  ppr_crc32 dut (
      .core_clk  (clk),
      .core_rst_n(rst_n),
      .data      (data),
      .update    (update),
      .start     (start),
      .start_col (start_col),
      .mask      (mask),
      .check_col (check_col),
      .match     (match)
  );

  // ---------------------------------------------------------------------------
  // Packet stimulus
  // ---------------------------------------------------------------------------
  beat_t       beats           [        $];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned good_checks = 0;
  int unsigned bad_checks = 0;
  int unsigned end_col_seen    [WORD_COLS];
  int unsigned start_col_seen  [WORD_COLS];

  function automatic int unsigned random_length();
    int unsigned pick = $urandom_range(99);
    if (pick < 60) return $urandom_range(17, 2);
    if (pick < 90) return $urandom_range(300, 18);
    return $urandom_range(1031, 1000);
  endfunction

  // Covered columns run from the S column through the CRC column, the T follows
  function automatic void add_packet();
    int unsigned        first = $urandom_range(WORD_COLS - 1);
    int unsigned        covered = random_length();
    int unsigned        end_pos = first + covered;
    int unsigned        words = end_pos / WORD_COLS + 1;
    int unsigned        crc = 0;
    logic        [31:0] cols                                  [];
    logic               corrupt = $urandom_range(99) < 30;

    cols = new[words * WORD_COLS];
    foreach (cols[i]) cols[i] = $urandom();
    for (int unsigned i = first; i < end_pos - 1; i++) begin
      crc = ppr_crc32_col(crc, cols[i], 4);
    end
    cols[end_pos-1] = crc;
    if (corrupt) begin
      int unsigned victim = $urandom_range(end_pos - 1, first);
      int unsigned bit_index = $urandom_range(31);
      cols[victim][bit_index] ^= 1'b1;
    end
    start_col_seen[first]++;
    end_col_seen[end_pos%WORD_COLS]++;

    for (int unsigned w = 0; w < words; w++) begin
      beat_t beat;
      for (int unsigned c = 0; c < WORD_COLS; c++) begin
        int unsigned pos = w * WORD_COLS + c;
        beat.data[c] = cols[pos];
        beat.mask[c] = pos >= first && pos < end_pos;
      end
      beat.update       = 1'b1;
      beat.start        = w == 0;
      beat.start_col    = beat.start ? COL_IDX_BITS'(first) : COL_IDX_BITS'($urandom());
      beat.check        = w == words - 1;
      beat.check_col    = COL_IDX_BITS'(end_pos % WORD_COLS);
      beat.expect_match = !corrupt;
      beats.push_back(beat);
    end
  endfunction

  function automatic void add_idle();
    beat_t beat;
    for (int unsigned c = 0; c < WORD_COLS; c++) beat.data[c] = $urandom();
    beat.update       = 1'b0;
    beat.start        = 1'b0;
    beat.start_col    = COL_IDX_BITS'($urandom());
    beat.mask         = '0;
    beat.check        = 1'b0;
    beat.check_col    = COL_IDX_BITS'($urandom());
    beat.expect_match = 1'b0;
    beats.push_back(beat);
  endfunction

  // ---------------------------------------------------------------------------
  // Drive and check
  // ---------------------------------------------------------------------------
  // Data leads its controls by one cycle, and the result follows them by one.
  initial begin
    for (int unsigned p = 0; p < NUM_PACKETS; p++) begin
      add_packet();
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(3, 1)) add_idle();
      end
    end
    repeat (2) add_idle();

    data      = '0;
    update    = 1'b0;
    start     = 1'b0;
    start_col = '0;
    mask      = '0;
    check_col = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned i = 0; i < beats.size() + 2; i++) begin
      @(negedge clk);
      if (i >= 2 && beats[i-2].check) begin
        checks++;
        if (beats[i-2].expect_match) good_checks++;
        else bad_checks++;
        if (match !== beats[i-2].expect_match) begin
          errors++;
          $error("beat %0d: match %b, expected %b", i - 2, match, beats[i-2].expect_match);
        end
      end
      data = i < beats.size() ? beats[i].data : '0;
      if (i >= 1 && i - 1 < beats.size()) begin
        update    = beats[i-1].update;
        start     = beats[i-1].start;
        start_col = beats[i-1].start_col;
        mask      = beats[i-1].mask;
        check_col = beats[i-1].check_col;
      end else begin
        update = 1'b0;
        start  = 1'b0;
        mask   = '0;
      end
    end

    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      if (start_col_seen[c] == 0 || end_col_seen[c] == 0) begin
        errors++;
        $error("column %0d never used as start or end", c);
      end
    end
    $display("crc32: %0d checks, %0d matching, %0d corrupted", checks, good_checks, bad_checks);
    if (errors == 0 && checks >= MIN_CHECKS && good_checks > 0 && bad_checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors, %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  end

endmodule
