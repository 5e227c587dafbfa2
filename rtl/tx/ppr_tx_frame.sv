// =============================================================================
// ppr_tx_frame.sv : own response framing with CRC
// =============================================================================
module ppr_tx_frame
  import ppr_pkg::*;
#(
    parameter type resp_t = resp_col_t,
    parameter type pay_t  = colword_t
) (
    input logic core_clk,
    input logic core_rst_n,

    // Response header columns
    input  logic  resp_valid,
    input  resp_t resp,
    output logic  resp_ready,

    // SCANR payload
    input  logic       pay_valid,
    input  pay_t       pay,
    output logic       pay_ready,
    input  logic [1:0] pay_complete,

    // Start control
    output logic       frame_ready,
    output logic [8:0] frame_words,
    input  logic       frame_start,

    // Response words
    output logic  frame_valid,
    output word_t frame_word,
    output logic  frame_last,
    input  logic  frame_pop
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_BITS = $clog2(WORD_COLS + 1);
  localparam int unsigned HDR_BITS = 8;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_AW = $clog2(OUT_DEPTH);
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  localparam col_t FILL_COL = '{kind: COL_P, data: COL_DATA_P};
  localparam col_t END_COL = '{kind: COL_T, data: COL_DATA_T};

  typedef logic [WORD_COLS-1:0][COL_BITS-1:0] cols_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  typedef enum logic [1:0] {
    PHASE_HEADER,
    PHASE_PAYLOAD,
    PHASE_FLUSH
  } phase_e;

  typedef struct packed {
    cols_t  cols;
    count_t count;
    logic   first;
    logic   last;
  } part_t;

  typedef struct packed {
    word_t word;
    logic  last;
  } out_t;

  // ---------------------------------------------------------------------------
  // CRC
  // ---------------------------------------------------------------------------
  // The register update is linear, so it is built as XOR masks worked out at
  // elaboration from the bit-serial form. Written as a loop, synthesis keeps
  // the serial chain and misses the clock several times over.
  typedef logic [31:0][31:0] map_reg_t;
  typedef logic [31:0][WORD_BITS-1:0] map_data_t;

  // Reflected CRC-32 over the word, byte 0 of column 0 first
  function automatic logic [31:0] crc_serial(logic [31:0] crc, logic [WORD_BITS-1:0] data);
    logic [31:0] c;
    c = crc;
    for (int unsigned i = 0; i < WORD_BITS; i++) begin
      c = (c >> 1) ^ ((c[0] ^ data[i]) ? CRC_POLY : 32'h0);
    end
    return c;
  endfunction

  // Takes back the effect of trailing zero columns on the register
  function automatic logic [31:0] crc_unshift(logic [31:0] crc, int unsigned cols);
    logic [31:0] c;
    c = crc;
    for (int unsigned i = 0; i < cols * COL_BITS; i++) begin
      c = {c[30:0] ^ (c[31] ? CRC_POLY[30:0] : 31'h0), c[31]};
    end
    return c;
  endfunction

  function automatic map_reg_t reg_map();
    map_reg_t m;
    for (int unsigned j = 0; j < 32; j++) begin
      logic [31:0] r;
      r = crc_serial(32'(1) << j, '0);
      for (int unsigned i = 0; i < 32; i++) m[i][j] = r[i];
    end
    return m;
  endfunction

  function automatic map_data_t data_map();
    map_data_t m;
    for (int unsigned j = 0; j < WORD_BITS; j++) begin
      logic [31:0] r;
      r = crc_serial('0, WORD_BITS'(1) << j);
      for (int unsigned i = 0; i < 32; i++) m[i][j] = r[i];
    end
    return m;
  endfunction

  function automatic map_reg_t unshift_map(int unsigned cols);
    map_reg_t m;
    for (int unsigned j = 0; j < 32; j++) begin
      logic [31:0] r;
      r = crc_unshift(32'(1) << j, cols);
      for (int unsigned i = 0; i < 32; i++) m[i][j] = r[i];
    end
    return m;
  endfunction

  function automatic logic [31:0] apply_reg(map_reg_t m, logic [31:0] x);
    logic [31:0] r;
    for (int unsigned i = 0; i < 32; i++) r[i] = ^(m[i] & x);
    return r;
  endfunction

  function automatic logic [31:0] apply_data(map_data_t m, logic [WORD_BITS-1:0] x);
    logic [31:0] r;
    for (int unsigned i = 0; i < 32; i++) r[i] = ^(m[i] & x);
    return r;
  endfunction

  localparam map_reg_t REG_MAP = reg_map();
  localparam map_data_t DATA_MAP = data_map();
  localparam logic [31:0] INIT_PART = apply_reg(REG_MAP, CRC_INIT);
  localparam map_reg_t UNSHIFT_1 = unshift_map(1);
  localparam map_reg_t UNSHIFT_2 = unshift_map(2);
  localparam map_reg_t UNSHIFT_3 = unshift_map(3);
  localparam map_reg_t UNSHIFT_4 = unshift_map(4);
  localparam map_reg_t UNSHIFT_5 = unshift_map(5);
  localparam map_reg_t UNSHIFT_6 = unshift_map(6);
  localparam map_reg_t UNSHIFT_7 = unshift_map(7);

  // ---------------------------------------------------------------------------
  // Stage 0: column packer
  // ---------------------------------------------------------------------------
  logic                                   alive_q;
  phase_e                                 phase_q;
  logic                                   in_header_q;
  logic                                   first_q;
  cols_t                                  acc_q;
  count_t                                 fill_q;
  logic   [   HDR_BITS-1:0]               header_cols_q;
  logic   [FRAMES_BITS-1:0]               payload_cols_q;
  logic   [FRAMES_BITS-1:0]               pay_left_q;
  logic                                   desc_valid_q;
  logic                                   pay_ok_q;
  logic   [            8:0]               words_q;

  part_t                                  s0_q;
  logic                                   s0_valid_q;
  logic                                   s1_take;
  logic                                   s0_free;

  logic                                   resp_take;
  logic                                   pay_take;
  logic                                   flush_take;
  logic   [FRAMES_BITS-1:0]               payload_cols;
  logic   [   HDR_BITS-1:0]               header_next;
  logic   [           31:0]               resp_col;
  count_t                                 beat_cols;
  logic                                   last_beat;
  logic   [2*WORD_COLS-1:0][COL_BITS-1:0] merged;
  logic   [   COUNT_BITS:0]               total;

  assign s0_free = !s0_valid_q || s1_take;

  assign header_next = in_header_q ? header_cols_q + 1'b1 : HDR_BITS'(1);

  // The first column of a response is its S column, with the SOP forced
  assign payload_cols = in_header_q ? payload_cols_q : resp.payload_cols;
  assign resp_col = in_header_q ? resp.data : {resp.data[31:8], CHAR_SOP};

  assign resp_ready = alive_q && phase_q == PHASE_HEADER && (in_header_q || !desc_valid_q) && s0_free;
  assign pay_ready = alive_q && phase_q == PHASE_PAYLOAD && s0_free;
  assign resp_take = resp_valid && resp_ready;
  assign pay_take = pay_valid && pay_ready;
  assign flush_take = phase_q == PHASE_FLUSH && s0_free;

  assign beat_cols = (pay_left_q >= FRAMES_BITS'(WORD_COLS)) ? count_t'(WORD_COLS)
                                                             : count_t'(pay_left_q);
  assign last_beat = pay_left_q == FRAMES_BITS'(beat_cols);
  assign total = (COUNT_BITS + 1)'(fill_q) + (COUNT_BITS + 1)'(beat_cols);

  // Held columns first, then the beat
  cols_t pay_cols;

  assign pay_cols = pay.data;

  always_comb begin
    for (int unsigned j = 0; j < 2 * WORD_COLS; j++) begin
      merged[j] = '0;
      if (j < 32'(fill_q)) begin
        merged[j] = acc_q[j%WORD_COLS];
      end else if (j - 32'(fill_q) < WORD_COLS) begin
        merged[j] = pay_cols[COL_IDX_BITS'(j-32'(fill_q))];
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      alive_q        <= 1'b0;
      phase_q        <= PHASE_HEADER;
      in_header_q    <= 1'b0;
      first_q        <= 1'b0;
      acc_q          <= '0;
      fill_q         <= '0;
      header_cols_q  <= '0;
      payload_cols_q <= '0;
      pay_left_q     <= '0;
      desc_valid_q   <= 1'b0;
      pay_ok_q       <= 1'b0;
      words_q        <= '0;
      s0_valid_q     <= 1'b0;
      s0_q           <= '0;
    end else begin
      alive_q <= 1'b1;
      if (s1_take) begin
        s0_valid_q <= 1'b0;
      end

      // Header columns
      if (resp_take) begin
        automatic cols_t  cols = acc_q;
        automatic count_t count = fill_q + 1'b1;
        automatic logic   emit;
        automatic logic   done = resp.last && payload_cols == '0;
        cols[fill_q[COUNT_BITS-2:0]] = resp_col;
        emit = count == count_t'(WORD_COLS) || done;
        if (!in_header_q) begin
          first_q        <= 1'b1;
          payload_cols_q <= resp.payload_cols;
          pay_ok_q       <= 1'b0;
        end
        in_header_q   <= !resp.last;
        header_cols_q <= header_next;
        acc_q         <= cols;
        fill_q        <= emit ? '0 : count;
        if (emit) begin
          s0_valid_q <= 1'b1;
          s0_q       <= '{cols: cols, count: count, first: !in_header_q || first_q, last: done};
          first_q    <= 1'b0;
        end
        if (resp.last) begin
          automatic logic [FRAMES_BITS+1:0] cols_total;
          cols_total   = (FRAMES_BITS + 2)'(header_next) + (FRAMES_BITS + 2)'(payload_cols)
                       + (FRAMES_BITS + 2)'(2);
          words_q      <= 9'((cols_total + (FRAMES_BITS + 2)'(WORD_COLS - 1)) >> COL_IDX_BITS);
          desc_valid_q <= 1'b1;
          pay_left_q   <= payload_cols;
          if (payload_cols == '0) begin
            pay_ok_q <= 1'b1;
          end else begin
            phase_q <= PHASE_PAYLOAD;
          end
        end
      end

      // Payload beats
      if (phase_q == PHASE_PAYLOAD && pay_complete != '0) begin
        pay_ok_q <= 1'b1;
      end
      if (pay_take) begin
        automatic cols_t low;
        automatic cols_t high;
        for (int unsigned j = 0; j < WORD_COLS; j++) begin
          low[j]  = merged[j];
          high[j] = merged[j+WORD_COLS];
        end
        pay_left_q <= pay_left_q - FRAMES_BITS'(beat_cols);
        if (total >= (COUNT_BITS + 1)'(WORD_COLS)) begin
          s0_valid_q <= 1'b1;
          s0_q <= '{
              cols: low,
              count: count_t'(WORD_COLS),
              first: first_q,
              last: last_beat && total == (COUNT_BITS + 1)'(WORD_COLS)
          };
          first_q <= 1'b0;
          acc_q <= high;
          fill_q <= count_t'(total - (COUNT_BITS + 1)'(WORD_COLS));
        end else begin
          s0_valid_q <= 1'b1;
          s0_q       <= '{cols: low, count: count_t'(total), first: first_q, last: 1'b1};
          first_q    <= 1'b0;
          fill_q     <= '0;
        end
        if (last_beat) begin
          pay_ok_q <= 1'b1;
          phase_q  <= (total > (COUNT_BITS + 1)'(WORD_COLS)) ? PHASE_FLUSH : PHASE_HEADER;
        end
      end

      // Columns left over after the last beat
      if (flush_take) begin
        s0_valid_q <= 1'b1;
        s0_q       <= '{cols: acc_q, count: fill_q, first: 1'b0, last: 1'b1};
        fill_q     <= '0;
        phase_q    <= PHASE_HEADER;
      end

      if (frame_start) begin
        desc_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: running CRC
  // ---------------------------------------------------------------------------
  // Columns past the end are taken as zero here and taken back in stage 2.
  //
  // The register of a last word is kept twice, the copy loading on last words
  // only, so that the running update and the take-back in stage 2 each read
  // a register of their own. One register read by both fans out to all nine
  // maps, and synthesis then shares terms between them into long chains.
  part_t        s1_q;
  logic         s1_valid_q;
  logic  [31:0] crc_q;
  logic  [31:0] crc_last_q;
  logic         s2_take;
  cols_t        crc_cols;
  logic  [31:0] crc_next;

  assign s1_take = s0_valid_q && (!s1_valid_q || s2_take);

  always_comb begin
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      crc_cols[c] = (c < 32'(s0_q.count)) ? s0_q.cols[c] : '0;
    end
    crc_next = (s0_q.first ? INIT_PART : apply_reg(REG_MAP, crc_q)) ^
        apply_data(DATA_MAP, crc_cols);
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s1_valid_q <= 1'b0;
      s1_q       <= '0;
      crc_q      <= CRC_INIT;
      crc_last_q <= CRC_INIT;
    end else begin
      if (s2_take) begin
        s1_valid_q <= 1'b0;
      end
      if (s1_take) begin
        s1_valid_q <= 1'b1;
        s1_q       <= s0_q;
        crc_q      <= crc_next;
      end
      if (s1_take && s0_q.last) begin
        crc_last_q <= crc_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: CRC and T columns, fill
  // ---------------------------------------------------------------------------
  // An end in column 7 or 8 needs one more word, taken while stage 1 waits.
  logic         extra_q;
  word_t        extra_word_q;
  logic  [31:0] crc_final;
  logic         out_push;
  out_t         out_entry;
  logic         out_space;
  word_t        body;

  always_comb begin
    unique case (s1_q.count)
      count_t'(1): crc_final = ~apply_reg(UNSHIFT_7, crc_last_q);
      count_t'(2): crc_final = ~apply_reg(UNSHIFT_6, crc_last_q);
      count_t'(3): crc_final = ~apply_reg(UNSHIFT_5, crc_last_q);
      count_t'(4): crc_final = ~apply_reg(UNSHIFT_4, crc_last_q);
      count_t'(5): crc_final = ~apply_reg(UNSHIFT_3, crc_last_q);
      count_t'(6): crc_final = ~apply_reg(UNSHIFT_2, crc_last_q);
      count_t'(7): crc_final = ~apply_reg(UNSHIFT_1, crc_last_q);
      default:     crc_final = ~crc_last_q;
    endcase
  end

  always_comb begin
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      body[c] = FILL_COL;
      if (c < 32'(s1_q.count)) begin
        body[c] = '{kind: COL_D, data: s1_q.cols[c]};
      end else if (s1_q.last && c == 32'(s1_q.count)) begin
        body[c] = '{kind: COL_D, data: crc_final};
      end else if (s1_q.last && c == 32'(s1_q.count) + 1) begin
        body[c] = END_COL;
      end
    end
    if (s1_q.first) begin
      body[0].kind = COL_S;
    end
  end

  assign s2_take  = s1_valid_q && !extra_q && out_space;
  assign out_push = (extra_q || s1_valid_q) && out_space;

  always_comb begin
    if (extra_q) begin
      out_entry = '{word: extra_word_q, last: 1'b1};
    end else begin
      out_entry = '{word: body, last: s1_q.last && s1_q.count < count_t'(WORD_COLS - 1)};
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      extra_q      <= 1'b0;
      extra_word_q <= '0;
    end else begin
      if (extra_q && out_space) begin
        extra_q <= 1'b0;
      end
      if (s2_take && s1_q.last && s1_q.count >= count_t'(WORD_COLS - 1)) begin
        extra_q <= 1'b1;
        for (int unsigned c = 0; c < WORD_COLS; c++) begin
          extra_word_q[c] <= FILL_COL;
        end
        if (s1_q.count == count_t'(WORD_COLS)) begin
          extra_word_q[0] <= '{kind: COL_D, data: crc_final};
          extra_word_q[1] <= END_COL;
        end else begin
          extra_word_q[0] <= END_COL;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  out_t [OUT_DEPTH-1:0] out_q;
  logic [   OUT_AW-1:0] out_wr_q;
  logic [   OUT_AW-1:0] out_rd_q;
  logic [     OUT_AW:0] out_count_q;
  logic [     OUT_AW:0] tails_q;
  logic                 out_pop;

  assign out_pop     = frame_pop && frame_valid;
  // Space is taken from the count alone, so the TX slot timing does not reach
  // back through the pipeline to resp_ready and pay_ready
  assign out_space   = out_count_q != (OUT_AW + 1)'(OUT_DEPTH);
  assign frame_valid = out_count_q != '0;
  assign frame_word  = out_q[out_rd_q].word;
  assign frame_last  = out_q[out_rd_q].last;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_q       <= '0;
      out_wr_q    <= '0;
      out_rd_q    <= '0;
      out_count_q <= '0;
      tails_q     <= '0;
    end else begin
      if (out_push) begin
        out_q[out_wr_q] <= out_entry;
        out_wr_q        <= out_wr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
      out_count_q <= out_count_q + (OUT_AW + 1)'(out_push) - (OUT_AW + 1)'(out_pop);
      tails_q <= tails_q + (OUT_AW + 1)'(out_push && out_entry.last)
               - (OUT_AW + 1)'(out_pop && frame_last);
    end
  end

  // ---------------------------------------------------------------------------
  // Start control
  // ---------------------------------------------------------------------------
  // A response may start once its header is in, its payload is complete in the
  // response buffer, and its first words wait here, so it never runs dry. The
  // FIFO then holds this response alone, so a tail in it is this response's.
  assign frame_ready = desc_valid_q && pay_ok_q && frame_valid
                     && (tails_q != '0 || out_count_q == (OUT_AW + 1)'(OUT_DEPTH));
  assign frame_words = words_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_resp_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   resp_valid && !resp_ready |=> resp_valid && $stable(
      resp
  ));

  a_pay_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   pay_valid && !pay_ready |=> pay_valid && $stable(
      pay
  ));

  a_pay_last_matches :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   pay_take |-> pay.last == last_beat);

  // Payload beats are dense from column 0, so only the last one is partial
  a_pay_dense :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   pay_take |-> pay.col_valid == WORD_COLS'((1 << beat_cols) - 1)
                   && pay.first == (pay_left_q == payload_cols_q));

  a_header_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   resp_take && in_header_q |-> header_cols_q < HDR_BITS'(WORD_COLS * 4));

  a_out_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   out_count_q <= (OUT_AW + 1)'(OUT_DEPTH));

  a_start_ready :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) frame_start |-> frame_ready);

  a_pop_valid :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) frame_pop |-> frame_valid);

  a_crc_last_copy :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   s1_valid_q && s1_q.last |-> crc_last_q == crc_q);

  a_stage_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   s0_valid_q |-> s0_q.count != '0 && s0_q.count <= count_t'(WORD_COLS));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
