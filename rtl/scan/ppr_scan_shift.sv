// =============================================================================
// ppr_scan_shift.sv : shift FIFO, scan sequencer and channel clocks
// =============================================================================
module ppr_scan_shift
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t    CFG        = CFG_BUILD,
    parameter int unsigned FIFO_DEPTH = 8
) (
    input logic core_clk,
    input logic core_rst_n,

    // Tile functional clocks and train settings, read by the capture
    // controllers only, which a build may leave out
    input logic [NUM_GROUPS-1:0] func_clk,
    input logic [NUM_GROUPS-1:0] func_rst_n,
    input logic [           1:0] pulses,
    input logic [           5:0] spacing,

    // Settings, static while a SCAN is in flight
    input logic [            3:0]                  divider,
    input logic [            3:0]                  se_settle,
    input logic [           11:0]                  timeout,
    input logic [ NUM_GROUPS-1:0][GROUP_CHANS-1:0] entry,
    input logic [GROUP_CHANS-1:0]                  bcast,
    input logic [ NUM_GROUPS-1:0]                  group_set,

    // Vectors from the expand network
    input  logic                 vec_valid,
    input  logic [NUM_CHANS-1:0] vec_data,
    input  logic                 vec_last,
    output logic                 vec_pop,

    // SCAN at the head of the queue, its job accepted
    input  logic                  scan_valid,
    input  logic [           7:0] scan_id,
    input  logic [NUM_GROUPS-1:0] scan_tiles,
    input  logic                  scan_capture,
    input  logic                  scan_shift,
    input  logic                  scan_update,
    input  logic [          31:0] scan_cycles,
    input  logic                  scan_job_done,
    output logic                  scan_done,

    // Capture outcome of the SCAN at the head
    output logic                          capture_ok,
    output logic                          capture_abandoned,
    output logic                          capture_done,
    output logic                          scan_abandon,
    output logic                          capture_timeout,
    output logic [$clog2(NUM_GROUPS)-1:0] timeout_tile,

    // Chains and tiles
    output logic                  sample,
    output logic                  shift_active,
    output logic [ NUM_CHANS-1:0] chan_clk,
    output logic [ NUM_CHANS-1:0] chan_scan_in,
    output logic [NUM_GROUPS-1:0] tile_scan_en,
    output logic [NUM_GROUPS-1:0] tile_scan_update,

    output logic idle
);

  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);

  // FIFO and sequencer
  logic [       PTR_W:0] fifo_count;
  logic [ NUM_CHANS-1:0] head_data;
  logic                  head_last;
  logic                  draining;
  logic                  pop;
  logic                  drain;

  // Sequencer and capture outcome
  logic                  plan_tick;
  logic                  apply_tick;
  logic                  waiting;
  logic [NUM_GROUPS-1:0] plan_start;
  logic [NUM_GROUPS-1:0] cap_missing;
  logic                  abandon;
  logic                  ok;
  logic                  abandoned;

  // ---------------------------------------------------------------------------
  // Shift FIFO
  // ---------------------------------------------------------------------------
  ppr_scan_shift_fifo #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .vec_valid (vec_valid),
      .vec_data  (vec_data),
      .vec_last  (vec_last),
      .vec_pop   (vec_pop),
      .pop       (pop),
      .plan_tick (plan_tick),
      .drain     (drain),
      .fifo_count(fifo_count),
      .head_data (head_data),
      .head_last (head_last),
      .draining  (draining)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  ppr_scan_shift_sequencer #(
      .CFG       (CFG),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_sequencer (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .func_clk        (func_clk),
      .func_rst_n      (func_rst_n),
      .pulses          (pulses),
      .spacing         (spacing),
      .divider         (divider),
      .se_settle       (se_settle),
      .timeout         (timeout),
      .entry           (entry),
      .bcast           (bcast),
      .group_set       (group_set),
      .fifo_count      (fifo_count),
      .head_data       (head_data),
      .head_last       (head_last),
      .draining        (draining),
      .pop             (pop),
      .drain           (drain),
      .scan_valid      (scan_valid),
      .scan_id         (scan_id),
      .scan_tiles      (scan_tiles),
      .scan_capture    (scan_capture),
      .scan_shift      (scan_shift),
      .scan_update     (scan_update),
      .scan_cycles     (scan_cycles),
      .scan_job_done   (scan_job_done),
      .scan_done       (scan_done),
      .plan_tick       (plan_tick),
      .apply_tick      (apply_tick),
      .waiting         (waiting),
      .plan_start      (plan_start),
      .cap_missing     (cap_missing),
      .abandon         (abandon),
      .ok              (ok),
      .abandoned       (abandoned),
      .sample          (sample),
      .shift_active    (shift_active),
      .chan_clk        (chan_clk),
      .chan_scan_in    (chan_scan_in),
      .tile_scan_en    (tile_scan_en),
      .tile_scan_update(tile_scan_update),
      .idle            (idle)
  );

  // ---------------------------------------------------------------------------
  // Capture outcome
  // ---------------------------------------------------------------------------
  ppr_scan_capture_outcome u_outcome (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .plan_tick        (plan_tick),
      .apply_tick       (apply_tick),
      .waiting          (waiting),
      .plan_start       (plan_start),
      .cap_missing      (cap_missing),
      .abandon          (abandon),
      .ok               (ok),
      .abandoned        (abandoned),
      .capture_ok       (capture_ok),
      .capture_abandoned(capture_abandoned),
      .capture_done     (capture_done),
      .scan_abandon     (scan_abandon),
      .capture_timeout  (capture_timeout),
      .timeout_tile     (timeout_tile)
  );

endmodule
