// =============================================================================
// ppr_tb_tiles.sv : scan chains of one device and scan port checks
// =============================================================================
module ppr_tb_tiles
  import ppr_pkg::*;
  import ppr_tb_pkg::*;
#(
    parameter int unsigned DEVICE = 0
) (
    input  logic                  core_clk,
    input  logic                  core_rst_n,
    input  logic                  refresh,
    input  logic [ NUM_CHANS-1:0] chan_clk,
    input  logic [ NUM_CHANS-1:0] chan_scan_in,
    output logic [ NUM_CHANS-1:0] chan_scan_out,
    input  logic [NUM_GROUPS-1:0] tile_scan_en,
    input  logic [NUM_GROUPS-1:0] tile_scan_update,
    input  logic [NUM_GROUPS-1:0] func_clk
);

  localparam realtime TOLERANCE = 0.02ns;
  localparam realtime MIN_PULSE = CORE_PERIOD / 2 - TOLERANCE;

  // Longest SE settle time, so that most edges skip the register look-up
  localparam realtime SETTLE_MAX = 15 * 15 * CORE_PERIOD;

  function automatic ppr_chain_bank bank();
    return ppr_env::current == null ? null : ppr_env::current.banks[DEVICE];
  endfunction

  function automatic ppr_tile_clocks clocks();
    return ppr_env::current == null ? null : ppr_env::current.tile_clocks[DEVICE];
  endfunction

  // SE settle time of the tile's last capture, with the divider in force then
  function automatic realtime settle(int unsigned tile);
    automatic ppr_tile_clocks tiles = clocks();
    if (tiles == null) return 4 * CORE_PERIOD;
    return tiles.in_force[tile].settle * tiles.in_force[tile].divider * CORE_PERIOD;
  endfunction

  realtime en_rise[NUM_GROUPS];
  realtime en_fall[NUM_GROUPS];
  bit      primed;

  // From a random start state the scan ports hold random values, and may
  // glitch, until the first core clock edge in reset. Events before then are
  // ignored.
  initial begin
    @(posedge core_clk iff core_rst_n === 1'b0);
    #1ps primed = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_tile
    realtime t_update = -1.0ns;
    logic    en_seen  = 1'bx;

    initial begin
      en_rise[g] = -1.0ns;
      en_fall[g] = -1.0ns;
    end

    // Only real changes count, some simulators wake on any bit of the vector
    always @(tile_scan_en[g]) begin
      automatic ppr_tile_clocks tiles = clocks();
      if (tile_scan_en[g] !== en_seen) begin
        if (tile_scan_en[g] === 1'b1) en_rise[g] = $realtime;
        else if (tile_scan_en[g] === 1'b0) en_fall[g] = $realtime;
        en_seen = tile_scan_en[g];
        if (tiles != null) tiles.scan_enable(g, tile_scan_en[g]);
        if (tiles != null && primed && core_rst_n === 1'b1)
          tiles.en_change(g, tile_scan_en[g], $realtime);
      end
    end

    always @(posedge tile_scan_update[g]) begin
      automatic ppr_chain_bank chains = bank();
      if (primed) begin
        t_update = $realtime;
        if (chains != null) chains.update(g);
      end
    end

    always @(negedge tile_scan_update[g]) begin
      if (t_update >= 0.0 && core_rst_n === 1'b1) begin
        automatic realtime width = $realtime - t_update;
        automatic
        realtime
        cycle = ppr_env::current == null ? 2 * CORE_PERIOD
            : ppr_env::current.sbs[DEVICE].update_divider[g] * CORE_PERIOD;
        ppr_log::check(width > cycle - TOLERANCE && width < cycle + TOLERANCE, $sformatf(
                       "D%0d tile %0d: tile_scan_update high for %0.3f ns, not one scan cycle",
                       DEVICE,
                       g + 1,
                       width
                       ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Functional clocks
  // ---------------------------------------------------------------------------
  // The environment exists from time zero, and the test starts the clocks later
  initial begin
    #1ps;
    if (clocks() != null) clocks().serve();
  end

  // One process for the vector, as for the channel clocks. Edges matter only
  // inside a capture window.
  bit [NUM_GROUPS-1:0] func_seen = '0;

  always @(func_clk) begin
    automatic ppr_tile_clocks tiles = clocks();
    bit [NUM_GROUPS-1:0] rose;
    rose      = func_clk & ~func_seen & ~tile_scan_en;
    func_seen = func_clk;
    if (rose != 0 && tiles != null)
      for (int g = 0; g < NUM_GROUPS; g++) if (rose[g]) tiles.func_rise(g, $realtime);
  end

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  // One process per port vector, not per channel. The channel clocks change
  // bit by bit, and a process per bit woke on every change of the vector,
  // which cost most of the run time of a scan-heavy test.
  logic    [NUM_CHANS-1:0] scan_out = '0;
  bit      [NUM_CHANS-1:0] out_state;
  bit      [NUM_CHANS-1:0] clk_high;
  logic    [NUM_CHANS-1:0] in_seen = 'x;
  realtime                 t_rise        [NUM_CHANS];
  realtime                 t_fall        [NUM_CHANS];
  realtime                 t_change      [NUM_CHANS];

  assign chan_scan_out = scan_out;

  initial begin
    foreach (t_rise[c]) begin
      t_rise[c]   = -1.0ns;
      t_fall[c]   = -1.0ns;
      t_change[c] = -1.0ns;
    end
  end

  always @(posedge refresh) begin
    automatic ppr_chain_bank chains = bank();
    if (chains != null) begin
      foreach (chains.chains[c]) out_state[c] = chains.present(c);
      scan_out = out_state;
    end
  end

  always @(chan_clk) begin
    bit [NUM_CHANS-1:0] rose;
    bit [NUM_CHANS-1:0] fell;
    automatic bit [NUM_CHANS-1:0] by_delay[int unsigned];
    rose     = chan_clk & ~clk_high;
    fell     = ~chan_clk & clk_high;
    clk_high = chan_clk;
    for (int w = 0; w < NUM_CHANS; w += 32) begin
      if (rose[w+:32] != 0)
        for (int c = w; c < w + 32; c++) begin
          if (!rose[c]) continue;
          rising(c);
          if (!by_delay.exists(out_delay(c))) by_delay[out_delay(c)] = '0;
          by_delay[out_delay(c)][c] = 1'b1;
        end
      if (fell[w+:32] != 0) for (int c = w; c < w + 32; c++) if (fell[c]) falling(c);
    end
    foreach (by_delay[delay]) present_after(delay, by_delay[delay], out_state);
  end

  function automatic int unsigned out_delay(int c);
    automatic ppr_chain_bank chains = bank();
    return chains == null ? SCAN_OUT_DELAY_MAX_PS : chains.out_delay_ps[c];
  endfunction

  // A chain changes its output only some time after its clock edge, never at
  // the edge itself, so the sample at that core_clk edge is the bit before
  // the shift whatever the order of events in the time step. One process per
  // delay and edge, with the state as it was at the edge.
  task automatic present_after(int unsigned delay, bit [NUM_CHANS-1:0] chans,
                               bit [NUM_CHANS-1:0] value);
    fork
      begin
        #(delay * 1ps);
        scan_out = (scan_out & ~chans) | (value & chans);
      end
    join_none
  endtask

  function automatic void rising(int c);
    automatic ppr_chain_bank chains = bank();
    int unsigned g = c / GROUP_CHANS;
    if (chains == null || !primed) return;
    if (tile_scan_en[g] === 1'b1) begin
      if (t_change[c] >= 0.0 && $realtime - t_change[c] < CORE_PERIOD - TOLERANCE)
        ppr_log::error($sformatf(
                       "D%0d channel %0d: chan_scan_in changed %0.3f ns before the rising edge",
                       DEVICE,
                       c,
                       $realtime - t_change[c]
                       ));
      if (t_fall[c] >= 0.0 && $realtime - t_fall[c] < MIN_PULSE)
        ppr_log::error(
            $sformatf(
            "D%0d channel %0d: chan_clk low for only %0.3f ns", DEVICE, c, $realtime - t_fall[c]));
      if (en_rise[g] >= 0.0 && $realtime - en_rise[g] < SETTLE_MAX
          && $realtime - en_rise[g] < settle(
              g
          ) - TOLERANCE)
        ppr_log::error($sformatf(
                       "D%0d channel %0d: shift edge %0.3f ns after tile_scan_en rose",
                       DEVICE,
                       c,
                       $realtime - en_rise[g]
                       ));
    end else if (en_fall[g] >= 0.0 && $realtime - en_fall[g] < SETTLE_MAX
               && $realtime - en_fall[g] < settle(
            g
        ) - TOLERANCE) begin
      ppr_log::error($sformatf(
                     "D%0d channel %0d: capture edge %0.3f ns after tile_scan_en fell",
                     DEVICE,
                     c,
                     $realtime - en_fall[g]
                     ));
    end
    t_rise[c] = $realtime;
    if (clocks() != null && core_rst_n === 1'b1) clocks().chan_rise(c, $realtime, tile_scan_en[g]);
    out_state[c] = chains.clock(c, chan_scan_in[c], tile_scan_en[g]);
  endfunction

  function automatic void falling(int c);
    // A core reset may cut a pulse short
    if (core_rst_n === 1'b1 && tile_scan_en[c/GROUP_CHANS] === 1'b1 && t_rise[c] >= 0.0
        && $realtime - t_rise[c] < MIN_PULSE)
      ppr_log::error(
          $sformatf(
          "D%0d channel %0d: chan_clk high for only %0.3f ns", DEVICE, c, $realtime - t_rise[c]));
    t_fall[c] = $realtime;
    if (clocks() != null && primed) clocks().chan_fall(c, $realtime);
  endfunction

  // Known bits that changed, and bits that became or stopped being unknown
  always @(chan_scan_in) begin
    bit [NUM_CHANS-1:0] known_now;
    bit [NUM_CHANS-1:0] known_was;
    bit [NUM_CHANS-1:0] flipped;
    bit [NUM_CHANS-1:0] changed;
    known_now = chan_scan_in ~^ chan_scan_in;
    known_was = in_seen ~^ in_seen;
    flipped   = chan_scan_in ^ in_seen;
    changed   = (known_now & known_was & flipped) | (known_now ^ known_was);
    in_seen   = chan_scan_in;
    for (int w = 0; w < NUM_CHANS; w += 32) begin
      if (changed[w+:32] == 0) continue;
      for (int c = w; c < w + 32; c++) begin
        if (!changed[c]) continue;
        if (core_rst_n === 1'b1 && t_rise[c] >= 0.0 && $realtime - t_rise[c] < CORE_PERIOD - TOLERANCE)
          ppr_log::error($sformatf(
                         "D%0d channel %0d: chan_scan_in changed %0.3f ns after the rising edge",
                         DEVICE,
                         c,
                         $realtime - t_rise[c]
                         ));
        t_change[c] = $realtime;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port assertions
  // ---------------------------------------------------------------------------
  a_reset_idle :
  assert property (
    @(posedge core_clk) !core_rst_n |-> (tile_scan_en == '1 && tile_scan_update == '0)
  )
  else ppr_log::error($sformatf("D%0d: scan controls active during core reset", DEVICE));

  a_known :
  assert property (@(posedge core_clk) core_rst_n && $past(
      core_rst_n, 2
  ) |-> !$isunknown(
      {tile_scan_en, tile_scan_update, chan_clk}
  ))
  else ppr_log::error($sformatf("D%0d: unknown scan control after reset", DEVICE));

endmodule
