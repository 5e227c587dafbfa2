// =============================================================================
// ppr_scan_dist.sv : scan distribution from SCAN payload to channels
// =============================================================================
module ppr_scan_dist
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG        = CFG_BUILD,
    parameter type      desc_t     = scan_desc_t,
    parameter type      pay_t      = colword_t,
    parameter type      job_t      = scan_job_t,
    parameter type      table_wr_t = chsel_wr_t,
    parameter type      count_t    = sel_count_t
) (
    input logic core_clk,
    input logic core_rst_n,

    // Tile functional clocks
    input logic [NUM_GROUPS-1:0] func_clk,
    input logic [NUM_GROUPS-1:0] func_rst_n,

    // Settings, static while scan_idle is low; only the scan and capture
    // fields apply
    // verilator lint_off UNUSEDSIGNAL
    input regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // Tables
    input  logic      chsel_valid,
    input  table_wr_t chsel,
    output count_t    sel_count,
    output logic      scan_idle,

    // SCANs from the executor
    input  logic  scan_desc_valid,
    input  desc_t scan_desc,
    output logic  scan_desc_ready,
    input  logic  payload_valid,
    input  pay_t  payload,
    output logic  payload_ready,

    // Collector
    output logic                   job_valid,
    output job_t                   job,
    input  logic                   job_ready,
    output logic                   sample,
    output logic [GROUP_CHANS-1:0] sample_expected,
    output logic [GROUP_CHANS-1:0] sample_mask,
    input  logic                   collect_idle,

    // Capture outcome of every SCAN with C
    output logic                          capture_done,
    output logic                          scan_abandon,
    output logic                          capture_timeout,
    output logic [$clog2(NUM_GROUPS)-1:0] timeout_tile,

    // Chains and tiles
    output logic [ NUM_CHANS-1:0] chan_clk,
    output logic [ NUM_CHANS-1:0] chan_scan_in,
    output logic [NUM_GROUPS-1:0] tile_scan_en,
    output logic [NUM_GROUPS-1:0] tile_scan_update,
    output logic                  shift_active
);

  localparam int unsigned CTX_DEPTH = 8;
  localparam int unsigned CTX_PTR_W = $clog2(CTX_DEPTH);
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned EXPAND_STAGES = $clog2(NUM_CHANS);
  localparam int unsigned PAIRS = NUM_CHANS / 2;
  localparam int unsigned ROUND_COUNT_W = $clog2(MAX_PAYLOAD_FRAMES * COL_BITS) + 1;
  localparam int unsigned CHUNKS = MAX_ROUND_BITS / WORD_BITS;
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS);
  localparam int unsigned CHUNK_BITS_W = $clog2(WORD_BITS) + 1;
  localparam int unsigned PLANE_W = 4;
  localparam int unsigned GROUP_IDX_W = $clog2(NUM_GROUPS);
  localparam int unsigned ROUND_LAST_W = $clog2(MAX_ROUND_BITS);
  localparam int unsigned JOIN_OFFSET_W = $clog2(WORD_BITS / 3 + 1);
  localparam int unsigned ROOM_W = $clog2(WORD_BITS);

  // SCAN as held between acceptance and its last scan cycle
  typedef struct packed {
    desc_t                    desc;
    logic [ROUND_BITS_W-1:0]  round_bits;
    logic [ROUND_COUNT_W-1:0] last_round;
    logic [CHUNK_IDX_W-1:0]   last_chunk;
    logic [CHUNK_BITS_W-1:0]  last_bits;
    logic [PLANE_W-1:0]       last_planes;
    logic                     all;
    logic [GROUP_CHANS-1:0]   mask;
    logic                     split;
    logic                     joined;
    logic [JOIN_OFFSET_W-1:0] offset;
  } scan_ctx_t;

  // ---------------------------------------------------------------------------
  // Out of reset
  // ---------------------------------------------------------------------------
  // The ports accept nothing until the cycle after reset release.
  logic active_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Tables and expand controls
  // ---------------------------------------------------------------------------
  logic      [   NUM_GROUPS-1:0][GROUP_CHANS-1:0] entry;
  logic      [  GROUP_CHANS-1:0]                  bcast;
  logic      [EXPAND_STAGES-1:0][      PAIRS-1:0] swap;
  logic                                           ctrl_busy;

  // The bridge entry is kept for group 0, which has no channel here
  // verilator lint_off UNUSEDSIGNAL
  logic                                           bridge;
  // verilator lint_on UNUSEDSIGNAL

  // A table write is taken into a register first, so the decode of the
  // write reaches no further back than the executor's output. The engine
  // counts as busy from the write on.
  logic                                           chsel_valid_q;
  table_wr_t                                      chsel_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chsel_valid_q <= 1'b0;
    end else begin
      chsel_valid_q <= chsel_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (chsel_valid) begin
      chsel_q <= chsel;
    end
  end

  ppr_scan_tables #(
      .table_wr_t(table_wr_t),
      .count_t   (count_t)
  ) u_tables (
      .core_clk   (core_clk),
      .core_rst_n (core_rst_n),
      .chsel_valid(chsel_valid_q),
      .chsel      (chsel_q),
      .entry      (entry),
      .bcast      (bcast),
      .bridge     (bridge),
      .sel_count  (sel_count)
  );

  ppr_scan_expand_ctrl u_expand_ctrl (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .start     (chsel_valid_q),
      .mask      (entry),
      .swap      (swap),
      .busy      (ctrl_busy)
  );

  // ---------------------------------------------------------------------------
  // SCAN queue
  // ---------------------------------------------------------------------------
  // One entry per SCAN, read in order by the extractor, the job output and
  // the sequencer, and freed when the sequencer has planned its last cycle.
  // A SCAN is accepted into a staging register, which takes its selection
  // count and round size, and enters the queue from there with the rest of
  // its layout in the next cycle.
  scan_ctx_t                    ctx_q          [CTX_DEPTH];
  scan_ctx_t                    ctx_new;
  logic      [     CTX_PTR_W:0] wr_ptr_q;
  logic      [     CTX_PTR_W:0] ext_ptr_q;
  logic      [     CTX_PTR_W:0] job_ptr_q;
  logic      [     CTX_PTR_W:0] job_done_ptr_q;
  logic      [     CTX_PTR_W:0] seq_ptr_q;
  logic                         accept;
  logic                         room;
  logic                         stage_move;
  logic                         ext_done;
  logic                         seq_done;
  logic                         job_load;
  logic                         job_skip;
  logic                         job_valid_q;

  logic      [ GROUP_IDX_W-1:0] new_group;
  logic      [CHAN_COUNT_W-1:0] new_count;
  logic      [ROUND_BITS_W-1:0] new_round_bits;
  logic                         new_split;

  // Staging register
  typedef struct packed {
    desc_t                   desc;
    logic [ROUND_BITS_W-1:0] round_bits;
    logic                    all;
    logic [GROUP_CHANS-1:0]  mask;
    logic                    split;
  } scan_stage_t;

  logic                           stage_valid_q;
  scan_stage_t                    stage_q;
  logic        [ROUND_LAST_W-1:0] stage_round_last;
  logic        [ROUND_BITS_W+1:0] stage_joined_bits;
  logic                           stage_joined;
  logic        [     PLANE_W-1:0] plane_mask;
  logic        [            31:0] cycles_less_one;

  assign room = wr_ptr_q - seq_ptr_q < (CTX_PTR_W + 1)'(CTX_DEPTH);
  assign stage_move = stage_valid_q && room;
  assign scan_desc_ready = active_q && (!stage_valid_q || room) && !ctrl_busy && !chsel_valid
      && !chsel_valid_q;
  assign accept = scan_desc_valid && scan_desc_ready;

  // Selection count and round size
  always_comb begin
    new_group = GROUP_IDX_W'(scan_desc.id - 8'd1);
    if (scan_desc.id == SCAN_ID_ALL) begin
      new_count = sel_count.all;
    end else if (scan_desc.id == SCAN_ID_BCAST) begin
      new_count = CHAN_COUNT_W'(sel_count.bcast);
    end else begin
      new_count = CHAN_COUNT_W'(sel_count.group[new_group]);
    end
    new_round_bits = regs.round_bits != '0 ? regs.round_bits : ROUND_BITS_W'(new_count) << regs.ilv;
    new_split = CFG.has_compare && scan_desc.id == SCAN_ID_BCAST
        && regs.compare_mode == CMP_EXPECTED;
  end

  always_ff @(posedge core_clk) begin
    if (accept) begin
      stage_q <= '{
          desc: scan_desc,
          round_bits: new_round_bits,
          all: scan_desc.id == SCAN_ID_ALL,
          mask: scan_desc.id == SCAN_ID_BCAST ? bcast : entry[new_group],
          split: new_split
      };
    end
  end

  // Layout of the staged SCAN
  // Three expected-and-mask sub-rounds that fit one chunk are extracted
  // together, so that such a round still takes a single cycle.
  always_comb begin
    stage_joined_bits = (ROUND_BITS_W + 2)'({stage_q.round_bits, 1'b0})
        + (ROUND_BITS_W + 2)'(stage_q.round_bits);
    stage_joined = stage_q.split && stage_joined_bits <= (ROUND_BITS_W + 2)'(WORD_BITS);
    stage_round_last = stage_joined ? ROUND_LAST_W'(stage_joined_bits - 1'b1)
        : ROUND_LAST_W'(stage_q.round_bits - 1'b1);
    plane_mask = PLANE_W'((1 << regs.ilv) - 1);
    cycles_less_one = stage_q.desc.cycles - 1'b1;

    ctx_new.desc = stage_q.desc;
    ctx_new.round_bits = stage_q.round_bits;
    ctx_new.last_round = ROUND_COUNT_W'(cycles_less_one >> regs.ilv);
    ctx_new.last_chunk = stage_round_last[$clog2(WORD_BITS)+:CHUNK_IDX_W];
    ctx_new.last_bits = CHUNK_BITS_W'(stage_round_last[$clog2(WORD_BITS)-1:0]) + 1'b1;
    ctx_new.last_planes = (PLANE_W'(cycles_less_one) & plane_mask) + 1'b1;
    ctx_new.all = stage_q.all;
    ctx_new.mask = stage_q.mask;
    ctx_new.split = stage_q.split && !stage_joined;
    ctx_new.joined = stage_joined;
    ctx_new.offset = JOIN_OFFSET_W'(stage_q.round_bits);
  end

  always_ff @(posedge core_clk) begin
    if (stage_move) begin
      ctx_q[wr_ptr_q[CTX_PTR_W-1:0]] <= ctx_new;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stage_valid_q  <= 1'b0;
      wr_ptr_q       <= '0;
      ext_ptr_q      <= '0;
      job_ptr_q      <= '0;
      job_done_ptr_q <= '0;
    end else begin
      if (accept) begin
        stage_valid_q <= 1'b1;
      end else if (stage_move) begin
        stage_valid_q <= 1'b0;
      end
      wr_ptr_q       <= wr_ptr_q + (CTX_PTR_W + 1)'(stage_move);
      ext_ptr_q      <= ext_ptr_q + (CTX_PTR_W + 1)'(ext_done);
      job_ptr_q      <= job_ptr_q + (CTX_PTR_W + 1)'(job_load || job_skip);
      job_done_ptr_q <= job_done_ptr_q + (CTX_PTR_W + 1)'((job_valid_q && job_ready) || job_skip);
    end
  end

  // Queue heads
  // Each reader takes the fields it needs from a register. The register
  // loads the entry at its pointer, or the one after it when the reader is
  // done with its entry in the same cycle, so the done signal only picks
  // between two entries read from registered pointers. An entry is read
  // from the cycle after its write, and whether a reader has an entry is
  // registered as well.
  typedef struct packed {
    logic                     shift;
    logic [ROUND_COUNT_W-1:0] last_round;
    logic [CHUNK_IDX_W-1:0]   last_chunk;
    logic [CHUNK_BITS_W-1:0]  last_bits;
    logic [ROOM_W-1:0]        last_room;
    logic [PLANE_W-1:0]       last_planes;
    logic                     all;
    logic [GROUP_CHANS-1:0]   mask;
    logic                     split;
    logic                     joined;
    logic [JOIN_OFFSET_W-1:0] offset;
  } ext_head_t;

  typedef struct packed {
    desc_t                   desc;
    logic [ROUND_BITS_W-1:0] round_bits;
  } job_head_t;

  typedef struct packed {
    logic [7:0]            id;
    logic [NUM_GROUPS-1:0] tiles;
    logic [3:0]            icsu;
    logic [31:0]           cycles;
  } seq_head_t;

  // Each reader takes part of an entry
  // verilator lint_off UNUSEDSIGNAL
  function automatic ext_head_t ext_head_of(scan_ctx_t slot);
    ext_head_t head;
    head.shift       = slot.desc.icsu[ICSU_S];
    head.last_round  = slot.last_round;
    head.last_chunk  = slot.last_chunk;
    head.last_bits   = slot.last_bits;
    head.last_room   = ROOM_W'(CHUNK_BITS_W'(WORD_BITS) - slot.last_bits);
    head.last_planes = slot.last_planes;
    head.all         = slot.all;
    head.mask        = slot.mask;
    head.split       = slot.split;
    head.joined      = slot.joined;
    head.offset      = slot.offset;
    return head;
  endfunction

  function automatic job_head_t job_head_of(scan_ctx_t slot);
    return '{desc: slot.desc, round_bits: slot.round_bits};
  endfunction

  // The sequencer also takes the tiles of its SCAN with the entry. The
  // tables hold still while the queue holds an entry.
  logic [NUM_GROUPS-1:0] entry_any;
  logic                  bcast_any;

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      entry_any[group] = |entry[group];
    end
  end

  assign bcast_any = |bcast;

  function automatic seq_head_t seq_head_of(scan_ctx_t slot, logic [NUM_GROUPS-1:0] group_used,
                                            logic [NUM_GROUPS-1:0] tile_set, logic bcast_used);
    seq_head_t head;
    head.id     = slot.desc.id;
    head.icsu   = slot.desc.icsu;
    head.cycles = slot.desc.cycles;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (slot.desc.id == SCAN_ID_ALL || slot.desc.id == 8'(group + 1)) begin
        head.tiles[group] = group_used[group];
      end else begin
        head.tiles[group] = slot.desc.id == SCAN_ID_BCAST && tile_set[group] && bcast_used;
      end
    end
    return head;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic      [CTX_PTR_W:0] ext_ptr_next;
  logic      [CTX_PTR_W:0] job_ptr_next;
  logic      [CTX_PTR_W:0] job_done_ptr_next;
  logic                    ext_valid_q;
  logic                    job_pending_q;
  logic                    seq_entry_q;
  logic                    seq_job_done_q;
  logic                    seq_behind_ext_q;
  logic      [CTX_PTR_W:0] seq_ptr_ahead_q;
  logic                    seq_entry_stay;
  logic                    seq_entry_move;
  logic                    seq_job_done_stay;
  logic                    seq_job_done_move;
  logic                    seq_behind_ext_stay;
  logic                    seq_behind_ext_move;
  ext_head_t               ext_stay;
  ext_head_t               ext_move;
  job_head_t               job_stay;
  job_head_t               job_move;
  seq_head_t               seq_stay;
  seq_head_t               seq_move;
  ext_head_t               ext_head_q;
  job_head_t               job_head_q;
  seq_head_t               seq_head_q;

  assign ext_ptr_next = ext_ptr_q + (CTX_PTR_W + 1)'(ext_done);
  assign job_ptr_next = job_ptr_q + (CTX_PTR_W + 1)'(job_load || job_skip);
  assign job_done_ptr_next = job_done_ptr_q + (CTX_PTR_W + 1)'((job_valid_q && job_ready) || job_skip);

  assign ext_stay = ext_head_of(ctx_q[ext_ptr_q[CTX_PTR_W-1:0]]);
  assign ext_move = ext_head_of(ctx_q[CTX_PTR_W'(ext_ptr_q[CTX_PTR_W-1:0]+1'b1)]);
  assign job_stay = job_head_of(ctx_q[job_ptr_q[CTX_PTR_W-1:0]]);
  assign job_move = job_head_of(ctx_q[CTX_PTR_W'(job_ptr_q[CTX_PTR_W-1:0]+1'b1)]);
  assign seq_stay = seq_head_of(
      ctx_q[seq_ptr_q[CTX_PTR_W-1:0]], entry_any, regs.group_set, bcast_any
  );
  assign seq_move = seq_head_of(
      ctx_q[seq_ptr_ahead_q[CTX_PTR_W-1:0]], entry_any, regs.group_set, bcast_any
  );

  // Sequencer flags
  // The sequencer's done comes late, so its pointer one ahead is a register
  // of its own and every compare of the pointer is formed for both of its
  // next values, leaving done the last select.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      seq_ptr_q       <= '0;
      seq_ptr_ahead_q <= (CTX_PTR_W + 1)'(1);
    end else if (seq_done) begin
      seq_ptr_q       <= seq_ptr_ahead_q;
      seq_ptr_ahead_q <= seq_ptr_ahead_q + 1'b1;
    end
  end

  assign seq_entry_stay      = seq_ptr_q != wr_ptr_q;
  assign seq_entry_move      = seq_ptr_ahead_q != wr_ptr_q;
  assign seq_job_done_stay   = seq_ptr_q != job_done_ptr_next;
  assign seq_job_done_move   = seq_ptr_ahead_q != job_done_ptr_next;
  assign seq_behind_ext_stay = ext_ptr_next != seq_ptr_q;
  assign seq_behind_ext_move = ext_ptr_next != seq_ptr_ahead_q;

  always_ff @(posedge core_clk) begin
    ext_head_q <= ext_done ? ext_move : ext_stay;
    job_head_q <= job_load || job_skip ? job_move : job_stay;
    seq_head_q <= seq_done ? seq_move : seq_stay;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ext_valid_q      <= 1'b0;
      job_pending_q    <= 1'b0;
      seq_entry_q      <= 1'b0;
      seq_job_done_q   <= 1'b0;
      seq_behind_ext_q <= 1'b0;
    end else begin
      ext_valid_q      <= ext_ptr_next != wr_ptr_q;
      job_pending_q    <= job_ptr_next != wr_ptr_q;
      seq_entry_q      <= seq_done ? seq_entry_move : seq_entry_stay;
      seq_job_done_q   <= seq_done ? seq_job_done_move : seq_job_done_stay;
      seq_behind_ext_q <= seq_done ? seq_behind_ext_move : seq_behind_ext_stay;
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  logic [ NUM_CHANS-1:0] job_sel;
  logic [NUM_GROUPS-1:0] job_tiles;
  job_t                  job_q;
  logic                  job_gated;
  logic                  capture_ok;
  logic                  capture_abandoned;

  // With capture controllers the job of a SCAN with capture goes to the
  // collector only once its capture is acknowledged, and never when the
  // capture times out, so the collector writes no payload for an abandoned
  // SCAN.
  assign job_gated = CFG.has_capture && job_head_q.desc.icsu[ICSU_C]
      && !(job_ptr_q == seq_ptr_q && capture_ok);
  assign job_skip  = CFG.has_capture && job_pending_q && job_ptr_q == seq_ptr_q
      && capture_abandoned && !job_valid_q;
  assign job_load = job_pending_q && (!job_valid_q || job_ready) && !job_gated;

  ppr_scan_select u_job_select (
      .id       (job_head_q.desc.id),
      .entry    (entry),
      .bcast    (bcast),
      .group_set(regs.group_set),
      .sel      (job_sel),
      .tiles    (job_tiles)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_valid_q <= 1'b0;
    end else if (job_load) begin
      job_valid_q <= 1'b1;
    end else if (job_ready) begin
      job_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (job_load) begin
      job_q.desc       <= job_head_q.desc;
      job_q.sel        <= job_sel;
      job_q.ilv        <= regs.ilv;
      job_q.round_bits <= job_head_q.round_bits;
    end
  end

  assign job_valid = job_valid_q;
  assign job       = job_q;

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  logic                      round_valid;
  logic                      round_ready;
  logic [MAX_ROUND_BITS-1:0] round_data;
  logic [       PLANE_W-1:0] round_planes;
  logic                      round_last;
  logic                      round_all;
  logic [   GROUP_CHANS-1:0] round_mask;
  logic                      round_split;
  logic [               1:0] round_sub;
  logic                      round_joined;
  logic [ JOIN_OFFSET_W-1:0] round_offset;
  logic                      vec_valid;
  logic [     NUM_CHANS-1:0] vec_data;
  logic                      vec_bypass;
  logic                      vec_last;
  logic                      net_valid;
  logic [     NUM_CHANS-1:0] net_data;
  logic                      net_last;
  logic                      vec_pop;
  logic                      extract_idle;
  logic                      plane_idle;
  logic                      expand_idle;
  logic                      extract_ready;

  assign payload_ready = extract_ready && active_q;

  ppr_scan_extract u_extract (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .ilv             (regs.ilv),
      .scan_valid      (ext_valid_q),
      .scan_shift      (ext_head_q.shift),
      .scan_last_round (ext_head_q.last_round),
      .scan_last_chunk (ext_head_q.last_chunk),
      .scan_last_bits  (ext_head_q.last_bits),
      .scan_last_room  (ext_head_q.last_room),
      .scan_last_planes(ext_head_q.last_planes),
      .scan_all        (ext_head_q.all),
      .scan_mask       (ext_head_q.mask),
      .scan_split      (ext_head_q.split),
      .scan_joined     (ext_head_q.joined),
      .scan_offset     (ext_head_q.offset),
      .scan_done       (ext_done),
      .payload_valid   (payload_valid && active_q),
      .payload         (payload),
      .payload_ready   (extract_ready),
      .round_valid     (round_valid),
      .round_ready     (round_ready),
      .round_data      (round_data),
      .round_planes    (round_planes),
      .round_last      (round_last),
      .round_all       (round_all),
      .round_mask      (round_mask),
      .round_split     (round_split),
      .round_sub       (round_sub),
      .round_joined    (round_joined),
      .round_offset    (round_offset),
      .idle            (extract_idle)
  );

  ppr_scan_plane #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_plane (
      .core_clk    (core_clk),
      .core_rst_n  (core_rst_n),
      .ilv         (regs.ilv),
      .round_valid (round_valid),
      .round_ready (round_ready),
      .round_data  (round_data),
      .round_planes(round_planes),
      .round_last  (round_last),
      .round_all   (round_all),
      .round_mask  (round_mask),
      .round_split (round_split),
      .round_sub   (round_sub),
      .round_joined(round_joined),
      .round_offset(round_offset),
      .vec_pop     (vec_pop),
      .pop_expected(sample_expected),
      .pop_mask    (sample_mask),
      .vec_valid   (vec_valid),
      .vec_data    (vec_data),
      .vec_bypass  (vec_bypass),
      .vec_last    (vec_last),
      .idle        (plane_idle)
  );

  ppr_scan_expand u_expand (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .swap      (swap),
      .in_valid  (vec_valid),
      .in_data   (vec_data),
      .in_bypass (vec_bypass),
      .in_last   (vec_last),
      .out_valid (net_valid),
      .out_data  (net_data),
      .out_last  (net_last),
      .idle      (expand_idle)
  );

  // ---------------------------------------------------------------------------
  // Shift sequencer
  // ---------------------------------------------------------------------------
  logic seq_valid;
  logic seq_job_done;
  logic shift_idle;

  // A SCAN without shifts waits until the extractor has passed it, so the
  // sequencer never frees an entry that the extractor still reads. A SCAN
  // with a capture controller run may start before its job has left.
  assign seq_job_done = seq_job_done_q;
  assign seq_valid = seq_entry_q && (seq_job_done || (CFG.has_capture && seq_head_q.icsu[ICSU_C]))
      && (seq_head_q.icsu[ICSU_S] || seq_behind_ext_q);

  ppr_scan_shift #(
      .CFG       (CFG),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_shift (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .func_clk         (func_clk),
      .func_rst_n       (func_rst_n),
      .divider          (regs.divider),
      .se_settle        (regs.se_settle),
      .pulses           (regs.pulses),
      .spacing          (regs.spacing),
      .timeout          (regs.capture_timeout),
      .entry            (entry),
      .bcast            (bcast),
      .group_set        (regs.group_set),
      .vec_valid        (net_valid),
      .vec_data         (net_data),
      .vec_last         (net_last),
      .vec_pop          (vec_pop),
      .scan_valid       (seq_valid),
      .scan_id          (seq_head_q.id),
      .scan_tiles       (seq_head_q.tiles),
      .scan_capture     (seq_head_q.icsu[ICSU_C]),
      .scan_shift       (seq_head_q.icsu[ICSU_S]),
      .scan_update      (seq_head_q.icsu[ICSU_U]),
      .scan_cycles      (seq_head_q.cycles),
      .scan_job_done    (seq_job_done),
      .scan_done        (seq_done),
      .capture_ok       (capture_ok),
      .capture_abandoned(capture_abandoned),
      .capture_done     (capture_done),
      .scan_abandon     (scan_abandon),
      .capture_timeout  (capture_timeout),
      .timeout_tile     (timeout_tile),
      .sample           (sample),
      .shift_active     (shift_active),
      .chan_clk         (chan_clk),
      .chan_scan_in     (chan_scan_in),
      .tile_scan_en     (tile_scan_en),
      .tile_scan_update (tile_scan_update),
      .idle             (shift_idle)
  );

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  // Low from the cycle after a table write or an accepted SCAN until the
  // engine, the collector and the expand controls are all quiet.
  logic scan_idle_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      scan_idle_q <= 1'b0;
    end else begin
      scan_idle_q <= wr_ptr_q == seq_ptr_q && !accept && !stage_valid_q && !chsel_valid
          && !chsel_valid_q && !ctrl_busy
          && !job_valid_q
          && extract_idle && plane_idle && expand_idle && shift_idle && collect_idle;
    end
  end

  assign scan_idle = scan_idle_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic  [CTX_PTR_W:0] ctx_count;
  logic  [CTX_PTR_W:0] ext_ahead;
  logic  [CTX_PTR_W:0] job_ahead;
  logic  [CTX_PTR_W:0] done_ahead;

  logic                desc_waits_q;
  desc_t               desc_before_q;
  logic                job_waits_q;
  job_t                job_before_q;
  regs_t               regs_before_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      desc_waits_q <= 1'b0;
      job_waits_q  <= 1'b0;
    end else begin
      desc_waits_q <= scan_desc_valid && !scan_desc_ready;
      job_waits_q  <= job_valid && !job_ready;
    end
  end

  always_ff @(posedge core_clk) begin
    desc_before_q <= scan_desc;
    job_before_q  <= job;
    regs_before_q <= regs;
  end

  assign ctx_count  = wr_ptr_q - seq_ptr_q;
  assign ext_ahead  = ext_ptr_q - seq_ptr_q;
  assign job_ahead  = job_ptr_q - seq_ptr_q;
  assign done_ahead = job_done_ptr_q - seq_ptr_q;

  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_desc_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      desc_waits_q |-> scan_desc_valid && scan_desc === desc_before_q);

  a_job_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      job_waits_q |-> job_valid && job === job_before_q);

  a_queue_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ctx_count <= (CTX_PTR_W + 1)'(CTX_DEPTH) && ext_ahead <= ctx_count && job_ahead <= ctx_count
          && done_ahead <= job_ahead);

  a_engine_empty_when_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      scan_idle |-> extract_idle && plane_idle && expand_idle && shift_idle);

  a_tile_target :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      accept |-> scan_desc.id == SCAN_ID_ALL || scan_desc.id == SCAN_ID_BCAST
          || (scan_desc.id >= 8'd1 && scan_desc.id <= 8'(NUM_GROUPS)));

  a_layout_in_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      accept && scan_desc.icsu[ICSU_S] |-> new_count != '0
          && new_round_bits >= ROUND_BITS_W'(new_count) << regs.ilv
          && new_round_bits <= ROUND_BITS_W'(MAX_ROUND_BITS));

  a_no_change_in_flight :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ctx_count != '0 || stage_valid_q |-> !chsel_valid && !chsel_valid_q && regs === regs_before_q);

  a_job_skip_alone :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      job_skip |-> !job_load && job_ptr_q == job_done_ptr_q && job_head_q.desc.icsu[ICSU_C]);

  // The executor takes the abandon before the engine can report idle
  a_abandon_before_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      scan_abandon |-> ctx_count != '0 && !scan_idle);

  a_done_in_flight :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      capture_done |-> ctx_count != '0 && !scan_idle);

  // The tiles taken with the sequencer's entry are those of its SCAN ID
  // verilator lint_off UNUSEDSIGNAL
  logic [ NUM_CHANS-1:0] check_seq_sel;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_GROUPS-1:0] check_seq_tiles;

  ppr_scan_select u_check_seq_select (
      .id       (seq_head_q.id),
      .entry    (entry),
      .bcast    (bcast),
      .group_set(regs.group_set),
      .sel      (check_seq_sel),
      .tiles    (check_seq_tiles)
  );

  a_seq_tiles :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_entry_q |-> seq_head_q.tiles == check_seq_tiles);

  // Each flag of the sequencer stands for its compare of the pointers. An
  // entry is read from the cycle after its write.
  logic [CTX_PTR_W:0] wr_ptr_before_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_ptr_before_q <= '0;
    end else begin
      wr_ptr_before_q <= wr_ptr_q;
    end
  end

  a_seq_flags :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_ptr_ahead_q == seq_ptr_q + 1'b1 && seq_entry_q == (seq_ptr_q != wr_ptr_before_q)
          && seq_job_done_q == (seq_ptr_q != job_done_ptr_q)
          && seq_behind_ext_q == (ext_ptr_q != seq_ptr_q));

  a_job_tiles :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      job_load && job_head_q.desc.icsu[ICSU_S] |-> job_tiles != '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
