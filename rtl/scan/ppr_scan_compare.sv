// =============================================================================
// ppr_scan_compare.sv : broadcast compare of scan-out samples
// =============================================================================
module ppr_scan_compare
  import ppr_pkg::*;
#(
    parameter  int unsigned JOB_DEPTH = 8,
    localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH)
) (
    input logic core_clk,
    input logic core_rst_n,

    // Settings; only the compare fields apply
    // verilator lint_off UNUSEDSIGNAL
    input regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // Jobs as they enter the job queue
    input logic                 job_push,
    input logic [NUM_CHANS-1:0] job_sel,
    input logic                 job_bcast,
    input logic [JOB_PTR_W-1:0] job_wr_ptr,

    // Samples, with the job at the tag pointer
    input logic [  JOB_PTR_W-1:0] job_tag_ptr,
    input logic                   sample,
    input logic                   sample_last,
    input logic [  NUM_CHANS-1:0] chan_scan_out,
    input logic [GROUP_CHANS-1:0] sample_expected,
    input logic [GROUP_CHANS-1:0] sample_mask,

    // Results
    input  logic                                       compare_clear,
    output logic [ NUM_CHANS-1:0]                      cmp_fail,
    output logic [NUM_GROUPS-1:0][FIRST_FAIL_BITS-1:0] cmp_first_fail,
    output logic                                       cmp_busy
);

  // The sample stage holds the sample with its job, the mismatch stage
  // compares every channel, and the result stage sets the fail flags and
  // first failing shifts.
  localparam int unsigned SHIFT_IDX_W = $clog2(MAX_PAYLOAD_FRAMES * COL_BITS);

  typedef struct packed {
    logic [1:0]             mode;
    logic [GROUP_CHANS-1:0] entry;
    logic [NUM_GROUPS-1:0]  tiles;
    logic [NUM_GROUPS-1:0]  ref_tile;
  } cmp_job_t;

  cmp_job_t                   cmp_job_q [JOB_DEPTH];
  cmp_job_t                   push_job;
  cmp_job_t                   tag_job;
  logic     [SHIFT_IDX_W-1:0] shift_q;
  logic     [GROUP_CHANS-1:0] entry_any;
  logic     [ NUM_GROUPS-1:0] tiles_any;

  // Job side
  always_comb begin
    entry_any = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      entry_any |= job_sel[group*GROUP_CHANS+:GROUP_CHANS];
      tiles_any[group] = |job_sel[group*GROUP_CHANS+:GROUP_CHANS];
    end
    push_job.mode = job_bcast && (regs.compare_mode == CMP_TILE
                                  || regs.compare_mode == CMP_EXPECTED) ? regs.compare_mode : CMP_OFF;
    push_job.entry = entry_any;
    push_job.tiles = tiles_any;
    push_job.ref_tile = tiles_any & ~(tiles_any - 1'b1);
  end

  always_ff @(posedge core_clk) begin
    if (job_push) begin
      cmp_job_q[job_wr_ptr] <= push_job;
    end
  end

  assign tag_job = cmp_job_q[job_tag_ptr];

  // Shift of each sample, from 0 at the first shift of its SCAN
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shift_q <= '0;
    end else if (sample) begin
      shift_q <= sample_last ? '0 : shift_q + 1'b1;
    end
  end

  // Sample stage
  logic                       one_valid_q;
  logic     [  NUM_CHANS-1:0] one_data_q;
  logic     [GROUP_CHANS-1:0] one_expected_q;
  logic     [GROUP_CHANS-1:0] one_mask_q;
  cmp_job_t                   one_job_q;
  logic     [SHIFT_IDX_W-1:0] one_shift_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      one_valid_q <= 1'b0;
    end else begin
      one_valid_q <= sample && tag_job.mode != CMP_OFF;
    end
  end

  always_ff @(posedge core_clk) begin
    if (sample) begin
      one_data_q     <= chan_scan_out;
      one_expected_q <= sample_expected;
      one_mask_q     <= sample_mask;
      one_job_q      <= tag_job;
      one_shift_q    <= shift_q;
    end
  end

  // Mismatch stage
  logic [GROUP_CHANS-1:0] reference_bits;
  logic [GROUP_CHANS-1:0] golden;
  logic [GROUP_CHANS-1:0] care;
  logic [  NUM_CHANS-1:0] miss;
  logic                   two_valid_q;
  logic [  NUM_CHANS-1:0] two_miss_q;
  logic [SHIFT_IDX_W-1:0] two_shift_q;

  always_comb begin
    reference_bits = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      reference_bits |= one_data_q[group*GROUP_CHANS+:GROUP_CHANS]
          & {GROUP_CHANS{one_job_q.ref_tile[group]}};
    end
    if (one_job_q.mode == CMP_TILE) begin
      golden = reference_bits;
      care   = one_job_q.entry;
    end else begin
      golden = one_expected_q;
      care   = one_job_q.entry & one_mask_q;
    end
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      miss[group*GROUP_CHANS+:GROUP_CHANS] = (one_data_q[group*GROUP_CHANS+:GROUP_CHANS] ^ golden)
          & care & {GROUP_CHANS{one_job_q.tiles[group]}};
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      two_valid_q <= 1'b0;
    end else begin
      two_valid_q <= one_valid_q;
    end
  end

  always_ff @(posedge core_clk) begin
    if (one_valid_q) begin
      two_miss_q  <= miss;
      two_shift_q <= one_shift_q;
    end
  end

  // Result stage
  // A clear in the same cycle as a mismatch wins, since MODE is written
  // only with the engine empty.
  logic [ NUM_CHANS-1:0]                  fail_q;
  logic [NUM_GROUPS-1:0]                  found_q;
  logic [NUM_GROUPS-1:0][SHIFT_IDX_W-1:0] first_q;
  logic [NUM_GROUPS-1:0]                  tile_miss;

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      tile_miss[group] = two_valid_q && |two_miss_q[group*GROUP_CHANS+:GROUP_CHANS];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fail_q  <= '0;
      found_q <= '0;
    end else if (compare_clear) begin
      fail_q  <= '0;
      found_q <= '0;
    end else if (two_valid_q) begin
      fail_q  <= fail_q | two_miss_q;
      found_q <= found_q | tile_miss;
    end
  end

  always_ff @(posedge core_clk) begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (tile_miss[group] && !found_q[group]) begin
        first_q[group] <= two_shift_q;
      end
    end
  end

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      cmp_first_fail[group] = found_q[group] ? FIRST_FAIL_BITS'(first_q[group]) : '1;
    end
  end

  assign cmp_fail = fail_q;
  assign cmp_busy = one_valid_q || two_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_compare_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {one_valid_q, two_valid_q, fail_q, found_q, compare_clear}
  ));

  a_compare_job_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      sample && tag_job.mode != CMP_OFF |-> !$isunknown(
      tag_job
  ));

  a_expected_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      sample && tag_job.mode == CMP_EXPECTED |-> !$isunknown(
      {sample_expected & tag_job.entry, sample_mask}
  ));

  a_compare_tiles :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      job_push && push_job.mode != CMP_OFF |-> tiles_any == regs.group_set && entry_any != '0);

  logic [NUM_GROUPS-1:0] fail_tiles;

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      fail_tiles[group] = |fail_q[group*GROUP_CHANS+:GROUP_CHANS];
    end
  end

  a_first_fail_with_flags :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) fail_tiles == found_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
