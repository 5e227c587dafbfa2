// =============================================================================
// ppr_scan_extract.sv : payload window and round extractor
// =============================================================================
module ppr_scan_extract
  import ppr_pkg::*;
#(
    localparam int unsigned ROUND_COUNT_W = $clog2(MAX_PAYLOAD_FRAMES * COL_BITS) + 1,
    localparam int unsigned CHUNKS        = MAX_ROUND_BITS / WORD_BITS,
    localparam int unsigned CHUNK_IDX_W   = $clog2(CHUNKS),
    localparam int unsigned CHUNK_BITS_W  = $clog2(WORD_BITS) + 1,
    localparam int unsigned PLANE_W       = 4,
    localparam int unsigned JOIN_OFFSET_W = $clog2(WORD_BITS / 3 + 1),
    localparam int unsigned ROOM_W        = $clog2(WORD_BITS)
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic [1:0] ilv,

    // SCAN in extraction
    input  logic                     scan_valid,
    input  logic                     scan_shift,
    input  logic [ROUND_COUNT_W-1:0] scan_last_round,
    input  logic [  CHUNK_IDX_W-1:0] scan_last_chunk,
    input  logic [ CHUNK_BITS_W-1:0] scan_last_bits,
    input  logic [       ROOM_W-1:0] scan_last_room,
    input  logic [      PLANE_W-1:0] scan_last_planes,
    input  logic                     scan_all,
    input  logic [  GROUP_CHANS-1:0] scan_mask,
    input  logic                     scan_split,
    input  logic                     scan_joined,
    input  logic [JOIN_OFFSET_W-1:0] scan_offset,
    output logic                     scan_done,

    // Payload columns
    input  logic     payload_valid,
    input  colword_t payload,
    output logic     payload_ready,

    // Completed rounds
    output logic                      round_valid,
    input  logic                      round_ready,
    output logic [MAX_ROUND_BITS-1:0] round_data,
    output logic [       PLANE_W-1:0] round_planes,
    output logic                      round_last,
    output logic                      round_all,
    output logic [   GROUP_CHANS-1:0] round_mask,
    output logic                      round_split,
    output logic [               1:0] round_sub,
    output logic                      round_joined,
    output logic [ JOIN_OFFSET_W-1:0] round_offset,

    output logic idle
);

  localparam int unsigned PTR_W = $clog2(WORD_BITS);
  localparam int unsigned SPAN_W = PTR_W + 1;

  // Sub-rounds of a round in expected-and-mask compare
  localparam logic [1:0] SUB_STIMULUS = 2'd0;
  localparam logic [1:0] SUB_MASK = 2'd2;

  function automatic logic [PTR_W-1:0] col_start(logic [COL_IDX_BITS-1:0] col);
    return PTR_W'(col) << $clog2(COL_BITS);
  endfunction

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic [COL_IDX_BITS-1:0] lo;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // Two payload words, the head holding the next unread bit at ptr_q. A
  // chunk never reaches past the second word, and the last chunk of a SCAN
  // ends in its last beat, so a SCAN end frees one or both words at once.
  beat_t                 head_q;
  beat_t                 next_q;
  beat_t                 incoming;
  logic  [WORD_BITS-1:0] head_data_q;
  logic  [WORD_BITS-1:0] next_data_q;
  logic  [    PTR_W-1:0] ptr_q;
  logic                  push;
  logic                  pop_one;
  logic                  pop_two;

  always_comb begin
    incoming.valid = 1'b1;
    incoming.first = payload.first;
    incoming.last  = payload.last;
    incoming.lo    = '0;
    for (int col = WORD_COLS - 1; col >= 0; col--) begin
      if (payload.col_valid[col]) begin
        incoming.lo = COL_IDX_BITS'(col);
      end
    end
  end

  assign payload_ready = !next_q.valid || pop_one || pop_two;
  assign push          = payload_valid && payload_ready;

  // ---------------------------------------------------------------------------
  // Chunk step
  // ---------------------------------------------------------------------------
  logic [  CHUNK_IDX_W-1:0] chunk_q;
  logic [ROUND_COUNT_W-1:0] round_q;
  logic [              1:0] sub_q;
  logic                     full_q;
  logic                     last_chunk;
  logic                     last_round;
  logic                     last_sub;
  logic                     final_chunk;
  logic [ CHUNK_BITS_W-1:0] need;
  logic [       SPAN_W-1:0] span;
  logic                     fits_head;
  logic                     ends_head;
  logic                     bits_ready;
  logic                     room;
  logic                     extract;
  logic                     skip;
  logic [    WORD_BITS-1:0] chunk;

  assign last_chunk  = chunk_q == scan_last_chunk;
  assign last_round  = round_q == scan_last_round;
  assign last_sub    = !scan_split || sub_q == SUB_MASK;
  assign final_chunk = last_chunk && last_round && last_sub;
  assign need        = last_chunk ? scan_last_bits : CHUNK_BITS_W'(WORD_BITS);
  assign span        = SPAN_W'(ptr_q) + SPAN_W'(need);

  // The chunk ends inside the head word, or reaches its end. The room left
  // by the last chunk of a round comes with the SCAN, so neither test waits
  // for the add.
  assign fits_head   = last_chunk ? ptr_q <= scan_last_room : ptr_q == '0;
  assign ends_head   = !last_chunk || ptr_q >= scan_last_room;
  assign bits_ready  = head_q.valid && (head_q.last || fits_head || next_q.valid);
  assign room        = !full_q || round_ready;
  assign extract     = scan_valid && scan_shift && bits_ready && room;
  assign skip        = scan_valid && !scan_shift;
  assign scan_done   = skip || (extract && final_chunk);
  assign pop_two     = extract && final_chunk && !head_q.last;
  assign pop_one     = extract && (final_chunk ? head_q.last : ends_head);

  assign chunk       = WORD_BITS'({next_data_q, head_data_q} >> ptr_q);

  // ---------------------------------------------------------------------------
  // Window update
  // ---------------------------------------------------------------------------
  beat_t                 head_d;
  beat_t                 next_d;
  logic  [WORD_BITS-1:0] head_data_d;
  logic  [WORD_BITS-1:0] next_data_d;
  logic                  head_moves;
  logic  [    PTR_W-1:0] carry;

  always_comb begin
    head_d      = head_q;
    next_d      = next_q;
    head_data_d = head_data_q;
    next_data_d = next_data_q;
    if (pop_two) begin
      head_d       = incoming;
      head_d.valid = push;
      head_data_d  = payload.data;
      next_d.valid = 1'b0;
    end else if (pop_one) begin
      if (next_q.valid) begin
        head_d       = next_q;
        head_data_d  = next_data_q;
        next_d       = incoming;
        next_d.valid = push;
        next_data_d  = payload.data;
      end else begin
        head_d       = incoming;
        head_d.valid = push;
        head_data_d  = payload.data;
      end
    end else if (push) begin
      if (!head_q.valid) begin
        head_d      = incoming;
        head_data_d = payload.data;
      end else begin
        next_d      = incoming;
        next_data_d = payload.data;
      end
    end
  end

  // The head word changes on a pop or when a beat lands in an empty window.
  // A continuation starts where the chunk left off, a SCAN's first beat at
  // its first valid column.
  assign head_moves = pop_one || pop_two || (!head_q.valid && push);
  assign carry      = extract && !final_chunk ? PTR_W'(span - SPAN_W'(WORD_BITS)) : '0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      head_q <= '0;
      next_q <= '0;
      ptr_q  <= '0;
    end else begin
      head_q <= head_d;
      next_q <= next_d;
      if (head_moves) begin
        ptr_q <= carry | (head_d.first ? col_start(head_d.lo) : '0);
      end else if (extract) begin
        ptr_q <= span[PTR_W-1:0];
      end
    end
  end

  always_ff @(posedge core_clk) begin
    head_data_q <= head_data_d;
    next_data_q <= next_data_d;
  end

  // ---------------------------------------------------------------------------
  // Fill buffer
  // ---------------------------------------------------------------------------
  logic [       CHUNKS-1:0][WORD_BITS-1:0] fill_q;
  logic [      PLANE_W-1:0]                planes_q;
  logic                                    last_q;
  logic                                    all_q;
  logic [  GROUP_CHANS-1:0]                mask_q;
  logic                                    split_q;
  logic [              1:0]                round_sub_q;
  logic                                    joined_q;
  logic [JOIN_OFFSET_W-1:0]                offset_q;

  always_ff @(posedge core_clk) begin
    if (extract) begin
      fill_q[chunk_q] <= chunk;
    end
    if (extract && last_chunk) begin
      planes_q    <= last_round ? scan_last_planes : PLANE_W'(1 << ilv);
      last_q      <= last_round;
      all_q       <= scan_all;
      mask_q      <= scan_mask;
      split_q     <= scan_split || scan_joined;
      round_sub_q <= scan_split ? sub_q : SUB_STIMULUS;
      joined_q    <= scan_joined;
      offset_q    <= scan_offset;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      full_q  <= 1'b0;
      chunk_q <= '0;
      round_q <= '0;
      sub_q   <= SUB_STIMULUS;
    end else begin
      if (extract && last_chunk) begin
        full_q <= 1'b1;
      end else if (round_ready) begin
        full_q <= 1'b0;
      end
      if (extract) begin
        chunk_q <= last_chunk ? '0 : chunk_q + 1'b1;
      end
      if (extract && last_chunk && last_sub) begin
        round_q <= last_round ? '0 : round_q + 1'b1;
      end
      if (extract && last_chunk) begin
        sub_q <= last_sub ? SUB_STIMULUS : sub_q + 1'b1;
      end
    end
  end

  assign round_valid = full_q;
  assign round_data = fill_q;
  assign round_planes = planes_q;
  assign round_last = last_q;
  assign round_all = all_q;
  assign round_mask = mask_q;
  assign round_split = split_q;
  assign round_sub = round_sub_q;
  assign round_joined = joined_q;
  assign round_offset = offset_q;

  assign idle = !head_q.valid && !full_q && chunk_q == '0 && round_q == '0 && sub_q == SUB_STIMULUS;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic                          in_scan_q;
  logic                          payload_waits_q;
  colword_t                      payload_before_q;
  logic                          round_waits_q;
  logic     [MAX_ROUND_BITS-1:0] round_before_q;
  logic     [     WORD_COLS-1:0] run_starts;
  logic                          one_run;
  logic                          columns_ok;
  logic     [         PTR_W-1:0] head_start;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_scan_q       <= 1'b0;
      payload_waits_q <= 1'b0;
      round_waits_q   <= 1'b0;
    end else begin
      if (extract) begin
        in_scan_q <= !final_chunk;
      end
      payload_waits_q <= payload_valid && !payload_ready;
      round_waits_q   <= round_valid && !round_ready;
    end
  end

  always_ff @(posedge core_clk) begin
    payload_before_q <= payload;
    round_before_q   <= round_data;
  end

  // Columns of a beat are contiguous, and only a SCAN's first beat may start
  // after column 0 or its last end before column 7.
  assign run_starts = payload.col_valid & ~(payload.col_valid << 1);
  assign one_run = $onehot0(run_starts);
  assign columns_ok = payload.col_valid != '0 && one_run && (payload.first || payload.col_valid[0])
      && (payload.last || payload.col_valid[WORD_COLS-1]);
  assign head_start = col_start(head_q.lo);

  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_payload_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      payload_waits_q |-> payload_valid && payload === payload_before_q);

  a_round_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      round_waits_q |-> round_valid && round_data === round_before_q);

  a_beat_columns :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) payload_valid |-> columns_ok);

  // A SCAN starts on its own first beat and takes no bit of the next one.
  a_scan_starts_on_first_beat :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      extract && !in_scan_q |-> head_q.first && ptr_q == head_start);

  a_scan_ends_on_last_beat :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      extract && final_chunk |-> head_q.last || (next_q.valid && next_q.last));

  a_room_matches :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      scan_valid && scan_shift |-> fits_head == (span <= SPAN_W'(WORD_BITS))
          && ends_head == (span >= SPAN_W'(WORD_BITS)));

  a_no_early_last :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      extract && !final_chunk && head_q.last |-> span < SPAN_W'(WORD_BITS));

  a_second_word_there :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      extract && span > SPAN_W'(WORD_BITS) |-> next_q.valid && !next_q.first);

  a_window_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) next_q.valid |-> head_q.valid);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
