// =============================================================================
// shift_sequencer_formal.sv : exact shifts and whole scan cycles
// =============================================================================
module shift_sequencer_formal
  import ppr_pkg::*;
#(
    parameter bit          ORDER   = 1'b1,
    parameter int unsigned CHANNEL = 0
) (
    input logic                 core_clk,
    input logic                 core_rst_n,
    input logic                 new_scan,
    input logic [          7:0] new_id,
    input logic                 new_capture,
    input logic                 new_shift,
    input logic                 new_update,
    input logic [          2:0] new_cycles,
    input logic                 job_accept,
    input logic                 push,
    input logic                 push_bit,
    input logic [NUM_CHANS-1:0] other_data
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Registers without reset that keep their value start free and stay
  // constant over the run
  logic [            3:0]                  divider;
  logic [            3:0]                  se_settle;
  logic [ NUM_GROUPS-1:0][GROUP_CHANS-1:0] entry;
  logic [GROUP_CHANS-1:0]                  bcast;
  logic [ NUM_GROUPS-1:0]                  group_set;

  always_ff @(posedge core_clk) begin
    divider   <= divider;
    se_settle <= se_settle;
    entry     <= entry;
    bcast     <= bcast;
    group_set <= group_set;
  end

  // ---------------------------------------------------------------------------
  // SCAN at the head of the queue
  // ---------------------------------------------------------------------------
  logic                  scan_valid_q;
  logic [           7:0] scan_id_q;
  logic                  scan_capture_q;
  logic                  scan_shift_q;
  logic                  scan_update_q;
  logic [           2:0] scan_cycles_q;
  logic                  job_done_q;
  logic                  scan_done;
  logic                  load;
  logic [ NUM_CHANS-1:0] new_sel;
  logic [NUM_GROUPS-1:0] new_tiles;
  logic [NUM_GROUPS-1:0] scan_tiles_q;

  ppr_scan_select u_new_select (
      .id       (new_id),
      .entry    (entry),
      .bcast    (bcast),
      .group_set(group_set),
      .sel      (new_sel),
      .tiles    (new_tiles)
  );

  assign load = new_scan && (!scan_valid_q || scan_done);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      scan_valid_q   <= 1'b0;
      scan_id_q      <= '0;
      scan_capture_q <= 1'b0;
      scan_shift_q   <= 1'b0;
      scan_update_q  <= 1'b0;
      scan_cycles_q  <= '0;
      scan_tiles_q   <= '0;
      job_done_q     <= 1'b0;
    end else if (load) begin
      scan_valid_q   <= 1'b1;
      scan_id_q      <= new_id;
      scan_capture_q <= new_capture;
      scan_shift_q   <= new_shift;
      scan_update_q  <= new_update;
      scan_cycles_q  <= new_cycles;
      scan_tiles_q   <= new_tiles;
      job_done_q     <= 1'b0;
    end else begin
      if (scan_done) begin
        scan_valid_q <= 1'b0;
      end
      if (scan_valid_q && job_accept) begin
        job_done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shift FIFO with a shadow of the tracked channel
  // ---------------------------------------------------------------------------
  // Every vector of a shifting SCAN is pushed in order after the SCAN reaches
  // the head. The shadow holds, per vector, the tracked channel's bit, whether
  // the SCAN selects that channel and whether the vector is its last.
  typedef struct packed {
    logic last;
    logic data;
    logic selected;
  } shadow_t;

  shadow_t [FIFO_DEPTH-1:0] shadow_q;
  logic    [       PTR_W:0] count_q;
  logic    [           2:0] owed_q;
  logic                     pushing;
  logic                     pop;
  logic    [ NUM_CHANS-1:0] head_data;
  logic    [ NUM_CHANS-1:0] scan_sel;
  logic    [NUM_GROUPS-1:0] scan_tiles_unused;

  ppr_scan_select u_scan_select (
      .id       (scan_id_q),
      .entry    (entry),
      .bcast    (bcast),
      .group_set(group_set),
      .sel      (scan_sel),
      .tiles    (scan_tiles_unused)
  );

  assign pushing = push && owed_q != '0 && (count_q < (PTR_W + 1)'(FIFO_DEPTH) || pop);

  always_comb begin
    head_data          = other_data;
    head_data[CHANNEL] = shadow_q[0].data;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      count_q <= '0;
      owed_q  <= '0;
    end else begin
      automatic shadow_t [FIFO_DEPTH-1:0] next = shadow_q;
      automatic logic [PTR_W:0] count = count_q;
      if (pop) begin
        for (int unsigned i = 0; i + 1 < FIFO_DEPTH; i++) begin
          next[i] = next[i+1];
        end
        count = count - 1'b1;
      end
      if (pushing) begin
        next[count[PTR_W-1:0]] = '{
            last: owed_q == 3'd1,
            data: push_bit,
            selected: scan_sel[CHANNEL]
        };
        count = count + 1'b1;
      end
      shadow_q <= next;
      count_q  <= count;
      if (load && new_shift) begin
        owed_q <= new_cycles;
      end else if (pushing) begin
        owed_q <= owed_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer, lean build
  // ---------------------------------------------------------------------------
  logic [ NUM_CHANS-1:0] chan_clk;
  logic [ NUM_CHANS-1:0] chan_scan_in;
  logic [NUM_GROUPS-1:0] tile_scan_en;
  logic [NUM_GROUPS-1:0] tile_scan_update;
  logic                  plan_tick;
  logic                  apply_tick;
  logic                  waiting;
  logic [NUM_GROUPS-1:0] plan_start;
  logic [NUM_GROUPS-1:0] cap_missing;
  logic                  abandon;
  logic                  ok;
  logic                  abandoned;
  logic                  sample;
  logic                  shift_active;
  logic                  drain;
  logic                  idle;

  ppr_scan_shift_sequencer #(
      .CFG       (CFG_LEAN),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_sequencer (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .func_clk        ('0),
      .func_rst_n      ('0),
      .pulses          ('0),
      .spacing         ('0),
      .divider         (divider),
      .se_settle       (se_settle),
      .timeout         ('0),
      .entry           (entry),
      .bcast           (bcast),
      .group_set       (group_set),
      .fifo_count      (count_q),
      .head_data       (head_data),
      .head_last       (shadow_q[0].last),
      .draining        (1'b0),
      .pop             (pop),
      .drain           (drain),
      .scan_valid      (scan_valid_q),
      .scan_id         (scan_id_q),
      .scan_tiles      (scan_tiles_q),
      .scan_capture    (scan_capture_q),
      .scan_shift      (scan_shift_q),
      .scan_update     (scan_update_q),
      .scan_cycles     (32'(scan_cycles_q)),
      .scan_job_done   (job_done_q),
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
  // Start in reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge core_clk) begin
    init_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Shift pulses of the tracked channel
  // ---------------------------------------------------------------------------
  // The clock gate cell is outside the proof. The channel clock rises at the
  // end of a core cycle in which the scan pulse enable and the channel enable
  // are both high, and a pulse with the tile's scan enable high is a shift.
  logic group_scan_en;
  logic pulse;
  logic shift_pulse;
  logic owed_pulse_q;
  logic owed_bit_q;
  logic apply_before_q;
  logic enable_before_q;
  logic any_before_q;
  logic data_before_q;
  logic scan_en_before_q;

  assign group_scan_en = tile_scan_en[CHANNEL/GROUP_CHANS];
  assign pulse         = u_sequencer.scan_pulse_en && u_sequencer.chan_en_q[CHANNEL];
  assign shift_pulse   = pulse && group_scan_en;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      owed_pulse_q <= 1'b0;
      owed_bit_q   <= 1'b0;
    end else if (pop) begin
      owed_pulse_q <= shadow_q[0].selected;
      owed_bit_q   <= shadow_q[0].data;
    end else if (shift_pulse) begin
      owed_pulse_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    apply_before_q   <= apply_tick;
    enable_before_q  <= u_sequencer.chan_en_q[CHANNEL];
    any_before_q     <= u_sequencer.chan_any_q;
    data_before_q    <= chan_scan_in[CHANNEL];
    scan_en_before_q <= group_scan_en;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    if (init_q) begin
      assume (!core_rst_n);
    end
    if (new_scan && new_shift) begin
      assume (new_cycles != '0);
    end
    if (new_scan && (new_shift || new_capture)) begin
      assume (new_tiles != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_q && core_rst_n) begin
      // Vectors leave in order, and the sequencer tags the last one of each
      // SCAN as its own, so every SCAN takes exactly Cycle-Count vectors
      if (pop) begin
        assert (count_q != '0);
      end
      if (ORDER && pop) begin
        assert (u_sequencer.plan_last_q == shadow_q[0].last);
        assert (!owed_pulse_q);
      end
      // One shift edge for each vector, on selected channels only, in the
      // scan cycle after the vector was taken and with its bit
      if (ORDER && owed_pulse_q) begin
        assert (shift_pulse);
      end
      if (ORDER && shift_pulse) begin
        assert (owed_pulse_q);
        assert (chan_scan_in[CHANNEL] == owed_bit_q);
      end
      // The scan outputs are taken at the core edge that raises the channel
      // clock of a shift, and at no other edge
      if (sample) begin
        assert (u_sequencer.scan_pulse_en && shift_active);
      end
      if (shift_pulse) begin
        assert (sample);
      end
      // Enables, data and scan enable move only where a scan cycle starts
      if (!apply_before_q) begin
        assert (u_sequencer.chan_en_q[CHANNEL] == enable_before_q);
        assert (u_sequencer.chan_any_q == any_before_q);
        assert (chan_scan_in[CHANNEL] == data_before_q);
        assert (group_scan_en == scan_en_before_q);
      end
    end
  end

endmodule
