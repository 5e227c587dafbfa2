// =============================================================================
// ppr_deskew_fifo.sv : lane FIFO showing its two oldest entries
// =============================================================================
module ppr_deskew_fifo #(
    parameter  type         T     = logic,
    parameter  int unsigned DEPTH = 96,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic core_clk,
    input logic core_rst_n,

    // Write side
    input  logic flush,
    input  logic wr_valid,
    input  T     wr_data,
    output logic overflow,

    // Oldest entries
    output logic       head_valid,
    output T           head,
    output logic       next_valid,
    output T           next,
    input  logic [1:0] pop
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  // Entries alternate between two RAM banks, so two can be read in a cycle.
  // Five entries in flops in front of them keep two visible through single
  // pops at full rate and through a double pop. A write lands there directly
  // once the RAM is empty, behind the entries still landing, and a write in
  // the cycle that reads the last RAM entries waits one cycle in a holding
  // register. Otherwise a lane whose backlog shrank would keep every new
  // entry on the slower path through the RAM.
  localparam int unsigned QUEUE = 5;
  localparam int unsigned LIST = QUEUE + 2;
  localparam int unsigned QUEUE_BITS = $clog2(QUEUE + 1);
  localparam int unsigned BANK_DEPTH = (DEPTH + 1) / 2;
  localparam int unsigned BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned SLOTS = 2 * BANK_DEPTH;
  localparam int unsigned PW = $clog2(SLOTS);
  localparam int unsigned WIDTH = $bits(T);

  typedef logic [QUEUE_BITS-1:0] queue_count_t;
  typedef logic [AW:0] ram_count_t;
  typedef logic [PW-1:0] ptr_t;

  // ---------------------------------------------------------------------------
  // Read and write decisions
  // ---------------------------------------------------------------------------
  T                         queue_q           [QUEUE];
  T                         queue_d           [QUEUE];
  T                         list              [ LIST];
  queue_count_t             queue_count_q;
  queue_count_t             queue_base;
  queue_count_t             queue_fill;
  queue_count_t             space_q;
  queue_count_t             space_left;
  queue_count_t [      3:0] space_popped;
  logic         [      2:0] head_left;
  logic         [      2:0] next_left;
  logic                     head_valid_q;
  logic                     next_valid_q;
  ptr_t                     wr_ptr_q;
  ptr_t                     rd_ptr_q;
  ptr_t                     rd_ptr_second;
  ram_count_t               ram_count_q;
  ram_count_t               ram_count_read;
  ram_count_t               ram_count_written;
  logic                     ram_empty;
  logic                     ram_one;
  logic                     ram_two;
  logic                     ram_many;
  logic                     ram_full;
  logic         [      1:0] inflight_q;
  logic                     land_bank_q;
  logic         [      1:0] reads;
  logic                     bypass;
  logic                     hold;
  logic                     held_q;
  T                         held_data_q;
  logic                     ram_write;
  logic         [      2:0] appends;
  T                         append_data       [    4];
  logic         [WIDTH-1:0] bank_rd_data      [    2];

  function automatic ptr_t advance(ptr_t ptr);
    return (ptr == PW'(SLOTS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign rd_ptr_second = advance(rd_ptr_q);

  // The room left in the queue after the entries landing and held has a
  // register of its own, so every decision below starts at a flop or at a
  // compare of the RAM count with a constant.
  assign ram_empty = ram_count_q == '0;
  assign ram_one = ram_count_q == ram_count_t'(1);
  assign ram_two = ram_count_q == ram_count_t'(2);
  assign ram_many = !ram_empty && !ram_one;
  assign ram_full = ram_count_q == ram_count_t'(DEPTH);

  always_comb begin
    reads = 2'd0;
    if (ram_many && space_q >= queue_count_t'(2)) begin
      reads = 2'd2;
    end else if (!ram_empty && space_q != '0) begin
      reads = 2'd1;
    end
  end

  assign queue_base = queue_count_q - queue_count_t'(pop);
  // Room is taken before this cycle's pop, so the pop does not reach the RAM
  // write enable
  assign bypass = wr_valid && ram_empty && space_q != '0;
  assign hold = wr_valid && (ram_one && reads == 2'd1 || ram_two && reads == 2'd2)
                && 32'(space_q) > 32'(reads);
  assign ram_write = wr_valid && !bypass && !hold && !ram_full && !flush;
  assign appends = 3'(inflight_q) + 3'(held_q) + 3'(bypass);
  assign queue_fill = queue_count_q + queue_count_t'(appends);

  // Room next cycle for each pop, so that the late pop only selects
  assign space_left = space_q - queue_count_t'(bypass) - queue_count_t'(reads)
                    - queue_count_t'(hold);
  for (genvar popped = 0; popped < 4; popped++) begin : g_space
    assign space_popped[popped] = space_left + queue_count_t'(popped);
  end

  // Visible entries for each pop. The flags are registered because every
  // set decision of the reader starts from them.
  for (genvar popped = 0; popped < 3; popped++) begin : g_left
    assign head_left[popped] = 32'(queue_fill) > popped;
    assign next_left[popped] = 32'(queue_fill) > popped + 1;
  end

  // Landing entries first, then the held write, then this cycle's write
  always_comb begin
    append_data[0] = T'(bank_rd_data[land_bank_q]);
    append_data[1] = T'(bank_rd_data[!land_bank_q]);
    append_data[2] = held_data_q;
    append_data[3] = wr_data;
    unique case ({
      inflight_q, held_q
    })
      3'b00_1: begin
        append_data[0] = held_data_q;
        append_data[1] = wr_data;
      end
      3'b00_0: append_data[0] = wr_data;
      3'b01_1: begin
        append_data[1] = held_data_q;
        append_data[2] = wr_data;
      end
      3'b01_0: append_data[1] = wr_data;
      3'b10_0: append_data[2] = wr_data;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // The queued entries and this cycle's arrivals form one list, and the pop
  // only chooses where the new queue starts in it. The pop comes late from
  // the set reads, so it selects last. List positions past the arrivals are
  // never counted and take any entry.
  always_comb begin
    for (int unsigned j = 0; j < LIST; j++) begin
      list[j] = (j < QUEUE) ? queue_q[j] : append_data[0];
      for (int unsigned a = 0; a < 4; a++) begin
        if (32'(queue_count_q) + a == j) begin
          list[j] = append_data[a];
        end
      end
    end
    // A pop is never 3, so each bit selects alone
    for (int unsigned i = 0; i < QUEUE; i++) begin
      queue_d[i] = pop[1] ? list[i+2] : pop[0] ? list[i+1] : list[i];
    end
  end

  // The held write is read only in the cycle after a hold, so it loads every
  // cycle and the hold decision drives no enable.
  always_ff @(posedge core_clk) begin
    for (int unsigned i = 0; i < QUEUE; i++) begin
      queue_q[i] <= queue_d[i];
    end
    held_data_q <= wr_data;
  end

  // ---------------------------------------------------------------------------
  // Pointers and counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      queue_count_q <= '0;
      head_valid_q  <= 1'b0;
      next_valid_q  <= 1'b0;
      space_q       <= queue_count_t'(QUEUE);
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      ram_count_q   <= '0;
      inflight_q    <= '0;
      land_bank_q   <= 1'b0;
      held_q        <= 1'b0;
      overflow      <= 1'b0;
    end else if (flush) begin
      queue_count_q <= '0;
      head_valid_q  <= 1'b0;
      next_valid_q  <= 1'b0;
      space_q       <= queue_count_t'(QUEUE);
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      ram_count_q   <= '0;
      inflight_q    <= '0;
      land_bank_q   <= 1'b0;
      held_q        <= 1'b0;
      overflow      <= 1'b0;
    end else begin
      queue_count_q <= queue_fill - queue_count_t'(pop);
      head_valid_q  <= pop[1] ? head_left[2] : pop[0] ? head_left[1] : head_left[0];
      next_valid_q  <= pop[1] ? next_left[2] : pop[0] ? next_left[1] : next_left[0];
      space_q       <= space_popped[pop];
      inflight_q    <= reads;
      land_bank_q   <= rd_ptr_q[0];
      held_q        <= hold;
      overflow      <= wr_valid && !bypass && !hold && !ram_write;
      if (ram_write) begin
        wr_ptr_q <= advance(wr_ptr_q);
      end
      if (reads == 2'd2) begin
        rd_ptr_q <= advance(rd_ptr_second);
      end else if (reads == 2'd1) begin
        rd_ptr_q <= rd_ptr_second;
      end
      ram_count_q <= ram_write ? ram_count_written : ram_count_read;
    end
  end

  // The reads are known early, from flops, and the write late, so the count
  // after the reads is formed first and the write only picks it or its
  // successor.
  assign ram_count_read    = ram_count_q - ram_count_t'(reads);
  assign ram_count_written = ram_count_read + 1'b1;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic               rd_en;
    logic [BANK_AW-1:0] rd_addr;

    assign rd_en = (reads != '0 && rd_ptr_q[0] == 1'(bank))
                   || (reads == 2'd2 && rd_ptr_q[0] != 1'(bank));
    assign rd_addr = BANK_AW'((rd_ptr_q[0] == 1'(bank) ? rd_ptr_q : rd_ptr_second) >> 1);

    // A bank is under the wrapper's flop limit, but eight of them in flops
    // would be a quarter of the block's registers, so macros are requested.
    ppr_ram_1r1w #(
        .DEPTH     (BANK_DEPTH),
        .WIDTH     (WIDTH),
        .USE_MACROS(1'b1)
    ) u_ram (
        .clk    (core_clk),
        .wr_en  (ram_write && wr_ptr_q[0] == 1'(bank)),
        .wr_addr(BANK_AW'(wr_ptr_q >> 1)),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(bank_rd_data[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign head_valid = head_valid_q;
  assign head       = queue_q[0];
  assign next_valid = next_valid_q;
  assign next       = queue_q[1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_pop_available :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   queue_count_t'(pop) <= queue_count_q);

  a_valid_flags :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   head_valid_q == (queue_count_q != '0)
                   && next_valid_q == (queue_count_q > queue_count_t'(1)));

  a_ram_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   ram_count_q <= ram_count_t'(DEPTH));

  a_landing_has_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   32'(queue_base) + 32'(appends) <= QUEUE);

  a_order_kept :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   bypass || hold |-> ram_count_q == ram_count_t'(reads));

  a_one_path :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $onehot0(
      {bypass, hold, ram_write}
  ));

  a_space_tracks :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   32'(space_q) + 32'(queue_count_q) + 32'(inflight_q) + 32'(held_q) == QUEUE);

  a_ram_count_pointers :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   32'(ram_count_q) % SLOTS == (32'(wr_ptr_q) + SLOTS - 32'(rd_ptr_q)) % SLOTS);

  // Kept entries
  // A write is dropped only when the RAM is full, and every entry held moves
  // by kept writes and pops alone.
  logic       kept;
  logic [7:0] entries;
  logic [7:0] entries_before_q;
  logic [7:0] step_before_q;
  logic       counted_before_q;

  assign kept    = bypass || hold || ram_write;
  assign entries = 8'(queue_count_q) + 8'(inflight_q) + 8'(held_q) + 8'(ram_count_q);

  always_ff @(posedge core_clk) begin
    entries_before_q <= entries;
    step_before_q    <= 8'(kept) - 8'(pop);
    counted_before_q <= core_rst_n && !flush;
  end

  a_drop_when_full :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   wr_valid && !flush && !kept |-> ram_full);

  a_entries_conserved :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   counted_before_q |-> entries == entries_before_q + step_before_q);

  // Tracked entry
  // One kept write at a time is followed with the count of entries ahead of
  // it, and it must leave as the head or the next entry once that count is
  // popped.
  logic       track_q;
  T           track_data_q;
  logic [7:0] track_ahead_q;
  logic       track_leaves;

  assign track_leaves = track_q && 8'(pop) > track_ahead_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      track_q       <= 1'b0;
      track_ahead_q <= '0;
    end else if (flush) begin
      track_q <= 1'b0;
    end else if (track_q) begin
      track_q       <= !track_leaves;
      track_ahead_q <= track_ahead_q - 8'(pop);
    end else if (kept) begin
      track_q       <= 1'b1;
      track_data_q  <= wr_data;
      track_ahead_q <= entries - 8'(pop);
    end
  end

  a_tracked_in_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   track_leaves |-> (track_ahead_q == '0 ? head : next) == track_data_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
