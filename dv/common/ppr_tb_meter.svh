// =============================================================================
// ppr_tb_meter.svh : forwarding latency and RX buffer level
// =============================================================================

// -----------------------------------------------------------------------------
// Latency of forwarded blocks, in core cycles of the forwarding device
// -----------------------------------------------------------------------------
// The model pairs each forwarded packet on the output with its input packet,
// so blocks are paired by stream position. Blocks that pass while the device
// has an own response pending are kept apart, because the target of the
// specification does not cover them.
class ppr_latency_stats;
  longint unsigned measured;
  longint unsigned min_latency;
  longint unsigned max_latency;
  longint unsigned histogram[int];

  function new();
    clear();
  endfunction

  function void clear();
    histogram.delete();
    measured    = 0;
    min_latency = '1;
    max_latency = 0;
  endfunction

  function void add(longint unsigned latency);
    measured++;
    if (latency < min_latency) min_latency = latency;
    if (latency > max_latency) max_latency = latency;
    if (histogram.exists(int'(latency))) histogram[int'(latency)]++;
    else histogram[int'(latency)] = 1;
  endfunction

  function string sprint();
    string text = "";
    foreach (histogram[latency]) text = {text, $sformatf(" %0d:%0d", latency, histogram[latency])};
    return text;
  endfunction
endclass

class ppr_latency_meter;
  int               device;
  bit               enabled;
  longint unsigned  core_edges;
  ppr_latency_stats free;
  ppr_latency_stats busy;
  longint unsigned  packets;

  // With log_pairs set, the input time and departure edge of every paired
  // packet's first column
  bit               log_pairs;
  realtime          log_in     [$];
  longint unsigned  log_depart [$];
  bit               log_pending[$];

  function new(int device);
    this.device = device;
    free        = new();
    busy        = new();
  endfunction

  function void clear();
    free.clear();
    busy.clear();
    packets = 0;
  endfunction

  // Input stamps of the expected packet against the output stamps seen
  function void pair(ppr_rx_item in_item, ppr_rx_item out_item, bit pending);
    int unsigned count = in_item.arrive.size();
    // A packet closed with E and T after a CLEAR has no input stamps
    if (!enabled || count == 0) return;
    packets++;
    if (log_pairs && out_item.depart.size() > 0) begin
      log_in.push_back(in_item.t_start);
      log_depart.push_back(out_item.depart[0]);
      log_pending.push_back(pending);
    end
    if (out_item.depart.size() != count) begin
      ppr_log::error($sformatf(
                     "D%0d latency: %0d columns in, %0d out", device, count, out_item.depart.size()
                     ));
      return;
    end
    for (int k = 0; k < count; k++) begin
      longint unsigned latency;
      if (k > 0 && out_item.serial[k] == out_item.serial[k-1]) continue;
      latency = out_item.depart[k] - in_item.arrive[k];
      if (out_item.depart[k] < in_item.arrive[k]) begin
        ppr_log::error($sformatf("D%0d latency: a block left before it arrived", device));
        continue;
      end
      if (pending) busy.add(latency);
      else free.add(latency);
    end
  endfunction

  function void report();
    if (free.measured > 0) begin
      ppr_log::note($sformatf(
                    "D%0d forwarding latency histogram (cycles:blocks)%s", device, free.sprint()));
      ppr_log::measure($sformatf("forward_latency_min_d%0d", device), real'(free.min_latency),
                       "cycles");
      ppr_log::measure($sformatf("forward_latency_max_d%0d", device), real'(free.max_latency),
                       "cycles", $sformatf("<=%0d", FORWARD_LATENCY_MAX));
      ppr_log::measure($sformatf("forward_latency_spread_d%0d", device),
                       real'(free.max_latency - free.min_latency), "cycles", "<=1");
      ppr_log::measure($sformatf("forward_blocks_d%0d", device), real'(free.measured), "blocks");
    end
    if (busy.measured > 0) begin
      ppr_log::note(
          $sformatf(
          "D%0d forwarding latency with a response pending (cycles:blocks)%s", device, busy.sprint()
          ));
      ppr_log::measure($sformatf("forward_latency_pending_max_d%0d", device),
                       real'(busy.max_latency), "cycles");
      ppr_log::measure($sformatf("forward_blocks_pending_d%0d", device), real'(busy.measured),
                       "blocks");
    end
  endfunction

  function void check();
    ppr_log::check(free.measured > 0, $sformatf("D%0d: no forwarded block was measured", device));
    if (free.measured == 0) return;
    ppr_log::check(free.max_latency <= FORWARD_LATENCY_MAX, $sformatf(
                   "D%0d: forwarding latency reached %0d cycles", device, free.max_latency));
    ppr_log::check(free.max_latency - free.min_latency <= 1, $sformatf(
                   "D%0d: forwarding latency varied from %0d to %0d cycles",
                   device,
                   free.min_latency,
                   free.max_latency
                   ));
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
