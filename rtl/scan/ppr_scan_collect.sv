// =============================================================================
// ppr_scan_collect.sv : scan-out collection, SCANR payload and broadcast compare
// =============================================================================
module ppr_scan_collect
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG   = CFG_BUILD,
    parameter type      job_t = scan_job_t,
    parameter type      pay_t = colword_t
) (
    input logic core_clk,
    input logic core_rst_n,

    // Settings, static while a SCAN is in flight; only the compare fields apply
    // verilator lint_off UNUSEDSIGNAL
    input regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // Jobs from the distribution side
    input  logic job_valid,
    input  job_t job,
    output logic job_ready,

    // Scan-out, with the expected data and mask of the same shift; the
    // expected data and mask are read only when compare is built
    input logic                   sample,
    input logic [  NUM_CHANS-1:0] chan_scan_out,
    // verilator lint_off UNUSEDSIGNAL
    input logic [GROUP_CHANS-1:0] sample_expected,
    input logic [GROUP_CHANS-1:0] sample_mask,
    // verilator lint_on UNUSEDSIGNAL

    // Payload to the response buffer
    output logic wr_valid,
    output pay_t wr,
    input  logic wr_ready,

    output logic collect_idle,

    // Payloads read out of the response buffer
    input logic released,

    // Compare results; the clear is read only when compare is built
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                       compare_clear,
    // verilator lint_on UNUSEDSIGNAL
    output logic [ NUM_CHANS-1:0]                      cmp_fail,
    output logic [NUM_GROUPS-1:0][FIRST_FAIL_BITS-1:0] cmp_first_fail
);

  localparam int unsigned SAMPLE_DEPTH = 128;
  localparam int unsigned SAMPLE_PTR_W = $clog2(SAMPLE_DEPTH);
  localparam int unsigned LEVELS = $clog2(NUM_CHANS);
  localparam int unsigned HALF_CHANS = NUM_CHANS / 2;
  localparam int unsigned CYCLES_W = $bits(job.desc.cycles);
  localparam int unsigned COUNT_W = $clog2(MAX_PAYLOAD_FRAMES * COL_BITS) + 1;

  typedef struct packed {
    logic [1:0]              ilv;
    logic [ROUND_BITS_W-1:0] round_bits;
    logic [ROUND_BITS_W-1:0] used_bits;
  } layout_t;

  typedef struct packed {
    logic    first;
    logic    last;
    layout_t layout;
  } vec_side_t;

  typedef enum logic [1:0] {
    JOB_CHECK = 2'd0,
    JOB_SETUP = 2'd1,
    JOB_READY = 2'd2
  } job_state_e;

  typedef struct packed {
    logic                    changed;
    logic [1:0]              ilv;
    logic [ROUND_BITS_W-1:0] round_bits;
  } job_entry_t;

  // ---------------------------------------------------------------------------
  // Job intake
  // ---------------------------------------------------------------------------
  // Jobs wait in a queue, so the distribution side never waits for the setup
  // of the job before. The sample side reads the Cycle-Count of each entry
  // and the setup side its layout, each at its own pointer. A SCAN without
  // shifts is taken and dropped.
  localparam int unsigned JOB_DEPTH = 8;
  localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH);

  job_state_e                                    state_q;
  logic                                          job_take;
  logic                                          job_push;
  logic                                          job_shifts;
  logic                                          job_changed;
  logic                                          job_bcast;
  logic                                          job_full;
  job_entry_t                                    job_entry_q    [JOB_DEPTH];
  logic       [     COUNT_W-1:0]                 job_rest_q     [JOB_DEPTH];
  logic       [   JOB_DEPTH-1:0]                 job_single_q;
  logic       [     JOB_PTR_W:0]                 job_wr_ptr_q;
  logic       [     JOB_PTR_W:0]                 job_head_ptr_q;
  logic       [     JOB_PTR_W:0]                 job_tag_ptr_q;
  logic                                          head_valid;
  logic                                          head_ready;
  job_entry_t                                    head;
  logic                                          tag_valid;
  logic                                          last_valid_q;
  logic       [   NUM_CHANS-1:0]                 last_sel_q;
  logic                                          last_bcast_q;
  logic                                          changed_wait_q;
  logic                                          setup_start;
  logic                                          setup_busy;
  logic                                          setup_done;
  logic       [   NUM_CHANS-1:0]                 setup_sel;
  logic       [CHAN_COUNT_W-1:0]                 setup_count;
  logic       [      LEVELS-1:0][HALF_CHANS-1:0] setup_ctrl;
  logic                                          bank_valid_q;
  logic       [             1:0]                 bank_users_q;
  logic                                          bank_free;
  logic                                          reuse;
  logic       [   NUM_CHANS-1:0]                 sel_eff;
  logic                                          pop;
  logic                                          pop_first;
  logic                                          ctrl_released;

  // A job is taken while the response buffer can hold its payload, so a TX
  // that holds back its responses stalls the scan engine rather than the
  // collector, whose sample FIFO would otherwise overflow. Jobs past the
  // buffer are taken only while all their samples fit in a quarter of the
  // sample FIFO, which lets short SCANs follow each other faster than a
  // payload makes the trip to the TX.
  localparam int unsigned PAYLOAD_SLOTS = 3;
  localparam int unsigned EXTRA_JOBS = 16;
  localparam int unsigned EXTRA_SAMPLES = 32;
  localparam int unsigned OWED_W = $clog2(PAYLOAD_SLOTS + EXTRA_JOBS + 1);
  localparam int unsigned EXTRA_PTR_W = $clog2(EXTRA_JOBS);
  localparam int unsigned EXTRA_W = $clog2(EXTRA_SAMPLES + 1) + 1;

  logic [   OWED_W-1:0] owed_q;
  logic                 owed_room;
  logic                 released_q;
  logic [  EXTRA_W-1:0] extra_cycles_q  [EXTRA_JOBS];
  logic [EXTRA_PTR_W:0] extra_wr_ptr_q;
  logic [EXTRA_PTR_W:0] extra_rd_ptr_q;
  logic [  EXTRA_W-1:0] extra_samples_q;
  logic [  EXTRA_W-1:0] extra_samples_d;
  logic                 extra_push;
  logic                 extra_pop;

  // A job whose selection differs from the job before needs a check and
  // perhaps a new setup. Only one such job waits at a time, so the setup time
  // is paid at most once between two first samples.
  assign job_shifts = job.desc.icsu[ICSU_S] && job.desc.cycles != '0;
  assign job_bcast = CFG.has_compare && job.desc.id == SCAN_ID_BCAST;
  assign job_changed = !last_valid_q || job.sel != last_sel_q || job_bcast != last_bcast_q;
  assign job_full    = job_wr_ptr_q - job_head_ptr_q == (JOB_PTR_W + 1)'(JOB_DEPTH)
      || job_wr_ptr_q - job_tag_ptr_q == (JOB_PTR_W + 1)'(JOB_DEPTH);

  // Where the ready needs to look at the job itself, it does so through
  // registers loaded in the job's first cycle at the port, where the job then
  // holds still, so no compare of the job reaches back into the distribution
  // side. Such a job is taken one cycle after it appears at the earliest.
  // Nothing that the registers compare against changes before it is taken.
  logic               job_seen_q;
  logic               job_small_q;
  logic [EXTRA_W-1:0] job_extra_q;
  logic               job_blocked_q;
  logic               job_fits_seen;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_seen_q <= 1'b0;
    end else begin
      job_seen_q <= job_valid && !job_take;
    end
  end

  always_ff @(posedge core_clk) begin
    job_small_q   <= job.desc.cycles <= CYCLES_W'(EXTRA_SAMPLES);
    job_extra_q   <= EXTRA_W'(job.desc.cycles);
    job_blocked_q <= job_shifts && job_changed;
  end

  assign job_fits_seen = job_small_q && extra_samples_q + job_extra_q <= EXTRA_W'(EXTRA_SAMPLES);
  assign owed_room     = owed_q < OWED_W'(PAYLOAD_SLOTS)
      || (job_seen_q && owed_q < OWED_W'(PAYLOAD_SLOTS + EXTRA_JOBS) && job_fits_seen);
  assign job_ready     = core_rst_n && !job_full && owed_room
      && (!changed_wait_q || (job_seen_q && !job_blocked_q));
  assign job_take = job_valid && job_ready;
  assign job_push = job_take && job_shifts;

  // A release is counted a cycle late, which only holds back a job, so the
  // release path from the TX ends in a register here.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      released_q <= 1'b0;
      owed_q     <= '0;
    end else begin
      released_q <= released;
      if (job_push && !released_q) begin
        owed_q <= owed_q + 1'b1;
      end else if (!job_push && released_q) begin
        owed_q <= owed_q - 1'b1;
      end
    end
  end

  // Jobs past the buffer, oldest first
  assign extra_push = job_push && (released_q ? owed_q > OWED_W'(PAYLOAD_SLOTS)
                                            : owed_q >= OWED_W'(PAYLOAD_SLOTS));
  assign extra_pop = released_q && owed_q > OWED_W'(PAYLOAD_SLOTS);

  always_comb begin
    extra_samples_d = extra_samples_q;
    if (extra_push) begin
      extra_samples_d = extra_samples_d + EXTRA_W'(job.desc.cycles);
    end
    if (extra_pop) begin
      extra_samples_d = extra_samples_d - extra_cycles_q[extra_rd_ptr_q[EXTRA_PTR_W-1:0]];
    end
  end

  always_ff @(posedge core_clk) begin
    if (extra_push) begin
      extra_cycles_q[extra_wr_ptr_q[EXTRA_PTR_W-1:0]] <= EXTRA_W'(job.desc.cycles);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      extra_wr_ptr_q  <= '0;
      extra_rd_ptr_q  <= '0;
      extra_samples_q <= '0;
    end else begin
      extra_wr_ptr_q  <= extra_wr_ptr_q + (EXTRA_PTR_W + 1)'(extra_push);
      extra_rd_ptr_q  <= extra_rd_ptr_q + (EXTRA_PTR_W + 1)'(extra_pop);
      extra_samples_q <= extra_samples_d;
    end
  end

  // Queue
  always_ff @(posedge core_clk) begin
    if (job_push) begin
      job_entry_q[job_wr_ptr_q[JOB_PTR_W-1:0]] <= '{
          changed: job_changed,
          ilv: job.ilv,
          round_bits: job.round_bits
      };
      job_rest_q[job_wr_ptr_q[JOB_PTR_W-1:0]] <= COUNT_W'(job.desc.cycles - 1'b1);
      job_single_q[job_wr_ptr_q[JOB_PTR_W-1:0]] <= job.desc.cycles == CYCLES_W'(1);
    end
  end

  assign head_valid = job_head_ptr_q != job_wr_ptr_q;
  assign head       = job_entry_q[job_head_ptr_q[JOB_PTR_W-1:0]];
  assign head_ready = head_valid && (!head.changed || state_q == JOB_READY);
  assign tag_valid  = job_tag_ptr_q != job_wr_ptr_q;

  // The selection of the last job is kept only when it changes, so the
  // register always holds the selection of the pending changed job. A
  // broadcast job packs the channels of its lowest tile alone, which the
  // groups kept beside the selection mark.
  logic [NUM_GROUPS-1:0] job_groups;
  logic [NUM_GROUPS-1:0] job_lowest;
  logic [NUM_GROUPS-1:0] last_groups_q;

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      job_groups[group] = |job.sel[group*GROUP_CHANS+:GROUP_CHANS];
    end
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      job_lowest[group] = job_groups[group] && (job_groups & NUM_GROUPS'((64'd1 << group) - 1)) == '0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (job_push && job_changed) begin
      last_sel_q    <= job.sel;
      last_bcast_q  <= job_bcast;
      last_groups_q <= job_bcast ? job_lowest : '1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_wr_ptr_q   <= '0;
      last_valid_q   <= 1'b0;
      changed_wait_q <= 1'b0;
    end else begin
      job_wr_ptr_q <= job_wr_ptr_q + (JOB_PTR_W + 1)'(job_push);
      if (job_push) begin
        last_valid_q <= 1'b1;
      end
      if (job_push && job_changed) begin
        changed_wait_q <= 1'b1;
      end else if (pop_first && head.changed) begin
        changed_wait_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job setup
  // ---------------------------------------------------------------------------
  // The head job is ready when the setup bank holds its selection. The bank
  // changes only once the first vector of every job using it has loaded the
  // last network stage. A job on the selection of the job before reuses the
  // bank with no check.

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      sel_eff[group*GROUP_CHANS+:GROUP_CHANS] =
          last_sel_q[group*GROUP_CHANS+:GROUP_CHANS] & {GROUP_CHANS{last_groups_q[group]}};
    end
  end

  assign reuse       = bank_valid_q && sel_eff == setup_sel;
  assign bank_free   = bank_users_q == '0;
  assign setup_start = head_valid && head.changed && state_q == JOB_CHECK && !reuse && bank_free;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q        <= JOB_CHECK;
      bank_valid_q   <= 1'b0;
      bank_users_q   <= '0;
      job_head_ptr_q <= '0;
    end else begin
      if (setup_start) begin
        bank_valid_q <= 1'b0;
      end else if (setup_done) begin
        bank_valid_q <= 1'b1;
      end
      bank_users_q   <= bank_users_q + 2'(pop_first) - 2'(ctrl_released);
      job_head_ptr_q <= job_head_ptr_q + (JOB_PTR_W + 1)'(pop_first);

      unique case (state_q)
        JOB_CHECK: begin
          if (head_valid && head.changed && reuse) begin
            state_q <= JOB_READY;
          end else if (setup_start) begin
            state_q <= JOB_SETUP;
          end
        end
        JOB_SETUP: begin
          if (setup_done) begin
            state_q <= JOB_READY;
          end
        end
        JOB_READY: begin
          if (pop_first) begin
            state_q <= JOB_CHECK;
          end
        end
        default: begin
          state_q <= JOB_CHECK;
        end
      endcase
    end
  end

  ppr_scan_compress_setup u_setup (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .start     (setup_start),
      .sel       (sel_eff),
      .busy      (setup_busy),
      .done      (setup_done),
      .held_sel  (setup_sel),
      .count     (setup_count),
      .ctrl      (setup_ctrl)
  );

  // ---------------------------------------------------------------------------
  // Sample intake
  // ---------------------------------------------------------------------------
  // Samples are counted against the Cycle-Count of their job to mark the
  // first and last vector of every job. The queue holds each count less one,
  // so the first sample of a job loads the countdown without a subtract.
  logic [COUNT_W-1:0] remaining_q;
  logic [COUNT_W-1:0] start_rest;
  logic               start_single;
  logic               sample_first;
  logic               sample_last;

  assign sample_first = remaining_q == '0;
  assign start_rest   = job_rest_q[job_tag_ptr_q[JOB_PTR_W-1:0]];
  assign start_single = job_single_q[job_tag_ptr_q[JOB_PTR_W-1:0]];
  assign sample_last  = sample_first ? start_single : remaining_q == COUNT_W'(1);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      remaining_q   <= '0;
      job_tag_ptr_q <= '0;
    end else begin
      if (sample) begin
        remaining_q <= sample_first ? start_rest : remaining_q - 1'b1;
      end
      job_tag_ptr_q <= job_tag_ptr_q + (JOB_PTR_W + 1)'(sample && sample_last);
    end
  end

  // ---------------------------------------------------------------------------
  // Sample FIFO
  // ---------------------------------------------------------------------------
  // Absorbs the setup time of a new job, and the samples of the next SCAN
  // that arrive while the last rounds of a SCAN still leave. A round leaves
  // at 256 bits per cycle, so rounds padded beyond that, or a short last
  // round, leave slower than their shifts arrived. The distribution side
  // holds at most ten rounds ahead of its shifts (eight vectors in the shift
  // FIFO, the plane buffer and the extractor's round), and those can shift
  // in a burst. With two more rounds in the packer, at most 12 rounds of up
  // to 16 cycles each are owed when the next SCAN starts, and its samples
  // arrive at most every other cycle, so 96 samples plus the burst itself
  // must fit. 128 entries leave room for that without holding any job.
  logic                  fifo_head_valid;
  logic                  fifo_head_first;
  logic                  fifo_head_last;
  logic [ NUM_CHANS-1:0] fifo_head_data;
  logic [SAMPLE_PTR_W:0] fifo_count;
  logic                  compress_ready;

  assign pop = fifo_head_valid && compress_ready && (!fifo_head_first || head_ready);
  assign pop_first = pop && fifo_head_first;

  ppr_scan_sample_fifo #(
      .SAMPLE_DEPTH(SAMPLE_DEPTH)
  ) u_sample_fifo (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .sample         (sample),
      .chan_scan_out  (chan_scan_out),
      .fifo_head_valid(fifo_head_valid),
      .fifo_head_data (fifo_head_data),
      .pop            (pop),
      .fifo_count     (fifo_count)
  );

  // The pop side counts the samples of the head job as the sample side does,
  // so the FIFO keeps no flags. The first sample of a job reaches the head
  // only after the first samples of all jobs before it, so the head job of
  // the queue is its job.
  logic [COUNT_W-1:0] pop_remaining_q;

  assign fifo_head_first = pop_remaining_q == '0;
  assign fifo_head_last  = fifo_head_first ? job_single_q[job_head_ptr_q[JOB_PTR_W-1:0]]
      : pop_remaining_q == COUNT_W'(1);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pop_remaining_q <= '0;
    end else if (pop) begin
      pop_remaining_q <= fifo_head_first ? job_rest_q[job_head_ptr_q[JOB_PTR_W-1:0]]
          : pop_remaining_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Compress network
  // ---------------------------------------------------------------------------
  layout_t                   job_layout;
  layout_t                   layout_q;
  vec_side_t                 in_side;
  vec_side_t                 out_side;
  logic                      compress_busy;
  logic                      vec_valid;
  logic                      vec_ready;
  logic      [NUM_CHANS-1:0] vec_data;

  assign job_layout = '{
          ilv: head.ilv,
          round_bits: head.round_bits,
          used_bits: ROUND_BITS_W'(setup_count) << head.ilv
      };

  always_ff @(posedge core_clk) begin
    if (pop_first) begin
      layout_q <= job_layout;
    end
  end

  assign in_side = '{
          first: fifo_head_first,
          last: fifo_head_last,
          layout: fifo_head_first ? job_layout : layout_q
      };

  ppr_scan_compress #(
      .side_t(vec_side_t)
  ) u_compress (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .ctrl         (setup_ctrl),
      .ctrl_released(ctrl_released),
      .in_valid     (pop),
      .in_ready     (compress_ready),
      .in_first     (fifo_head_first),
      .in_data      (fifo_head_data),
      .in_side      (in_side),
      .out_valid    (vec_valid),
      .out_ready    (vec_ready),
      .out_data     (vec_data),
      .out_side     (out_side),
      .busy         (compress_busy)
  );

  // ---------------------------------------------------------------------------
  // Rounds and payload
  // ---------------------------------------------------------------------------
  logic pack_idle;

  ppr_scan_pack #(
      .pay_t(pay_t)
  ) u_pack (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .in_valid     (vec_valid),
      .in_ready     (vec_ready),
      .in_data      (vec_data),
      .in_first     (out_side.first),
      .in_last      (out_side.last),
      .in_ilv       (out_side.layout.ilv),
      .in_round_bits(out_side.layout.round_bits),
      .in_used_bits (out_side.layout.used_bits),
      .wr_valid     (wr_valid),
      .wr           (wr),
      .wr_ready     (wr_ready),
      .idle         (pack_idle)
  );

  // ---------------------------------------------------------------------------
  // Broadcast compare
  // ---------------------------------------------------------------------------
  // Every sample of a compared SCAN is checked on its way into the sample
  // FIFO, so the compare never waits for the payload path.

  logic cmp_busy;

  if (CFG.has_compare) begin : g_compare
    ppr_scan_compare #(
        .JOB_DEPTH(JOB_DEPTH)
    ) u_compare (
        .core_clk       (core_clk),
        .core_rst_n     (core_rst_n),
        .regs           (regs),
        .job_push       (job_push),
        .job_sel        (job.sel),
        .job_bcast      (job_bcast),
        .job_wr_ptr     (job_wr_ptr_q[JOB_PTR_W-1:0]),
        .job_tag_ptr    (job_tag_ptr_q[JOB_PTR_W-1:0]),
        .sample         (sample),
        .sample_last    (sample_last),
        .chan_scan_out  (chan_scan_out),
        .sample_expected(sample_expected),
        .sample_mask    (sample_mask),
        .compare_clear  (compare_clear),
        .cmp_fail       (cmp_fail),
        .cmp_first_fail (cmp_first_fail),
        .cmp_busy       (cmp_busy)
    );
  end else begin : g_no_compare
    assign cmp_fail       = '0;
    assign cmp_first_fail = '1;
    assign cmp_busy       = 1'b0;
  end

  assign collect_idle = !head_valid && !tag_valid && state_q == JOB_CHECK && remaining_q == '0
                        && fifo_count == '0 && !compress_busy && !setup_busy && pack_idle && !cmp_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [EXTRA_PTR_W:0] extra_count;
  logic [   OWED_W-1:0] owed_extra;

  assign extra_count = extra_wr_ptr_q - extra_rd_ptr_q;
  assign owed_extra  = owed_q > OWED_W'(PAYLOAD_SLOTS) ? owed_q - OWED_W'(PAYLOAD_SLOTS) : '0;

  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {
        state_q,
        job_ready,
        remaining_q,
        job_wr_ptr_q,
        job_head_ptr_q,
        job_tag_ptr_q,
        fifo_count,
        collect_idle
      }
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown({job_valid, sample}));

  // Job handshake and job fields
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   job_valid && !job_ready |=> job_valid && $stable(
      job
  ));
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   job_take && job.desc.icsu[ICSU_S] |-> job.desc.cycles != '0 && job.desc.frames != '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   job_take && !job.desc.icsu[ICSU_S] |-> job.desc.cycles == '0 && job.desc.frames == '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   job_push |-> job.desc.cycles <= CYCLES_W'(MAX_PAYLOAD_FRAMES * COL_BITS));
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   job_take |-> CFG.has_compare || job.desc.id != SCAN_ID_BCAST);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) setup_start |-> sel_eff != '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   setup_busy |-> !pop_first && bank_users_q == '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   pop_first |-> job_layout.used_bits <= job_layout.round_bits
                                 && job_layout.round_bits <= ROUND_BITS_W'(MAX_ROUND_BITS));

  // Samples: every one belongs to a job, and none is lost
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   sample && sample_first |-> tag_valid);

  // Job queue and setup bank
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   job_wr_ptr_q - job_head_ptr_q <= (JOB_PTR_W + 1)'(JOB_DEPTH)
                   && job_wr_ptr_q - job_tag_ptr_q <= (JOB_PTR_W + 1)'(JOB_DEPTH));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) pop_first |-> head_valid);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   bank_users_q <= 2'd2 && (!ctrl_released || bank_users_q != '0));
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   head_valid && !head.changed |-> bank_valid_q);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   pop_first && head.changed |-> changed_wait_q);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) released_q |-> owed_q != '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   fifo_count == '0 && remaining_q == '0 |-> pop_remaining_q == '0);
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   extra_samples_q <= EXTRA_W'(EXTRA_SAMPLES) && OWED_W'(extra_count) == owed_extra);

  // Payload handshake
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   wr_valid && !wr_ready |=> wr_valid && $stable(
      wr
  ));

  // Samples and columns of every job
  logic            [   CYCLES_W-1:0] check_cycles_q  [$];
  logic            [FRAMES_BITS-1:0] check_frames_q  [$];
  int unsigned                       check_samples_q;
  int unsigned                       check_columns_q;
  int unsigned                       check_samples;
  int unsigned                       check_columns;

  // An expected-and-mask SCAN returns the stimulus sub-rounds' size
  logic            [FRAMES_BITS-1:0] check_frames;
  longint unsigned                   check_rounds;

  always_comb begin
    check_rounds = (longint'(job.desc.cycles) + (longint'(1) << job.ilv) - 1) >> job.ilv;
    check_frames = job.desc.frames;
    if (job_bcast && regs.compare_mode == CMP_EXPECTED) begin
      check_frames = FRAMES_BITS'((check_rounds * longint'(job.round_bits) + 31) / 32);
    end
  end

  assign check_samples = check_samples_q + 1;
  assign check_columns = check_columns_q + $countones(wr.col_valid);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      check_cycles_q.delete();
      check_frames_q.delete();
      check_samples_q <= 0;
      check_columns_q <= 0;
    end else begin
      if (job_take && job_shifts) begin
        check_cycles_q.push_back(job.desc.cycles);
        check_frames_q.push_back(check_frames);
      end

      if (sample) begin
        check_samples_q <= sample_last ? 0 : check_samples;
        if (sample_last) begin
          assert (check_cycles_q.size() != 0 && CYCLES_W'(check_samples) == check_cycles_q[0])
          else $error("ppr_scan_collect: job took %0d samples, not its Cycle-Count", check_samples);
          if (check_cycles_q.size() != 0) begin
            void'(check_cycles_q.pop_front());
          end
        end
      end

      if (wr_valid && wr_ready) begin
        check_columns_q <= wr.last ? 0 : check_columns;
        assert (wr.first == (check_columns_q == 0))
        else $error("ppr_scan_collect: first flag out of place");
        if (wr.last) begin
          assert (check_frames_q.size() != 0 && FRAMES_BITS'(check_columns) == check_frames_q[0])
          else $error("ppr_scan_collect: job wrote %0d columns, not its FRAMES", check_columns);
          if (check_frames_q.size() != 0) begin
            void'(check_frames_q.pop_front());
          end
        end
      end
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
