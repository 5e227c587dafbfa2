// =============================================================================
// ppr_test_overlength.svh : packets over the length limit
// =============================================================================

// -----------------------------------------------------------------------------
// Packets seen on each link, passed on to the environment
// -----------------------------------------------------------------------------
class ppr_link_tee extends ppr_item_sink;
  ppr_item_sink next;
  ppr_rx_item   packets[NUM_LINKS][$];

  virtual function void put(int link, ppr_rx_item item);
    if (item.kind == RX_PKT) packets[link].push_back(item);
    next.put(link, item);
  endfunction

  function void clear();
    foreach (packets[l]) packets[l].delete();
  endfunction
endclass

// -----------------------------------------------------------------------------
// Forwarded packets over 1,032 columns pass whole, acted-on ones fail
// -----------------------------------------------------------------------------
class ppr_test_forward_overlength extends ppr_test;
  ppr_link_tee        tee;
  bit          [63:0] status      [NUM_DEVICES];
  int unsigned        long_base   [NUM_DEVICES];
  int unsigned        discard_base[NUM_DEVICES];

  function new(string name);
    super.new(name);
    want_ring  = 1'b1;
    min_checks = 80;
  endfunction

  // ---------------------------------------------------------------------------
  // Packets of a given length from S to T
  // ---------------------------------------------------------------------------
  function ppr_pkt_scan long_scan(bit [7:0] code, int unsigned length);
    ppr_pkt_scan pkt = ppr_pkt_scan::make(1, 4'b0010, 64, length - 5);
    pkt.code    = code;
    pkt.cols[0] = pkt.s_col(pkt.id, pkt.flags);
    return pkt;
  endfunction

  function ppr_pkt_chsel long_chsel(int unsigned length);
    ppr_pkt_chsel pkt = ppr_pkt_chsel::make(2, '{16'h0003, 16'h0005});
    while (pkt.cols.size() + 2 < length) pkt.cols.push_back($urandom());
    return pkt;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task read_all();
    for (int d = 0; d < env.ndev; d++) begin
      read_status(d, status[d]);
      long_base[d]    = env.models[d].long_forwards;
      discard_base[d] = env.models[d].discards;
    end
  endtask

  // FORMAT_ERRORS and DISCARDS of every device against the last reading
  task check_counts(string what, int unsigned format_low[$], int unsigned format_high[$],
                    int unsigned discards_added[$]);
    bit [63:0] now;
    for (int d = 0; d < env.ndev; d++) begin
      bit [7:0] formats;
      bit [7:0] discards;
      read_status(d, now);
      formats  = now[23:16] - status[d][23:16];
      discards = now[31:24] - status[d][31:24];
      ppr_log::check(formats >= format_low[d] && formats <= format_high[d], $sformatf(
                     "%s: D%0d counted %0d format errors, expected %0d to %0d",
                     what,
                     d,
                     formats,
                     format_low[d],
                     format_high[d]
                     ));
      if (format_low[d] != format_high[d])
        ppr_log::note($sformatf("%s: D%0d counted %0d format errors", what, d, formats));
      ppr_log::check(
          discards == discards_added[d], $sformatf(
          "%s: D%0d counted %0d discards, expected %0d", what, d, discards, discards_added[d]));
      ppr_log::check(env.models[d].discards - discard_base[d] == discards_added[d], $sformatf(
                     "%s: the model of D%0d discarded %0d packets, expected %0d",
                     what,
                     d,
                     env.models[d].discards - discard_base[d],
                     discards_added[d]
                     ));
    end
  endtask

  // Links first to last carry exactly the packets sent, column for column.
  // The check does not use the model.
  function void check_passed(int unsigned first, int unsigned last, ppr_pkt sent[$], string what);
    for (int l = first; l <= last; l++) begin
      ppr_log::check(tee.packets[l].size() == sent.size(), $sformatf(
                     "%s: link %0d carried %0d packets, expected %0d",
                     what,
                     l,
                     tee.packets[l].size(),
                     sent.size()
                     ));
      foreach (sent[i]) begin
        col_t cols[$];
        ppr_rx_item item;
        bit same;
        if (i >= tee.packets[l].size()) break;
        item = tee.packets[l][i];
        sent[i].link_columns(cols);
        void'(cols.pop_back());
        same = item.cols.size() == cols.size() && !item.cut;
        foreach (cols[k]) if (same && item.cols[k] != cols[k]) same = 1'b0;
        ppr_log::check(same, $sformatf(
                       "%s: link %0d packet %0d arrived as %0d columns%s, sent %0d",
                       what,
                       l,
                       i,
                       item.cols.size() + 1,
                       item.cut ? " (cut)" : "",
                       cols.size() + 1
                       ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Every device deselected: each packet passes every hop
  task all_deselected();
    ppr_pkt      sent         [$];
    int unsigned format_low   [$];
    int unsigned format_high  [$];
    int unsigned discard_added[$];
    ppr_pkt      none         [$];
    bit          forward;

    forward = CFG_BUILD.has_forward;
    send(target_pkt(16'h0009));
    quiet();
    read_all();
    tee.clear();

    sent.push_back(long_scan(CMD_SCAN, 1100));
    sent.push_back(long_chsel(1064));
    sent.push_back(long_scan(RSP_SCANR, 1040));
    sent.push_back(long_scan(CMD_SCAN, 1032));
    sent.push_back(long_scan(CMD_SCAN, 1033));
    foreach (sent[i]) send(sent[i]);
    quiet();

    if (forward) check_passed(1, env.last_link(), sent, "deselected");
    else check_passed(1, 1, none, "deselected, no forwarding");
    for (int d = 0; d < env.ndev; d++) begin
      format_low.push_back(4);
      format_high.push_back(4);
      discard_added.push_back(forward ? 0 : 5);
      if (forward)
        ppr_log::check(env.models[d].long_forwards - long_base[d] == 4, $sformatf(
                       "the model of D%0d forwarded %0d packets over the limit, expected 4",
                       d,
                       env.models[d].long_forwards - long_base[d]
                       ));
    end
    check_counts("deselected", format_low, format_high, discard_added);
  endtask

  // The chain passes a SCAN to the last device and returns its SCANR
  task chain_works(int dev, string what);
    int unsigned base_count;
    target(dev);
    base_count = responses(dev);
    send(chsel(dev, 1, '{16'h0011}));
    send(scan(dev, 1, 4'b0010, 9));
    send(scan(dev, 1, 4'b0111, 14));
    quiet();
    ppr_log::check(responses(dev) == base_count + 3, $sformatf(
                   "%s: D%0d returned %0d of 3 responses", what, dev, responses(dev) - base_count));
  endtask

  // An over-length SCAN that the selected device acts on fails at its
  // 1,033rd column, while a response of the same length passes every device
  task selected_fails(int dev);
    ppr_pkt             sent         [$];
    ppr_pkt             response     [$];
    int unsigned        format_low   [$];
    int unsigned        format_high  [$];
    int unsigned        discard_added[$];
    ppr_pkt             none         [$];
    int unsigned        holds;
    int unsigned        words;
    int unsigned        base_count;
    longint             shifts;
    bit                 forward;
    bit          [63:0] now;

    forward = CFG_BUILD.has_forward;
    target(dev);
    send(chsel(dev, 1, '{16'h0003}));
    quiet();
    base_count = responses(dev);
    holds      = env.models[dev].holds;
    words      = env.mons[dev+1].error_words;
    shifts     = env.sbs[dev].shifts_checked;
    read_all();
    tee.clear();

    sent.push_back(long_scan(RSP_SCANR, 1040));
    sent.push_back(long_scan(CMD_SCAN, 1100));
    response.push_back(sent[0]);
    foreach (sent[i]) send(sent[i]);
    quiet();

    // The devices ahead of the target pass both, and nothing of the failed
    // SCAN leaves the target
    if (forward) begin
      check_passed(1, dev, sent, "ahead of the target");
      check_passed(dev + 1, env.last_link(), response, "behind the target");
    end else begin
      check_passed(1, 1, none, "target without forwarding");
    end
    for (int d = 0; d < env.ndev; d++) begin
      int unsigned count = d <= dev ? 2 : 1;
      format_low.push_back(count);
      format_high.push_back(count);
      discard_added.push_back(forward ? 0 : 1);
    end
    check_counts("target fails", format_low, format_high, discard_added);

    // Error hold: one ERROR word, no response, nothing shifted
    ppr_log::check(env.models[dev].holds == holds + 1, "the model did not enter error hold");
    ppr_log::check(
        env.mons[dev+1].error_words == words + 1, $sformatf(
        "D%0d sent %0d ERROR words for the failed packet", dev, env.mons[dev+1].error_words - words
        ));
    read_status(dev, now);
    ppr_log::check(now[48], $sformatf("D%0d: ERROR_HOLD clear after the failed packet", dev));
    send(scan(dev, 1, 4'b0011, 6));
    quiet();
    ppr_log::check(responses(dev) == base_count, "a response left in error hold");
    ppr_log::check(env.sbs[dev].shifts_checked == shifts, "a failed or held SCAN shifted");

    // CLEAR ends the hold
    env.ate.send_link(LINK_CLEAR);
    send(scan(dev, 1, 4'b0111, 6));
    quiet();
    ppr_log::check(responses(dev) == base_count + 1, "no SCANR after CLEAR");
    read_status(dev, now);
    ppr_log::check(!now[48], $sformatf("D%0d: ERROR_HOLD set after CLEAR", dev));
  endtask

  virtual task body();
    int last = env.ndev - 1;
    tee      = new();
    tee.next = env;
    foreach (env.mons[l]) env.mons[l].sink = tee;

    enumerate();
    all_deselected();
    chain_works(last, "after forwarding");
    selected_fails(env.ndev > 1 ? 1 : 0);
    chain_works(last, "after the failed packet");
    chain_works(0, "after the failed packet");
  endtask
endclass
