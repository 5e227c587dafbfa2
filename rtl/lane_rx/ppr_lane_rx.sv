// =============================================================================
// ppr_lane_rx.sv : lane receive with block lock and elastic buffer
// =============================================================================
module ppr_lane_rx
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG   = CFG_BUILD,
    parameter type      blk_t = block_t
) (
    // Lane side
    input logic                  rx_clk,
    input logic                  rx_rst_n,
    input logic [BLOCK_BITS-1:0] rx_data,

    // Core side
    input  logic                  core_clk,
    input  logic                  core_arst_n,
    input  logic                  core_rst_n,
    output logic                  blk_valid,
    output blk_t                  blk,
    output logic [BLOCK_BITS-1:0] blk_plain,
    output logic                  locked,
    output logic                  code_err,
    output logic                  lock_lost
);

  localparam int unsigned EB_DEPTH = 16;
  localparam int unsigned EB_LEVEL_BITS = $clog2(EB_DEPTH) + 1;
  // A target of two holds the buffer latency at three or four cycles, and the
  // band of one block either side never empties it, so empty means a reset.
  localparam int unsigned FILL_TARGET = 2;
  localparam int unsigned DELETE_HOLDOFF = 16;
  localparam int unsigned HOLDOFF_BITS = $clog2(DELETE_HOLDOFF);

  localparam col_t COL_P_CHAR = '{kind: COL_P, data: COL_DATA_P};
  localparam blk_t IDLE_BLOCK = '{
      link: LINK_IDLE,
      code_err: 1'b0,
      eb_insert: 1'b1,
      eb_delete: 1'b0,
      col: '{COL_P_CHAR, COL_P_CHAR}
  };
  localparam logic [BLOCK_BITS-1:0] IDLE_PLAIN = {{8{CHAR_IDLE}}, SYNC_CTRL};

  typedef logic [EB_LEVEL_BITS-1:0] level_t;

  // Block class from the block table: column kinds, link word, code error
  typedef struct packed {
    link_e           link;
    logic            code_err;
    col_kind_e [1:0] kind;
  } ctrl_t;

  // The buffer carries each block once, descrambled with its sync header, as
  // the RAW loop sends it, and with its class. The core side takes the column
  // data from the block after the buffer. first marks the first block written
  // after a gap, which restarts the read side, and deleted the block written
  // after a deleted IDLE.
  typedef struct packed {
    logic                  first;
    logic                  deleted;
    ctrl_t                 ctrl;
    logic [BLOCK_BITS-1:0] plain;
  } eb_entry_t;

  // ---------------------------------------------------------------------------
  // Block lock
  // ---------------------------------------------------------------------------
  logic [BLOCK_BITS-1:0] aligned_block;
  logic                  rx_locked;

  ppr_lane_align u_align (
      .clk   (rx_clk),
      .rst_n (rx_rst_n),
      .data  (rx_data),
      .block (aligned_block),
      .locked(rx_locked)
  );

  // ---------------------------------------------------------------------------
  // Descramble and classify
  // ---------------------------------------------------------------------------
  logic                   plain_valid;
  logic  [BLOCK_BITS-1:0] plain;
  ctrl_t                  plain_ctrl;

  ppr_lane_decode #(
      .ctrl_t(ctrl_t)
  ) u_decode (
      .clk      (rx_clk),
      .rst_n    (rx_rst_n),
      .in_valid (rx_locked),
      .in_block (aligned_block),
      .out_valid(plain_valid),
      .out_plain(plain),
      .out_ctrl (plain_ctrl)
  );

  // ---------------------------------------------------------------------------
  // Buffer write with IDLE deletion
  // ---------------------------------------------------------------------------
  // The read side flags a fill above target. One IDLE is then dropped and the
  // next drop waits out the flag's round trip, so one excursion never costs
  // more than one block. The block written after a deleted IDLE carries the
  // mark, so the deskew unit can restore the position.
  logic                         fill_high_rx;
  logic      [HOLDOFF_BITS-1:0] holdoff_q;
  logic                         first_pending_q;
  logic                         deleted_q;
  logic                         delete;
  logic                         wr_valid;
  logic                         wr_ready;
  eb_entry_t                    wr_entry;
  level_t                       wr_level;

  assign delete = plain_valid & fill_high_rx & (holdoff_q == '0) & (plain_ctrl.link == LINK_IDLE);
  assign wr_valid = plain_valid & ~delete;
  assign wr_entry = '{
          first: first_pending_q,
          deleted: deleted_q & ~first_pending_q,
          ctrl: plain_ctrl,
          plain: plain
      };

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      holdoff_q       <= '0;
      first_pending_q <= 1'b1;
      deleted_q       <= 1'b0;
    end else begin
      if (delete) begin
        holdoff_q <= HOLDOFF_BITS'(DELETE_HOLDOFF - 1);
      end else if (holdoff_q != '0) begin
        holdoff_q <= holdoff_q - 1'b1;
      end

      if (delete) begin
        deleted_q <= 1'b1;
      end else if (wr_valid && wr_ready || !plain_valid) begin
        deleted_q <= 1'b0;
      end

      // A block lost to lock or to a buffer reset marks the next one first
      if (wr_valid && wr_ready) begin
        first_pending_q <= 1'b0;
      end else if (!plain_valid || !wr_ready) begin
        first_pending_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Elastic buffer
  // ---------------------------------------------------------------------------
  // The core reset reaches the buffer from the pin, not from the core's
  // synchronizer. The write side then opens two lane edges after the pin rises,
  // in time for the first block sampled after the rise, and the blocks that
  // arrive while the core is still leaving reset wait in the buffer. The read
  // side leaves reset on the same core edge as the core side, and a write only
  // shows there two edges after that.
  logic      rd_valid;
  logic      rd_ready;
  eb_entry_t rd_entry;
  level_t    rd_level;

  ppr_async_fifo #(
      .T    (eb_entry_t),
      .DEPTH(EB_DEPTH)
  ) u_eb (
      .wr_clk  (rx_clk),
      .wr_rst_n(rx_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_entry),
      .wr_level(wr_level),
      .rd_clk  (core_clk),
      .rd_rst_n(core_arst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_entry),
      .rd_level(rd_level)
  );

  // ---------------------------------------------------------------------------
  // Lock status crossing
  // ---------------------------------------------------------------------------
  logic locked_sync;
  logic locked_seen_q;
  logic lock_fall;

  ppr_sync_bit u_lock_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (rx_locked),
      .q    (locked_sync)
  );

  assign lock_fall = locked_seen_q & ~locked_sync;

  // ---------------------------------------------------------------------------
  // Columns
  // ---------------------------------------------------------------------------
  blk_t rd_block;
  blk_t decoded;

  ppr_lane_columns #(
      .ctrl_t(ctrl_t),
      .blk_t (blk_t)
  ) u_columns (
      .plain(rd_entry.plain),
      .ctrl (rd_entry.ctrl),
      .block(rd_block)
  );

  always_comb begin
    decoded           = rd_block;
    decoded.eb_delete = rd_entry.deleted;
  end

  // ---------------------------------------------------------------------------
  // Buffer read with IDLE insertion
  // ---------------------------------------------------------------------------
  // Stopped, the read side discards stale entries and starts at a first entry
  // once the fill reaches its target. Running, it reads while the fill is at
  // target or above and inserts IDLE below it. An empty buffer while running
  // means the write side was reset.
  logic running_q;
  logic fill_high_q;
  logic start;
  logic drain;
  logic stop;
  logic take;
  logic insert;

  assign start    = ~running_q & rd_valid & rd_entry.first & (rd_level >= level_t'(FILL_TARGET));
  assign drain    = ~running_q & rd_valid & ~rd_entry.first;
  assign stop     = running_q & (lock_fall | (rd_level == '0));
  assign take     = running_q & ~stop & (rd_level >= level_t'(FILL_TARGET));
  assign insert   = running_q & ~stop & (rd_level < level_t'(FILL_TARGET));
  assign rd_ready = start | drain | take;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      locked_seen_q <= 1'b0;
      running_q     <= 1'b0;
      fill_high_q   <= 1'b0;
      blk_valid     <= 1'b0;
      blk           <= IDLE_BLOCK;
      code_err      <= 1'b0;
      lock_lost     <= 1'b0;
    end else begin
      locked_seen_q <= locked_sync;
      lock_lost     <= lock_fall;

      if (start) begin
        running_q <= 1'b1;
      end else if (stop) begin
        running_q <= 1'b0;
      end

      fill_high_q <= running_q & (rd_level > level_t'(FILL_TARGET));

      blk_valid   <= start | take | insert;
      code_err    <= (start | take) & decoded.code_err;

      // The block loads every cycle and is read only with blk_valid, so the
      // insertion alone selects it and the buffer's first mark does not.
      blk         <= insert ? IDLE_BLOCK : decoded;
    end
  end

  // Plain copy for the RAW loop, absent from a build without RAW
  if (CFG.has_raw) begin : g_plain
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        blk_plain <= IDLE_PLAIN;
      end else begin
        blk_plain <= insert ? IDLE_PLAIN : rd_entry.plain;
      end
    end
  end else begin : g_no_plain
    assign blk_plain = IDLE_PLAIN;
  end

  assign locked = locked_sync;

  // Fill flag back to the lane side
  ppr_sync_bit u_fill_sync (
      .clk  (rx_clk),
      .rst_n(rx_rst_n),
      .d    (fill_high_q),
      .q    (fill_high_rx)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read resets as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_no_overflow :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) wr_valid |-> wr_level < level_t'(EB_DEPTH));

  a_no_underflow :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rd_ready |-> rd_valid);

  a_fill_in_band :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    running_q && !stop |-> rd_level >= level_t'(FILL_TARGET - 1)
                           && rd_level <= level_t'(FILL_TARGET + 1));

  a_outputs_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {blk_valid, locked, code_err, lock_lost}
  ));

  a_block_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) blk_valid |-> !$isunknown(blk));

  a_insert_marks_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   blk_valid && blk.eb_insert |-> blk.link == LINK_IDLE && !blk.eb_delete);

  a_one_delete_per_block :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) delete |-> !deleted_q);

  // Core reset on the lane side
  a_closed_in_core_reset :
  assert property (@(posedge rx_clk) ##1 !core_arst_n |-> !wr_ready);

  sequence core_release;
    $rose(
        core_arst_n
    ) && $past(
        rx_rst_n
    ) ##1 core_arst_n [* 2];
  endsequence

  a_open_for_first_block :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) core_release |-> wr_ready);

  a_no_entry_in_core_reset :
  assert property (@(posedge core_clk) ##1 !core_rst_n |-> !rd_valid);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
