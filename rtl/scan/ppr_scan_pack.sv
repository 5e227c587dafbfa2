// =============================================================================
// ppr_scan_pack.sv : round rebuild and SCANR payload packing
// =============================================================================
module ppr_scan_pack
  import ppr_pkg::*;
#(
    parameter type pay_t = colword_t
) (
    input logic core_clk,
    input logic core_rst_n,

    // Packed vectors, one per shift
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic [   NUM_CHANS-1:0] in_data,
    input  logic                    in_first,
    input  logic                    in_last,
    input  logic [             1:0] in_ilv,
    input  logic [ROUND_BITS_W-1:0] in_round_bits,
    input  logic [ROUND_BITS_W-1:0] in_used_bits,

    // Payload beats
    output logic wr_valid,
    output pay_t wr,
    input  logic wr_ready,

    output logic idle
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned MAX_ILV = 3;
  localparam int unsigned PLANE_W = MAX_ILV;
  localparam int unsigned CHUNKS = MAX_ROUND_BITS / WORD_BITS;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned FILL_W = $clog2(WORD_BITS);
  localparam int unsigned WIDTH_W = FILL_W + 1;
  localparam int unsigned COL_SHIFT = $clog2(COL_BITS);

  // Each round keeps its last chunk and width, and the chunk and bit where
  // its used bits end, so the drain side needs no arithmetic.
  typedef struct packed {
    logic                           first;
    logic                           last;
    logic [CHUNK_W-1:0]             last_chunk;
    logic [WIDTH_W-1:0]             last_width;
    logic [ROUND_BITS_W-FILL_W-1:0] used_chunk;
    logic [FILL_W-1:0]              used_rest;
  } round_meta_t;

  // ---------------------------------------------------------------------------
  // Plane writes
  // ---------------------------------------------------------------------------
  // The vector of plane t lands on bit t of every slot. Plane 0 also clears
  // the other bits of each slot, so that the missing planes of a short last
  // round read as zero. Bits from used_bits up are never relied on here and
  // are masked on the way out.
  logic        [       BUFFERS-1:0][MAX_ROUND_BITS-1:0] round_q;
  round_meta_t                                          meta_q        [BUFFERS];
  logic        [       BUFFERS-1:0]                     full_q;
  logic                                                 fill_sel_q;
  logic                                                 drain_sel_q;
  logic        [       PLANE_W-1:0]                     plane_q;
  logic                                                 round_first_q;
  logic                                                 take;
  logic                                                 round_end;
  logic        [MAX_ROUND_BITS-1:0]                     plane_en;
  logic        [MAX_ROUND_BITS-1:0]                     plane_bit;

  assign in_ready  = !full_q[fill_sel_q];
  assign take      = in_valid && in_ready;
  assign round_end = in_last || plane_q == PLANE_W'((1 << in_ilv) - 1);

  for (genvar pos = 0; pos < MAX_ROUND_BITS; pos++) begin : g_plane
    logic [MAX_ILV:0] in_range;
    logic [MAX_ILV:0] hit;
    logic [MAX_ILV:0] source;

    for (genvar ilv = 0; ilv <= MAX_ILV; ilv++) begin : g_ilv
      if (pos < (NUM_CHANS << ilv)) begin : g_slot
        assign in_range[ilv] = 1'b1;
        assign hit[ilv]      = plane_q == PLANE_W'(pos % (1 << ilv));
        assign source[ilv]   = in_data[pos>>ilv];
      end else begin : g_pad
        assign in_range[ilv] = 1'b0;
        assign hit[ilv]      = 1'b0;
        assign source[ilv]   = 1'b0;
      end
    end

    assign plane_en[pos]  = in_range[in_ilv] && (plane_q == '0 || hit[in_ilv]);
    assign plane_bit[pos] = hit[in_ilv] && source[in_ilv];
  end

  always_ff @(posedge core_clk) begin
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      if (take && fill_sel_q == 1'(buffer)) begin
        for (int unsigned pos = 0; pos < MAX_ROUND_BITS; pos++) begin
          if (plane_en[pos]) begin
            round_q[buffer][pos] <= plane_bit[pos];
          end
        end
      end
    end
  end

  logic [ROUND_BITS_W-1:0] round_last_bit;

  assign round_last_bit = in_round_bits - 1'b1;

  always_ff @(posedge core_clk) begin
    if (take && plane_q == '0) begin
      round_first_q <= in_first;
    end
    if (take && round_end) begin
      meta_q[fill_sel_q] <= '{
          first: (plane_q == '0) ? in_first : round_first_q,
          last: in_last,
          last_chunk: CHUNK_W'(round_last_bit >> FILL_W),
          last_width: WIDTH_W'(round_last_bit[FILL_W-1:0]) + 1'b1,
          used_chunk: in_used_bits[ROUND_BITS_W-1:FILL_W],
          used_rest: in_used_bits[FILL_W-1:0]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk select
  // ---------------------------------------------------------------------------
  // A round leaves as chunks of up to one word, one chunk per cycle, with the
  // bits from used_bits up forced to zero. The chunk is picked in each buffer
  // before the buffer is, so the buffer select drives one word of muxes.
  logic                                       chunk_take;
  logic        [  CHUNK_W-1:0]                chunk_q;
  logic        [  CHUNK_W-1:0]                last_chunk;
  round_meta_t                                drain_meta;
  logic        [  BUFFERS-1:0][WORD_BITS-1:0] buffer_chunk;
  logic        [WORD_BITS-1:0]                chunk_mask;
  logic                                       piece_valid_q;
  logic        [WORD_BITS-1:0]                piece_data_q;
  logic        [  WIDTH_W-1:0]                piece_width_q;
  logic                                       piece_first_q;
  logic                                       piece_last_q;
  logic                                       merge_take;

  assign drain_meta = meta_q[drain_sel_q];
  assign last_chunk = drain_meta.last_chunk;
  assign chunk_take = full_q[drain_sel_q] && (!piece_valid_q || merge_take);

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_chunk
    assign buffer_chunk[buffer] = round_q[buffer][chunk_q*WORD_BITS+:WORD_BITS];
  end

  always_comb begin
    for (int unsigned pos = 0; pos < WORD_BITS; pos++) begin
      chunk_mask[pos] = (ROUND_BITS_W - FILL_W)'(chunk_q) < drain_meta.used_chunk
          || ((ROUND_BITS_W - FILL_W)'(chunk_q) == drain_meta.used_chunk
          && FILL_W'(pos) < drain_meta.used_rest);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      piece_valid_q <= 1'b0;
    end else if (chunk_take) begin
      piece_valid_q <= 1'b1;
    end else if (merge_take) begin
      piece_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (chunk_take) begin
      piece_data_q  <= buffer_chunk[drain_sel_q] & chunk_mask;
      piece_width_q <= (chunk_q == last_chunk) ? drain_meta.last_width : WIDTH_W'(WORD_BITS);
      piece_first_q <= drain_meta.first && chunk_q == '0;
      piece_last_q  <= drain_meta.last && chunk_q == last_chunk;
    end
  end

  // ---------------------------------------------------------------------------
  // Round buffer state
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      full_q      <= '0;
      fill_sel_q  <= 1'b0;
      drain_sel_q <= 1'b0;
      plane_q     <= '0;
      chunk_q     <= '0;
    end else begin
      if (take) begin
        if (round_end) begin
          fill_sel_q <= !fill_sel_q;
          plane_q    <= '0;
        end else begin
          plane_q <= plane_q + 1'b1;
        end
      end

      if (chunk_take) begin
        if (chunk_q == last_chunk) begin
          drain_sel_q <= !drain_sel_q;
          chunk_q     <= '0;
        end else begin
          chunk_q <= chunk_q + 1'b1;
        end
      end

      for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
        if (take && round_end && fill_sel_q == 1'(buffer)) begin
          full_q[buffer] <= 1'b1;
        end else if (chunk_take && chunk_q == last_chunk && drain_sel_q == 1'(buffer)) begin
          full_q[buffer] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge into beats
  // ---------------------------------------------------------------------------
  // The accumulator holds fill_q bits, zero above. A chunk is placed above
  // them and a beat leaves whenever a word is full or the payload ends. A
  // payload that ends with more than a word in hand takes one more cycle.
  logic [  WORD_BITS-1:0] acc_q;
  logic [     FILL_W-1:0] fill_q;
  logic                   flush_q;
  logic                   beat_first_q;
  logic [2*WORD_BITS-1:0] merged;
  logic [      WIDTH_W:0] total;
  logic                   word_full;
  logic                   emit;
  logic                   out_free;
  logic                   first_now;
  logic                   flush_emit;

  assign merged     = {{WORD_BITS{1'b0}}, acc_q} | ({{WORD_BITS{1'b0}}, piece_data_q} << fill_q);
  assign total      = (WIDTH_W + 1)'(fill_q) + (WIDTH_W + 1)'(piece_width_q);
  assign word_full  = total >= (WIDTH_W + 1)'(WORD_BITS);
  assign emit       = word_full || piece_last_q;
  assign out_free   = !wr_valid || wr_ready;
  assign merge_take = piece_valid_q && !flush_q && (!emit || out_free);
  assign flush_emit = flush_q && out_free;
  assign first_now  = beat_first_q || piece_first_q;

  function automatic logic [WORD_COLS-1:0] cols_of(logic [WIDTH_W:0] bits);
    logic [WIDTH_W:0] cols;
    cols = (bits + (WIDTH_W + 1)'(COL_BITS - 1)) >> COL_SHIFT;
    return ~({WORD_COLS{1'b1}} << cols);
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      acc_q        <= '0;
      fill_q       <= '0;
      flush_q      <= 1'b0;
      beat_first_q <= 1'b0;
    end else if (flush_emit) begin
      acc_q   <= '0;
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else if (merge_take) begin
      if (!emit) begin
        acc_q        <= merged[WORD_BITS-1:0];
        fill_q       <= FILL_W'(total);
        beat_first_q <= first_now;
      end else if (word_full) begin
        acc_q        <= merged[2*WORD_BITS-1:WORD_BITS];
        fill_q       <= FILL_W'(total - (WIDTH_W + 1)'(WORD_BITS));
        flush_q      <= piece_last_q && total != (WIDTH_W + 1)'(WORD_BITS);
        beat_first_q <= 1'b0;
      end else begin
        acc_q        <= '0;
        fill_q       <= '0;
        beat_first_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  logic beat_load;

  assign beat_load = flush_emit || (merge_take && emit);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_valid <= 1'b0;
    end else if (beat_load) begin
      wr_valid <= 1'b1;
    end else if (wr_ready) begin
      wr_valid <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (flush_emit) begin
      wr.first     <= 1'b0;
      wr.last      <= 1'b1;
      wr.col_valid <= cols_of((WIDTH_W + 1)'(fill_q));
      wr.data      <= acc_q;
    end else if (beat_load) begin
      wr.first     <= first_now;
      wr.last      <= piece_last_q && (!word_full || total == (WIDTH_W + 1)'(WORD_BITS));
      wr.col_valid <= word_full ? '1 : cols_of(total);
      wr.data      <= merged[WORD_BITS-1:0];
    end
  end

  assign idle = full_q == '0 && plane_q == '0 && !piece_valid_q && fill_q == '0 && !flush_q && !wr_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {full_q, fill_sel_q, drain_sel_q, plane_q, chunk_q, piece_valid_q, wr_valid}
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   take && in_first |-> plane_q == '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   merge_take && piece_first_q |-> fill_q == '0 && !beat_first_q);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   take |-> in_used_bits <= in_round_bits && in_round_bits <= ROUND_BITS_W'(MAX_ROUND_BITS)
                            && in_round_bits != '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   piece_valid_q |-> piece_width_q != '0 && piece_width_q <= WIDTH_W'(WORD_BITS));
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   wr_valid && !wr_ready |=> wr_valid && $stable(
      wr
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   wr_valid && !wr.last |-> wr.col_valid == '1);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
