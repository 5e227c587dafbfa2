// =============================================================================
// ppr_tb_chain.svh : behavioural scan chains of one device
// =============================================================================

typedef class ppr_scan_sb;

// -----------------------------------------------------------------------------
// One chain, bit 0 at the scan input
// -----------------------------------------------------------------------------
class ppr_chain;
  int unsigned length;
  bit          cells  [];
  int unsigned head;

  function new(int unsigned length = 8);
    resize(length);
  endfunction

  function void resize(int unsigned length);
    this.length = length < 1 ? 1 : length;
    cells       = new[this.length];
    head        = 0;
  endfunction

  function void randomize_cells();
    foreach (cells[i]) cells[i] = $urandom_range(1);
  endfunction

  function bit get(int unsigned index);
    return cells[(head+index)%length];
  endfunction

  function void set(int unsigned index, bit value);
    cells[(head+index)%length] = value;
  endfunction

  function bit scan_out();
    return get(length - 1);
  endfunction

  function void shift(bit value);
    head        = (head + length - 1) % length;
    cells[head] = value;
  endfunction

  // Capture loads the inverse of the contents, so that it can be observed
  function void capture();
    foreach (cells[i]) cells[i] = ~cells[i];
  endfunction

  function void copy_from(ppr_chain other);
    resize(other.length);
    for (int i = 0; i < length; i++) cells[i] = other.get(i);
  endfunction

  function bit same(ppr_chain other);
    if (other.length != length) return 1'b0;
    for (int i = 0; i < length; i++) if (get(i) != other.get(i)) return 1'b0;
    return 1'b1;
  endfunction

  function string sprint(int max_bits = 40);
    string text = "";
    for (int i = length - 1; i >= 0 && length - 1 - i < max_bits; i--)
    text = {text, get(i) ? "1" : "0"};
    return text;
  endfunction
endclass

// -----------------------------------------------------------------------------
// The 512 chains of one device and their event log
// -----------------------------------------------------------------------------
class ppr_chain_bank;
  int          device;
  ppr_chain    chains      [NUM_CHANS];
  ppr_chain    shadow      [NUM_CHANS];
  ppr_scan_sb  sb;
  longint      shifts;
  longint      captures;
  longint      updates;

  // Scan-out faults: shift indices, counted from arming, whose bit is inverted
  int unsigned fault_at    [NUM_CHANS] [$];
  int unsigned fault_shifts[NUM_CHANS];

  // Shift edges of one channel, for the scan-clock duty
  int          probe                        = -1;
  realtime     probe_times [        $];

  // Time from a channel clock edge to the new scan output, in ps
  int unsigned out_delay_ps[NUM_CHANS];

  function new(int device);
    this.device = device;
    foreach (chains[c]) begin
      chains[c] = new(8);
      shadow[c] = new(8);
    end
    out_delay_ps = '{default: SCAN_OUT_DELAY_MAX_PS};
  endfunction

  function void configure(int unsigned min_length, int unsigned max_length, bit random_cells);
    foreach (chains[c]) begin
      chains[c].resize($urandom_range(max_length, min_length));
      if (random_cells) chains[c].randomize_cells();
      shadow[c].copy_from(chains[c]);
    end
    draw_delays();
  endfunction

  // Output delays in steps of 256 ps across the port window, or every chain
  // at +SCAN_OUT_DELAY_PS. The draw runs on a stream of its own and leaves the
  // test's stream as it was, so the stimulus of a seed does not change.
  function void draw_delays();
    string       state = process::self().get_randstate();
    int unsigned fixed;
    int unsigned steps = SCAN_OUT_DELAY_MAX_PS / SCAN_OUT_DELAY_MIN_PS;
    process::self().srandom($urandom() ^ 32'h5CA7_0DE1 ^ device);
    foreach (out_delay_ps[c]) out_delay_ps[c] = SCAN_OUT_DELAY_MIN_PS * $urandom_range(steps, 1);
    process::self().set_randstate(state);
    if ($value$plusargs("SCAN_OUT_DELAY_PS=%d", fixed)) out_delay_ps = '{default: fixed};
  endfunction

  // Rising chan_clk: shift while scan enable is high, capture while low
  function bit clock(int unsigned chan, logic scan_in, logic scan_en);
    if (scan_en === 1'b0) begin
      captures++;
      chains[chan].capture();
      if (sb != null) sb.on_capture(chan);
    end else begin
      if ($isunknown(scan_in) || $isunknown(scan_en))
        ppr_log::error(
            $sformatf("D%0d channel %0d: unknown scan input or enable at a clock edge", device, chan
            ));
      shifts++;
      if (chan == probe) probe_times.push_back($realtime);
      chains[chan].shift(scan_in === 1'b1);
      if (sb != null) sb.on_shift(chan, scan_in === 1'b1);
      if (fault_at[chan].size() > 0) fault_shifts[chan]++;
    end
    return present(chan);
  endfunction

  // ---------------------------------------------------------------------------
  // Fault injection
  // ---------------------------------------------------------------------------
  // The bit presented for shift index of the channel's next shifts is inverted.
  // The chain contents stay intact. Index 0 takes effect at the next capture.
  function void inject_fault(int unsigned chan, int unsigned index);
    if (fault_at[chan].size() == 0) fault_shifts[chan] = 0;
    fault_at[chan].push_back(index);
  endfunction

  function bit present(int unsigned chan);
    bit value = chains[chan].scan_out();
    bit pending = 1'b0;
    for (int i = 0; i < fault_at[chan].size(); i++) begin
      if (fault_at[chan][i] == fault_shifts[chan]) value = ~value;
      if (fault_at[chan][i] >= fault_shifts[chan]) pending = 1'b1;
    end
    if (!pending) fault_at[chan].delete();
    return value;
  endfunction

  function void update(int unsigned group);
    updates++;
    for (int c = group * GROUP_CHANS; c < (group + 1) * GROUP_CHANS; c++)
    shadow[c].copy_from(chains[c]);
    if (sb != null) sb.on_update(group, this);
  endfunction
endclass
