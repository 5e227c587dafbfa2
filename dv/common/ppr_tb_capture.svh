// =============================================================================
// ppr_tb_capture.svh : tile functional clocks and capture train meter
// =============================================================================

typedef class ppr_ref_device;
typedef class ppr_coverage;

// CAPTURE fields and scan clock divider in force for one capture
typedef struct {
  int unsigned pulses;
  int unsigned spacing;
  int unsigned settle;
  int unsigned divider;
} capture_setting_t;

// -----------------------------------------------------------------------------
// One capture train as seen on one channel
// -----------------------------------------------------------------------------
class ppr_capture_train;
  int unsigned device;
  int unsigned chan;
  int unsigned tile;
  int unsigned period_ps;
  realtime     rises      [$];
  realtime     falls      [$];
  realtime     low_before;
  realtime     t_en_fall;
  realtime     t_en_rise;

  function int unsigned pulses();
    return rises.size();
  endfunction

  // Rising edge to rising edge in functional periods, 0 for a single pulse
  function real spacing(int unsigned index);
    if (index + 1 >= rises.size()) return 0.0;
    return (rises[index+1] - rises[index]) / (period_ps * 1ps);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Functional clocks, resets and capture trains of the 32 tiles of one device
// -----------------------------------------------------------------------------
class ppr_tile_clocks;
  localparam realtime TOLERANCE = 0.01ns;
  localparam int unsigned MIN_PERIOD_PS = 1667;
  localparam int unsigned MAX_PERIOD_PS = 3333;
  localparam int unsigned FUNC_HISTORY = 300;

  // Functional periods a gated clock keeps running after scan enable rises
  // and after a reset release
  localparam int unsigned TAIL_PERIODS = 128;
  localparam int unsigned RESET_PERIODS = 64;

  int unsigned           device;
  virtual ppr_tb_ctrl_if vif;
  bit                    has_capture;
  ppr_coverage           cov;

  // Clock settings of each tile
  int unsigned           period_ps        [NUM_GROUPS];
  int unsigned           phase_ps         [NUM_GROUPS];
  bit                    stopped          [NUM_GROUPS];
  bit                    count_waived     [NUM_GROUPS];
  bit                    running;

  // Gating of each clock outside capture windows
  bit                    free_running;
  bit                    en_low           [NUM_GROUPS];
  realtime               run_until        [NUM_GROUPS];
  int unsigned           restart_state    [NUM_GROUPS];
  event                  wake             [NUM_GROUPS];
  event                  started;

  // The model queues the settings of each capture, taken as scan enable falls
  ppr_ref_device         model;
  capture_setting_t      in_force         [NUM_GROUPS];

  // Edges of the current capture window of each channel
  realtime               func_rises       [NUM_GROUPS] [$];
  realtime               last_fall        [ NUM_CHANS];
  ppr_capture_train      open_train       [ NUM_CHANS];
  int unsigned           open_trains      [NUM_GROUPS];
  realtime               en_fall          [NUM_GROUPS];

  // Finished trains, for the tests to inspect
  ppr_capture_train      trains           [         $];
  bit                    keep_trains;
  bit                    check_func_timing                  = 1'b1;
  int unsigned           trains_checked;
  int unsigned           train_errors;

  function new(virtual ppr_tb_ctrl_if vif, int unsigned device, int unsigned seed);
    this.vif    = vif;
    this.device = device;
    has_capture = CFG_BUILD.has_capture;
    foreach (last_fall[c]) last_fall[c] = -1.0ns;
    foreach (en_fall[g]) en_fall[g] = -1.0ns;
    // A hash of the seed, so that the testbench's random sequence is untouched
    foreach (period_ps[g]) begin
      int unsigned h = hash(seed, device, g);
      period_ps[g] = MIN_PERIOD_PS + h % (MAX_PERIOD_PS - MIN_PERIOD_PS + 1);
      phase_ps[g] = (h / 4099) % period_ps[g];
      restart_state[g] = h ^ 32'h5BD1_E995;
    end
    foreach (in_force[g]) in_force[g] = '{pulses: 1, spacing: 1, settle: 2, divider: 2};
  endfunction

  static function int unsigned hash(int unsigned seed, int unsigned device, int unsigned tile);
    int unsigned h = seed * 32'h9E37_79B9 ^ (device * 32 + tile + 1) * 32'h85EB_CA6B;
    h ^= h >> 15;
    h *= 32'hC2B2_AE35;
    h ^= h >> 13;
    return h;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock generation
  // ---------------------------------------------------------------------------
  // The test starts the clocks, and the tile model runs them in a process of
  // its own, so that a wait fork or disable fork in a test leaves them alone
  // and the test's random sequence does not depend on them.
  function void start();
    if (running) return;
    running = 1'b1;
    vif.tile_clk[device] = '0;
    vif.tile_rst_n[device] = '1;
    foreach (run_until[g]) keep_alive(g, RESET_PERIODS);
    ->started;
  endfunction

  task serve();
    while (!running) @(started);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      fork
        automatic int tile = g;
        run_tile(tile);
      join_none
    end
    fork
      watch_resets();
    join_none
    wait fork;
  endtask

  // Unless free-running, a clock runs only while its tile's scan enable is
  // low and for a tail after it rises or a reset is released. Every edge of
  // a running clock wakes the functional logic of the tile, which made idle
  // clocks the largest cost of tests without captures.
  function bit wanted(int unsigned tile);
    return free_running || en_low[tile] || $realtime < run_until[tile];
  endfunction

  function void keep_alive(int unsigned tile, int unsigned periods);
    realtime limit = $realtime + periods * period_ps[tile] * 1ps;
    if (limit > run_until[tile]) run_until[tile] = limit;
    ->wake[tile];
  endfunction

  // A restarted clock takes a phase of its own, unrelated to the core clock
  function int unsigned restart_delay_ps(int unsigned tile);
    restart_state[tile] = restart_state[tile] * 32'd1664525 + 32'd1013904223;
    return (restart_state[tile] >> 8) % period_ps[tile];
  endfunction

  // A stopped clock stays low from its next falling edge
  task run_tile(int unsigned tile);
    #(phase_ps[tile] * 1ps);
    forever begin
      int unsigned period = period_ps[tile];
      if (!wanted(tile)) begin
        while (!wanted(tile)) @(wake[tile]);
        #(restart_delay_ps(tile) * 1ps);
      end
      if (stopped[tile]) begin
        #(period * 1ps);
        continue;
      end
      vif.tile_clk[device][tile] = 1'b1;
      #((period / 2) * 1ps);
      vif.tile_clk[device][tile] = 1'b0;
      #((period - period / 2) * 1ps);
    end
  endtask

  // Reset releases of the capture controllers and of the core
  task watch_resets();
    bit [NUM_GROUPS-1:0] held = '1;
    bit                  core_held = 1'b1;
    forever begin
      bit [NUM_GROUPS-1:0] now_held;
      @(vif.func_rst_n[device] or vif.tile_rst_n[device] or vif.core_rst_n[device]);
      now_held = ~(vif.tile_rst_n[device] &{NUM_GROUPS{vif.func_rst_n[device]}});
      for (int g = 0; g < NUM_GROUPS; g++)
      if (held[g] && !now_held[g] || core_held && vif.core_rst_n[device] === 1'b1)
        keep_alive(g, RESET_PERIODS);
      held      = now_held;
      core_held = vif.core_rst_n[device] !== 1'b1;
    end
  endtask

  // Scan enable of a tile, at every change
  function void scan_enable(int unsigned tile, logic level);
    en_low[tile] = level !== 1'b1;
    if (en_low[tile])->wake[tile];
    else keep_alive(tile, TAIL_PERIODS);
  endfunction

  function void stop(int unsigned tile, bit value = 1'b1);
    stopped[tile] = value;
  endfunction

  function void hold_reset(int unsigned tile, bit value = 1'b1);
    vif.tile_rst_n[device][tile] = !value;
  endfunction

  // ---------------------------------------------------------------------------
  // Port events from the tile model
  // ---------------------------------------------------------------------------
  // The edges of a whole capture window are kept for the alignment check
  function void func_rise(int unsigned tile, realtime t);
    func_rises[tile].push_back(t);
    if (func_rises[tile].size() > FUNC_HISTORY && open_trains[tile] == 0)
      void'(func_rises[tile].pop_front());
  endfunction

  function void chan_rise(int unsigned chan, realtime t, bit scan_en);
    int unsigned tile = chan / GROUP_CHANS;
    if (scan_en !== 1'b0) return;
    if (open_train[chan] == null) begin
      open_train[chan]            = new();
      open_train[chan].device     = device;
      open_train[chan].chan       = chan;
      open_train[chan].tile       = tile;
      open_train[chan].period_ps  = period_ps[tile];
      open_train[chan].t_en_fall  = en_fall[tile];
      open_train[chan].low_before = last_fall[chan] >= 0.0 ? t - last_fall[chan] : -1.0ns;
      open_trains[tile]++;
    end
    open_train[chan].rises.push_back(t);
  endfunction

  function void chan_fall(int unsigned chan, realtime t);
    if (open_train[chan] != null && open_train[chan].falls.size() < open_train[chan].rises.size())
      open_train[chan].falls.push_back(t);
    last_fall[chan] = t;
  endfunction

  function void en_change(int unsigned tile, logic level, realtime t);
    if (level === 1'b0) begin
      en_fall[tile] = t;
      if (model != null)
        in_force[tile] = model.capture_q[tile].size() > 0 ? model.capture_q[tile].pop_front() :
            model.capture_setting();
      return;
    end
    for (int c = tile * GROUP_CHANS; c < (tile + 1) * GROUP_CHANS; c++) begin
      if (open_train[c] == null) continue;
      open_train[c].t_en_rise = t;
      check_train(open_train[c]);
      if (keep_trains) trains.push_back(open_train[c]);
      open_train[c] = null;
      open_trains[tile]--;
    end
  endfunction

  // A core reset ends every window without a verdict
  function void drop_open();
    foreach (open_train[c]) open_train[c] = null;
    foreach (open_trains[g]) open_trains[g] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Train checks
  // ---------------------------------------------------------------------------
  function void train_error(ppr_capture_train train, string msg);
    train_errors++;
    ppr_log::error(
        $sformatf(
        "D%0d channel %0d (tile %0d): capture train %s", device, train.chan, train.tile + 1, msg));
  endfunction

  function bit on_func_edge(int unsigned tile, realtime t);
    for (int i = 0; i < func_rises[tile].size(); i++)
    if (func_rises[tile][i] > t - TOLERANCE && func_rises[tile][i] < t + TOLERANCE) return 1'b1;
    return 1'b0;
  endfunction

  function void check_train(ppr_capture_train train);
    realtime period = train.period_ps * 1ps;
    realtime high   = (train.period_ps / 2) * 1ps;
    realtime low    = period - high;
    int unsigned n  = train.pulses();
    int unsigned pulses = in_force[train.tile].pulses;
    int unsigned space = in_force[train.tile].spacing;

    trains_checked++;
    ppr_log::checks++;
    if (train.falls.size() != n) begin
      train_error(train, $sformatf("still high when tile_scan_en rose"));
      return;
    end
    if (cov != null) cov.capture_train(n, space);

    // Without capture controllers the capture is one scan-clock pulse
    if (!has_capture) begin
      if (n != 1) train_error(train, $sformatf("of %0d pulses, expected one", n));
      if (train.falls[0] - train.rises[0] < CORE_PERIOD / 2 - TOLERANCE)
        train_error(train, $sformatf("pulse high for only %0.3f ns", train.falls[0] - train.rises[0]
                    ));
      return;
    end
    if (!check_func_timing) return;

    if (n != pulses && !count_waived[train.tile])
      train_error(train, $sformatf("of %0d pulses, expected %0d", n, pulses));
    for (int i = 0; i < n; i++) begin
      realtime width = train.falls[i] - train.rises[i];
      if (!on_func_edge(train.tile, train.rises[i]))
        train_error(train, $sformatf(
                    "pulse %0d rises at %0t, off the functional clock", i, train.rises[i]));
      if (width < high - TOLERANCE)
        train_error(train, $sformatf(
                    "pulse %0d high for %0.3f ns, functional high phase %0.3f ns", i, width, high));
      if (i + 1 < n) begin
        realtime gap = train.rises[i+1] - train.falls[i];
        realtime step = train.rises[i+1] - train.rises[i];
        if (gap < low - TOLERANCE)
          train_error(train, $sformatf(
                      "low for %0.3f ns after pulse %0d, functional low phase %0.3f ns", gap, i, low
                      ));
        if (step < space * period - TOLERANCE || step > space * period + TOLERANCE)
          train_error(train, $sformatf(
                      "pulses %0d and %0d %0.3f ns apart, expected %0d x %0.3f ns",
                      i,
                      i + 1,
                      step,
                      space,
                      period
                      ));
      end
    end
    if (train.low_before >= 0.0 && train.low_before < low - TOLERANCE)
      train_error(train, $sformatf("first pulse after only %0.3f ns low", train.low_before));
  endfunction
endclass
