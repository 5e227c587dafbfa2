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
    input  logic [NUM_GROUPS-1:0] tile_scan_update
);

  localparam realtime TOLERANCE = 0.02ns;
  localparam realtime MIN_PULSE = CORE_PERIOD / 2 - TOLERANCE;

  // Longest SE settle time, so that most edges skip the register look-up
  localparam realtime SETTLE_MAX = 15 * 15 * CORE_PERIOD;

  function automatic ppr_chain_bank bank();
    return ppr_env::current == null ? null : ppr_env::current.banks[DEVICE];
  endfunction

  // Scan cycle and SE settle time from the registers the model has applied
  function automatic realtime scan_cycle();
    if (ppr_env::current == null) return 2 * CORE_PERIOD;
    return ppr_env::current.models[DEVICE].divider() * CORE_PERIOD;
  endfunction

  function automatic realtime settle();
    if (ppr_env::current == null) return 4 * CORE_PERIOD;
    return ppr_env::current.models[DEVICE].se_settle() * scan_cycle();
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
      if (tile_scan_en[g] !== en_seen) begin
        if (tile_scan_en[g] === 1'b1) en_rise[g] = $realtime;
        else if (tile_scan_en[g] === 1'b0) en_fall[g] = $realtime;
        en_seen = tile_scan_en[g];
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
        automatic realtime cycle = ppr_env::current == null ? 2 * CORE_PERIOD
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
  // Channels
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_chan
    localparam int unsigned G = c / GROUP_CHANS;
    logic    scan_out = 1'b0;
    realtime t_rise   = -1.0ns;
    realtime t_fall   = -1.0ns;
    realtime t_change = -1.0ns;
    logic    in_seen  = 1'bx;

    assign chan_scan_out[c] = scan_out;

    always @(posedge chan_clk[c] or posedge refresh) begin
      automatic ppr_chain_bank chains = bank();
      if (chains != null) begin
        if (refresh === 1'b1) begin
          scan_out <= chains.chains[c].scan_out();
        end else if (primed) begin
          if (tile_scan_en[G] === 1'b1) begin
            if (t_change >= 0.0 && $realtime - t_change < CORE_PERIOD - TOLERANCE)
              ppr_log::error($sformatf(
                             "D%0d channel %0d: chan_scan_in changed %0.3f ns before the rising edge",
                             DEVICE,
                             c,
                             $realtime - t_change
                             ));
            if (t_fall >= 0.0 && $realtime - t_fall < MIN_PULSE)
              ppr_log::error(
                  $sformatf(
                  "D%0d channel %0d: chan_clk low for only %0.3f ns", DEVICE, c, $realtime - t_fall
                  ));
            if (en_rise[G] >= 0.0 && $realtime - en_rise[G] < SETTLE_MAX
                && $realtime - en_rise[G] < settle() - TOLERANCE)
              ppr_log::error($sformatf(
                             "D%0d channel %0d: shift edge %0.3f ns after tile_scan_en rose",
                             DEVICE,
                             c,
                             $realtime - en_rise[G]
                             ));
          end else if (en_fall[G] >= 0.0 && $realtime - en_fall[G] < SETTLE_MAX
                       && $realtime - en_fall[G] < settle() - TOLERANCE) begin
            ppr_log::error($sformatf(
                           "D%0d channel %0d: capture edge %0.3f ns after tile_scan_en fell",
                           DEVICE,
                           c,
                           $realtime - en_fall[G]
                           ));
          end
          t_rise = $realtime;
          scan_out <= chains.clock(c, chan_scan_in[c], tile_scan_en[G]);
        end
      end
    end

    always @(negedge chan_clk[c]) begin
      // A core reset may cut a pulse short
      if (core_rst_n === 1'b1 && tile_scan_en[G] === 1'b1 && t_rise >= 0.0
          && $realtime - t_rise < MIN_PULSE)
        ppr_log::error(
            $sformatf(
            "D%0d channel %0d: chan_clk high for only %0.3f ns", DEVICE, c, $realtime - t_rise));
      t_fall = $realtime;
    end

    always @(chan_scan_in[c]) begin
      if (chan_scan_in[c] !== in_seen) begin
        if (core_rst_n === 1'b1 && t_rise >= 0.0 && $realtime - t_rise < CORE_PERIOD - TOLERANCE)
          ppr_log::error($sformatf(
                         "D%0d channel %0d: chan_scan_in changed %0.3f ns after the rising edge",
                         DEVICE,
                         c,
                         $realtime - t_rise
                         ));
        t_change = $realtime;
        in_seen  = chan_scan_in[c];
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
