// =============================================================================
// ppr_tb_meter.svh : forwarding latency and RX buffer level
// =============================================================================

// -----------------------------------------------------------------------------
// Latency of forwarded blocks, in core cycles of the forwarding device
// -----------------------------------------------------------------------------
class ppr_latency_meter;
  localparam longint unsigned STALE_CYCLES = 4096;

  int              device;
  bit              enabled;
  longint unsigned core_edges;
  longint unsigned arrivals[bit    [65:0]][$];
  longint unsigned measured;
  longint unsigned min_latency;
  longint unsigned max_latency;
  longint unsigned histogram[int];

  function new(int device);
    this.device = device;
    clear();
  endfunction

  function void clear();
    arrivals.delete();
    histogram.delete();
    measured    = 0;
    min_latency = '1;
    max_latency = 0;
  endfunction

  function void arrive(bit [65:0] tag);
    if (enabled) arrivals[tag].push_back(core_edges);
  endfunction

  function void depart(bit [65:0] tag);
    longint unsigned latency;
    if (!enabled || !arrivals.exists(tag)) return;
    // Blocks of packets acted on stay behind; an old one with the same contents is no match
    while (arrivals[tag].size() > 1 && core_edges - arrivals[tag][0] > STALE_CYCLES)
    void'(arrivals[tag].pop_front());
    if (core_edges - arrivals[tag][0] > STALE_CYCLES) begin
      arrivals.delete(tag);
      return;
    end
    latency = core_edges - arrivals[tag].pop_front();
    if (arrivals[tag].size() == 0) arrivals.delete(tag);
    measured++;
    if (latency < min_latency) min_latency = latency;
    if (latency > max_latency) max_latency = latency;
    if (histogram.exists(int'(latency))) histogram[int'(latency)]++;
    else histogram[int'(latency)] = 1;
  endfunction

  function longint unsigned unmatched();
    longint unsigned count = 0;
    foreach (arrivals[tag]) count += arrivals[tag].size();
    return count;
  endfunction

  function void report();
    string text = "";
    if (measured == 0) return;
    foreach (histogram[latency]) text = {text, $sformatf(" %0d:%0d", latency, histogram[latency])};
    ppr_log::note($sformatf("D%0d forwarding latency histogram (cycles:blocks)%s", device, text));
    ppr_log::measure($sformatf("forward_latency_min_d%0d", device), real'(min_latency), "cycles");
    ppr_log::measure($sformatf("forward_latency_max_d%0d", device), real'(max_latency), "cycles");
    ppr_log::measure($sformatf("forward_blocks_d%0d", device), real'(measured), "blocks");
  endfunction

  function void check(bit every_block);
    ppr_log::check(measured > 0, $sformatf("D%0d: no forwarded block was measured", device));
    if (measured == 0) return;
    ppr_log::check(max_latency <= FORWARD_LATENCY_MAX, $sformatf(
                   "D%0d: forwarding latency reached %0d cycles", device, max_latency));
    ppr_log::check(
        max_latency - min_latency <= 1, $sformatf(
        "D%0d: forwarding latency varied from %0d to %0d cycles", device, min_latency, max_latency
        ));
    if (every_block)
      ppr_log::check(unmatched() == 0, $sformatf(
                     "D%0d: %0d received blocks never left the device", device, unmatched()));
  endfunction
endclass

// -----------------------------------------------------------------------------
// RX buffer level inferred from the outside
// -----------------------------------------------------------------------------
// The anchor estimate starts from the XOFF level when the device sends XOFF and
// adds the record words that arrive after it, less the words the scan engine
// consumes. The balance estimate is everything received less everything
// consumed less a full prefetch FIFO.
class ppr_level_meter;
  int          device;
  ppr_link_rx  in_mon;
  ppr_scan_sb  sb;
  bit          enabled;
  bit          anchored;
  longint      cols_anchor;
  longint      shifts_anchor;
  longint      cols_start;
  longint      shifts_start;
  real         peak_anchor;
  real         peak_balance;
  real         level_at_xon;
  int unsigned xoffs;
  int unsigned xons;

  function new(int device);
    this.device = device;
  endfunction

  function void start();
    enabled      = 1'b1;
    anchored     = 1'b0;
    cols_start   = in_mon.record_cols;
    shifts_start = sb.shift_events;
    peak_anchor  = 0.0;
    peak_balance = 0.0;
    level_at_xon = -1.0;
    xoffs        = 0;
    xons         = 0;
  endfunction

  function real anchor_level();
    real cols = real'(longint'(in_mon.record_cols) - cols_anchor);
    real used = real'(longint'(sb.shift_events) - shifts_anchor) / real'(COL_BITS);
    return real'(CFG_BUILD.rx_buffer_words - CFG_BUILD.xoff_free_words + 1) + (cols - used) / 8.0;
  endfunction

  function real balance_level();
    real cols = real'(longint'(in_mon.record_cols) - cols_start);
    real used = real'(longint'(sb.shift_events) - shifts_start) / real'(COL_BITS);
    real level = (cols - used) / 8.0 - real'(CFG_BUILD.prefetch_words);
    return level < 0.0 ? 0.0 : level;
  endfunction

  function void on_flow(link_e state);
    if (!enabled) return;
    if (state == LINK_XOFF) begin
      xoffs++;
      if (!anchored) begin
        anchored      = 1'b1;
        cols_anchor   = in_mon.record_cols;
        shifts_anchor = sb.shift_events;
      end
    end else if (state == LINK_XON) begin
      xons++;
      if (anchored && level_at_xon < 0.0) level_at_xon = anchor_level();
      anchored = 1'b0;
    end
  endfunction

  function void sample ();
    real level;
    if (!enabled) return;
    level = balance_level();
    if (level > peak_balance) peak_balance = level;
    if (anchored) begin
      level = anchor_level();
      if (level > peak_anchor) peak_anchor = level;
    end
  endfunction
endclass
