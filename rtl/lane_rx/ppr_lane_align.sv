// =============================================================================
// ppr_lane_align.sv : bit slip and 66-bit block lock
// =============================================================================
module ppr_lane_align
  import ppr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [BLOCK_BITS-1:0] data,
    output logic [BLOCK_BITS-1:0] block,
    output logic                  locked
);

  localparam int unsigned LOCK_HEADERS = 64;
  localparam int unsigned LOSS_HEADERS = 16;
  localparam int unsigned LOSS_WINDOW = 64;
  localparam int unsigned OFFSET_BITS = $clog2(BLOCK_BITS);
  localparam int unsigned GOOD_BITS = $clog2(LOCK_HEADERS);
  localparam int unsigned BAD_BITS = $clog2(LOSS_HEADERS + 1);

  typedef logic [OFFSET_BITS-1:0] offset_t;
  typedef logic [BAD_BITS-1:0] bad_count_t;

  // ---------------------------------------------------------------------------
  // Candidate window
  // ---------------------------------------------------------------------------
  // The block is picked out in four slices, each in a coarse and a fine step
  // under one-hot selects that load with offset_q. Every slice splits the
  // offset by its own modulus, so its selects are distinct registers that
  // synthesis keeps apart, and no select drives more than a slice.
  localparam int unsigned SLICES = 4;

  logic    [  BLOCK_BITS-1:0] prev_q;
  logic    [2*BLOCK_BITS-1:0] pair;
  logic    [  BLOCK_BITS-1:0] block_next;
  logic    [  BLOCK_BITS-1:0] block_q;
  offset_t                    offset_q;
  logic                       slip;
  logic                       wrap;

  assign pair = {data, prev_q};
  assign wrap = offset_q == offset_t'(BLOCK_BITS - 1);

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam int unsigned BASE = (s * BLOCK_BITS) / SLICES;
    localparam int unsigned SIZE = ((s + 1) * BLOCK_BITS) / SLICES - BASE;
    localparam int unsigned FINE = (s == 0) ? 6 : (s == 1) ? 11 : (s == 2) ? 8 : 9;
    localparam int unsigned COARSE = (BLOCK_BITS + FINE - 1) / FINE;
    localparam int unsigned SPAN = SIZE + FINE - 1;

    logic [  FINE-1:0] fine_q;
    logic [COARSE-1:0] coarse_q;
    logic [  SPAN-1:0] stage;

    // Selects of offset_q mod FINE and offset_q / FINE
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fine_q   <= FINE'(1);
        coarse_q <= COARSE'(1);
      end else if (slip) begin
        if (wrap) begin
          fine_q   <= FINE'(1);
          coarse_q <= COARSE'(1);
        end else begin
          fine_q <= {fine_q[FINE-2:0], fine_q[FINE-1]};
          if (fine_q[FINE-1]) begin
            coarse_q <= {coarse_q[COARSE-2:0], coarse_q[COARSE-1]};
          end
        end
      end
    end

    // Coarse step by multiples of FINE
    for (genvar j = 0; j < SPAN; j++) begin : g_stage
      logic [COARSE-1:0] term;
      for (genvar c = 0; c < COARSE; c++) begin : g_term
        if (BASE + j + FINE * c < 2 * BLOCK_BITS) begin : g_read
          assign term[c] = coarse_q[c] & pair[BASE+j+FINE*c];
        end else begin : g_none
          assign term[c] = 1'b0;
        end
      end
      assign stage[j] = |term;
    end

    // Fine step
    for (genvar i = 0; i < SIZE; i++) begin : g_bit
      assign block_next[BASE+i] = |(fine_q & stage[i+:FINE]);
    end
  end

  always_ff @(posedge clk) begin
    prev_q  <= data;
    block_q <= block_next;
  end

  assign block = block_q;

  // ---------------------------------------------------------------------------
  // Header count and slip
  // ---------------------------------------------------------------------------
  // The window after a slip was selected at the old offset, so it is skipped.
  // The first window after reset is skipped as well.
  logic                         header_ok;
  logic                         skip_q;
  logic                         locked_q;
  logic       [  GOOD_BITS-1:0] good_count_q;
  logic       [LOSS_WINDOW-1:0] bad_history_q;
  bad_count_t                   bad_count_q;
  bad_count_t                   bad_count_next;
  logic                         tested;
  logic                         lock_gained;

  assign header_ok = block_q[0] ^ block_q[1];
  assign tested = ~skip_q;
  assign bad_count_next = bad_count_q + bad_count_t'(!header_ok)
                        - bad_count_t'(bad_history_q[LOSS_WINDOW-1]);
  // A bad header brings the count to the loss level only from one below it,
  // with no bad header leaving the window. Reading the registers rather than
  // the sum keeps slip short ahead of the selects that it loads.
  assign slip = tested & ~header_ok & (~locked_q | (bad_count_q == bad_count_t'(LOSS_HEADERS - 1)
                                                  & ~bad_history_q[LOSS_WINDOW-1]));
  assign lock_gained = tested & header_ok & ~locked_q
                     & (good_count_q == GOOD_BITS'(LOCK_HEADERS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q      <= '0;
      skip_q        <= 1'b1;
      locked_q      <= 1'b0;
      good_count_q  <= '0;
      bad_history_q <= '0;
      bad_count_q   <= '0;
    end else begin
      skip_q <= slip;

      // Alignment search
      if (slip) begin
        offset_q <= wrap ? '0 : offset_q + 1'b1;
      end

      // Good headers toward lock
      if (slip || lock_gained) begin
        good_count_q <= '0;
      end else if (tested && !locked_q) begin
        good_count_q <= good_count_q + 1'b1;
      end

      // Bad headers in the last window of blocks
      if (!locked_q || slip) begin
        bad_history_q <= '0;
        bad_count_q   <= '0;
      end else begin
        bad_history_q <= {bad_history_q[LOSS_WINDOW-2:0], ~header_ok};
        bad_count_q   <= bad_count_next;
      end

      if (lock_gained) begin
        locked_q <= 1'b1;
      end else if (slip) begin
        locked_q <= 1'b0;
      end
    end
  end

  assign locked = locked_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read resets as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n) offset_q < offset_t'(BLOCK_BITS));

  a_lock_below_loss :
  assert property (@(posedge clk) disable iff (!rst_n) locked_q |-> bad_count_q < bad_count_t'(LOSS_HEADERS));

  a_bad_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) bad_count_q == bad_count_t'($countones(
      bad_history_q
  )));

  a_unlocked_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !locked_q |-> bad_count_q == '0);

  a_locked_no_count :
  assert property (@(posedge clk) disable iff (!rst_n) locked_q |-> good_count_q == '0);

  a_locked_no_skip :
  assert property (@(posedge clk) disable iff (!rst_n) locked_q |-> !skip_q);

  a_slip_at_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      slip == (tested & ~header_ok & (~locked_q | (bad_count_next == bad_count_t'(LOSS_HEADERS)))));

  a_block_at_offset :
  assert property (@(posedge clk) disable iff (!rst_n) block_next == BLOCK_BITS'(pair >> offset_q));

  for (genvar s = 0; s < SLICES; s++) begin : g_slice_check
    localparam int unsigned FINE = (s == 0) ? 6 : (s == 1) ? 11 : (s == 2) ? 8 : 9;
    localparam int unsigned COARSE = (BLOCK_BITS + FINE - 1) / FINE;

    a_selects_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_slice[s].fine_q == FINE'(1) << (int'(offset_q) % FINE)
        && g_slice[s].coarse_q == COARSE'(1) << (int'(offset_q) / FINE));
  end

  a_locked_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(locked_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
