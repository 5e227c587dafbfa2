// =============================================================================
// ppr_test_xoff_wait.svh : forwarded packets that wait under the RX XOFF
// =============================================================================

// -----------------------------------------------------------------------------
// Items of one link, kept in order of arrival
// -----------------------------------------------------------------------------
class ppr_item_tee extends ppr_item_sink;
  ppr_item_sink next;
  int           link;
  ppr_rx_item   items[$];

  virtual function void put(int link, ppr_rx_item item);
    if (link == this.link) items.push_back(item);
    next.put(link, item);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
class ppr_test_xoff_wait_base extends ppr_test_script;
  bit [15:0] id;
  int unsigned scans;
  int unsigned answered;

  function new(string name);
    super.new(name);
  endfunction

  function bit x1();
    return env.ate.lanes == 1;
  endfunction

  // Cycles from a flow word at the device input to its effect on the output
  function realtime margin();
    return (64 + env.lanes[1][0].latency_ticks()) * CORE_PERIOD;
  endfunction

  // SCANs back to back until XOFF reaches the ATE, which then stops obeying it
  task fill_to_xoff(bit [7:0] group, int unsigned max_shifts);
    int unsigned waited;
    for (waited = 0; waited < 200000 && env.ate.rx_flow != LINK_XOFF; waited++) begin
      if (env.ate.queue.size() < 2) begin
        send(scan(0, group, 4'b0010, $urandom_range(max_shifts, 1)));
        scans++;
      end
      @(posedge vif.ate_clk);
    end
    ppr_log::check(env.ate.rx_flow == LINK_XOFF, $sformatf("no XOFF after %0d SCANs", scans));
    env.ate.obey_xoff = 1'b0;
    scans -= env.ate.queue.size();
    env.ate.flush();
    while (env.ate.busy()) @(posedge vif.ate_clk);
    ppr_log::note($sformatf("XOFF after %0d SCANs", scans));
  endtask

  // Own responses that start in (from, to)
  function int unsigned starts_between(realtime from, realtime to);
    int unsigned count;
    foreach (env.models[0].resp_starts[i])
    if (env.models[0].resp_starts[i] > from && env.models[0].resp_starts[i] < to) count++;
    return count;
  endfunction

  // First own response start after t, or -1
  function realtime first_start_after(realtime t);
    foreach (env.models[0].resp_starts[i])
    if (env.models[0].resp_starts[i] > t) return env.models[0].resp_starts[i];
    return -1.0;
  endfunction

  // Arrival of the last flow word of the given state at the device input
  function realtime last_in_flow(link_e state);
    ppr_ref_device model = env.models[0];
    for (int i = model.in_flow_times.size() - 1; i >= 0; i--)
    if (model.in_flow_states[i] == state) return model.in_flow_times[i];
    return -1.0;
  endfunction

  task final_status();
    bit [63:0] status;
    read_status(0, status);
    ppr_log::check(status_byte(status, 5) == 0, $sformatf("OVERFLOWS is %0d", status_byte(status, 5)
                   ));
    ppr_log::check(!status[48], "D0 in error hold");
    ppr_log::check(env.models[0].holds == 0, "the model entered error hold");
  endtask
endclass

// -----------------------------------------------------------------------------
// Received XON while a TARGET waits in the forward FIFO
// -----------------------------------------------------------------------------
// The RX buffer asks for XOFF, the ATE sends XOFF of its own and then the
// first word of a TARGET to the device's own ID, which waits because its T is
// missing. The XON that follows inside the TARGET must reach the device at
// once. The ATE sends the T only after XON has come back.
class ppr_test_xoff_received_hold extends ppr_test_xoff_wait_base;
  int unsigned xon_delay;

  function new(string name);
    super.new(name);
    min_checks = 100;
    max_cycles = 200_000;
  endfunction

  virtual function void configure();
    super.configure();
    xon_delay = $urandom_range(6000, 2000);
    void'($value$plusargs("XON_DELAY=%d", xon_delay));
  endfunction

  virtual task body();
    ppr_item_tee     tee = new();
    ppr_pkt_ident    tgt;
    col_t            cols                  [$];
    col_t            word                  [$];
    realtime         t_off_in;
    realtime         t_on_in;
    realtime         t_first;
    realtime         t_forward;
    int unsigned     forwards;
    int unsigned     extra;
    longint unsigned waited;
    ppr_ref_device   model = env.models[0];

    id = 16'($urandom_range(16'hFFFE, 1));
    send(config_pkt(id));
    quiet();
    send(target_pkt(id));
    quiet();
    send(chsel(0, 9, '{16'h5A5A}));
    quiet();
    answered = responses(0);
    forwards = model.forwards_seen;
    fill_to_xoff(9, 100);

    // XOFF of the ATE, then the first word of the TARGET: P x 6, S, CRC
    tgt = target_pkt(id);
    packet_columns(tgt, cols);
    script_link(LINK_XOFF);
    repeat (6) word.push_back(p_col());
    word.push_back(cols[0]);
    word.push_back(cols[1]);
    script_word(word);
    tee.next = env;
    tee.link = 1;
    env.mons[1].sink = tee;
    play();
    drain();

    // XON inside the TARGET, some thousands of cycles later
    env.wait_cycles(xon_delay);
    script_link(LINK_XON);
    play();
    drain();
    ppr_log::note($sformatf("XON sent %0d cycles after the TARGET's first word", xon_delay));

    // A hang here ends at the cycle watchdog
    for (waited = 0; env.ate.rx_flow != LINK_XON; waited++) begin
      if (waited == 50000)
        ppr_log::note($sformatf(
                      "still XOFF on TX, %0d of %0d SCANRs back, last response start at %0t",
                      responses(
                          0
                      ) - answered,
                      scans,
                      model.resp_starts.size() > 0 ? model.resp_starts[$] : 0.0
                      ));
      @(posedge vif.ate_clk);
    end
    ppr_log::note($sformatf("XON on TX %0d cycles after the received XON was sent", waited));

    // The T, then more SCANs and a RESET
    word.delete();
    word.push_back(cols[2]);
    script_word(word);
    play();
    env.ate.obey_xoff = 1'b1;
    extra = $urandom_range(12, 4);
    for (int i = 0; i < extra; i++) send(scan(0, 9, 4'b0010, $urandom_range(100, 1)));
    send(reset_pkt(RESET_TYPE_TMS));
    quiet();
    env.mons[1].sink = env;

    ppr_log::check(responses(0) == answered + scans + 1 + extra + 1, $sformatf(
                   "D0 returned %0d responses for %0d SCANs, a TARGET, %0d SCANs and a RESET",
                   responses(
                       0
                   ) - answered,
                   scans,
                   extra
                   ));

    // Received state at its arrival
    t_off_in = last_in_flow(LINK_XOFF);
    t_on_in  = last_in_flow(LINK_XON);
    ppr_log::check(t_off_in > 0.0 && t_on_in > t_off_in, "D0 never received the XOFF and the XON");
    ppr_log::check(starts_between(t_off_in + margin(), t_on_in) == 0, $sformatf(
                   "D0 started %0d responses with the received state XOFF",
                   starts_between(
                       t_off_in + margin(), t_on_in
                   )
                   ));
    t_first = first_start_after(t_on_in);
    ppr_log::check(t_first > 0.0 && t_first <= t_on_in + margin(), $sformatf(
                   "first response %0.0f cycles after the received XON, at most %0.0f expected",
                   t_first > 0.0 ? (t_first - t_on_in) / CORE_PERIOD : -1.0,
                   margin() / CORE_PERIOD
                   ));

    // The forwarded TARGET, unchanged and behind own responses
    if (CFG_BUILD.has_forward) begin
      t_forward = -1.0;
      foreach (tee.items[i])
      if (tee.items[i].kind == RX_PKT && tee.items[i].code() == CMD_TARGET) begin
        t_forward = tee.items[i].t_start;
        ppr_log::check(
            tee.items[i].good && tee.items[i].cols.size() == 2
                         && tee.items[i].cols[0] == cols[0] && tee.items[i].cols[1] == cols[1],
            "the forwarded TARGET is not intact");
      end
      ppr_log::check(model.forwards_seen == forwards + 1, $sformatf(
                     "D0 forwarded %0d packets, the TARGET expected", model.forwards_seen - forwards
                     ));
      ppr_log::check(t_forward > 0.0 && t_first > 0.0 && t_first < t_forward,
                     "the forwarded TARGET left ahead of the own responses after XON");
    end
    final_status();
  endtask
endclass

// -----------------------------------------------------------------------------
// Forwarded packet cut by an S while the RX buffer asks for XOFF
// -----------------------------------------------------------------------------
// A SCAN whose SCANR fills 129 words runs while short SCANs fill the RX buffer
// up to XOFF. The ATE then sends a forwarded response P1 of 128 words (119 in
// x1) without a T and a word whose column CUT holds the S of a forwarded
// response P2, and stops inside P2. P1 waits until the long SCANR is complete
// and lacks room, so it starts on TX under the XOFF. In x1 the ATE cannot
// send that much within its reaction after seeing XOFF, so a first round
// counts the SCANs that bring XOFF and the second sends P1 right behind a few
// fewer (LEAD cycles of them).
//
// With DRAIN set (x4 only), the long SCANR completes while P1 waits, so P1
// leaves on TX before the cut word arrives. Two rounds time the long SCANR
// from XOFF and set the delay of the short SCANs to match. The ATE
// sends IDLE after P1 until the word before the cut has left on TX, so the
// close in place of P1's last columns is no longer possible.
class ppr_test_xoff_split_close extends ppr_test_xoff_wait_base;
  localparam int unsigned LONG_CYCLES = 4096;

  typedef enum {
    CLOSE_NONE,
    CLOSE_IN_PLACE,
    CLOSE_AT_CUT,
    CLOSE_BAD
  } close_e;

  int unsigned cut;
  int unsigned p1_words;
  int unsigned lead_cycles;
  bit          drain_p1;
  int unsigned long_after;

  function new(string name);
    super.new(name);
    min_checks = 100;
    max_cycles = 250_000;
  endfunction

  virtual function void configure();
    super.configure();
    cut = $urandom_range(1);
    void'($value$plusargs("CUT=%d", cut));
    void'($value$plusargs("DRAIN=%d", drain_p1));
    long_after = 270;
    void'($value$plusargs("LONG_AFTER=%d", long_after));
  endfunction

  // P1 and the cut word fill 129 words of the forward FIFO where the ATE has
  // time for it, and 120 in x1, one more than the long SCANR leaves room for
  virtual function void configure_lanes();
    super.configure_lanes();
    p1_words    = link_lanes == 1 ? 119 : 128;
    lead_cycles = link_lanes == 1 ? 28 : 0;
    void'($value$plusargs("P1_WORDS=%d", p1_words));
    void'($value$plusargs("LEAD=%d", lead_cycles));
  endfunction

  function ppr_pkt_scan long_scan();
    return scan(0, 9, 4'b0010, LONG_CYCLES);
  endfunction

  function ppr_pkt_scan short_scan();
    return scan(0, 9, 4'b0010, 4);
  endfunction

  function bit [31:0] s_data(bit [7:0] code);
    return {8'($urandom()), 8'($urandom()), code, CHAR_SOP};
  endfunction

  function void script_idle();
    script_link(LINK_IDLE);
  endfunction

  // Short SCANs until XOFF reaches the ATE, which obeys it; returns how many
  // the device had received when XOFF left it
  task calibrate(ppr_item_tee tee, output int unsigned count);
    realtime     t_x;
    int unsigned sent;
    send(long_scan());
    while (env.ate.busy()) @(posedge vif.ate_clk);
    tee.items.delete();
    while (env.ate.rx_flow != LINK_XOFF) begin
      if (env.ate.queue.size() < 2) begin
        send(short_scan());
        sent++;
      end
      @(posedge vif.ate_clk);
    end
    t_x = env.ate.t_flow - lead_cycles * CORE_PERIOD;
    sent -= env.ate.queue.size();
    env.ate.flush();
    count = 0;
    foreach (tee.items[i])
      if (tee.items[i].kind == RX_PKT && tee.items[i].code() == CMD_SCAN && tee.items[i].t_end <= t_x)
        count++;
    ppr_log::note($sformatf(
                  "first round: XOFF after %0d short SCANs, %0d received by then", sent, count));
    quiet();
  endtask

  // One round with the short SCANs DELAY cycles behind the long SCAN. The
  // long SCANR starts on TX at once when complete, so the delay moves by its
  // distance from LONG_AFTER cycles after XOFF at the ATE.
  task calibrate_drain(ppr_item_tee tee, int round, inout int unsigned delay);
    realtime t_x;
    realtime t_long = -1.0;
    int      cycles;
    int      next;
    send(long_scan());
    while (env.ate.busy()) @(posedge vif.ate_clk);
    tee.items.delete();
    env.wait_cycles(delay);
    while (env.ate.rx_flow != LINK_XOFF) begin
      if (env.ate.queue.size() < 2) send(short_scan());
      @(posedge vif.ate_clk);
    end
    t_x = env.ate.t_flow;
    env.ate.flush();
    quiet();
    foreach (tee.items[i])
      if (tee.items[i].kind == RX_PKT && tee.items[i].good && tee.items[i].code() == RSP_SCANR
        && tee.items[i].cols.size() > 1000 && t_long < 0.0)
        t_long = tee.items[i].t_start;
    ppr_log::check(t_long > 0.0, $sformatf("round %0d: the long SCANR never left on TX", round));
    cycles = int'((t_long - t_x) / CORE_PERIOD);
    next   = int'(delay) + cycles - int'(long_after);
    ppr_log::note($sformatf(
                  "round %0d: short SCANs %0d cycles late, the long SCANR %0d cycles after XOFF",
                  round,
                  delay,
                  cycles
                  ));
    delay = next > 0 ? next : 0;
    tee.items.delete();
  endtask

  // IDLE from the ATE until the word before the cut has left on TX, or up to
  // the end of the reaction; returns whether it left in time
  task wait_p1_out(ppr_link_rx mon, ref col_t p1[$], output bit left, output realtime t_left);
    realtime     deadline = env.ate.t_flow + (ATE_REACTION_CYCLES - 8) * CORE_PERIOD;
    int          from = 0;
    int          at = -1;
    int unsigned last = p1_words * WORD_COLS - 1;
    left = 1'b0;
    while (!left && $realtime < deadline) begin
      for (; at < 0 && from < mon.col_log.size(); from ++)
      if (mon.col_log[from] == p1[0]) at = from;
      if (at >= 0)
        for (; !left && from < mon.col_log.size(); from ++)
        if (from >= at + last && mon.col_log[from] == p1[last]) left = 1'b1;
      if (!left) @(posedge vif.ate_clk);
    end
    t_left = $realtime;
    if (at < 0) ppr_log::note("P1 had not started on TX by the end of the ATE's reaction");
  endtask

  virtual task body();
    ppr_item_tee            in_tee = new();
    ppr_item_tee            out_tee = new();
    ppr_link_rx             mon = env.mons[1];
    col_t                   p1                [$];
    col_t                   p2                [$];
    col_t                   word              [$];
    ppr_pkt                 resp2;
    int unsigned            count;
    int unsigned            delay;
    int unsigned            short_scans;
    int unsigned            extra;
    longint unsigned        waited;
    realtime                t_x;
    realtime                t_stop;
    realtime                t_left;
    bit                     left;
    close_e                 close;
    bit              [63:0] earlier;

    if (!CFG_BUILD.has_forward) begin
      ppr_log::error("the build forwards nothing, so P1 and P2 cannot pass");
      return;
    end
    if (drain_p1 && env.ate.lanes < 4) begin
      ppr_log::error(
          "DRAIN needs x4, in x1 and x2 P1 cannot fill the forward FIFO and drain within the reaction");
      return;
    end
    id = 16'($urandom_range(16'hFFFE, 1));
    send(config_pkt(id));
    quiet();
    send(target_pkt(id));
    quiet();
    send(chsel(0, 9, '{16'h5A5A}));
    quiet();
    in_tee.next = env;
    in_tee.link = 0;
    env.mons[0].sink = in_tee;
    out_tee.next = env;
    out_tee.link = 1;
    mon.sink = out_tee;
    if (x1()) calibrate(in_tee, count);
    else if (drain_p1) begin
      delay = 0;
      calibrate_drain(out_tee, 1, delay);
      calibrate_drain(out_tee, 2, delay);
      ppr_log::note($sformatf("last round: short SCANs %0d cycles late", delay));
    end
    read_status(0, earlier);
    answered = responses(0);

    // P1 of whole words, P2 a response of five words. An S in column 1 can
    // follow only T, P or E in its block, so there P1 ends in an E column.
    p1.push_back(make_col(COL_S, s_data(RSP_SCANR)));
    while (p1.size() < p1_words * WORD_COLS) p1.push_back(d_col($urandom()));
    if (cut == 1) p1.push_back(make_col(COL_E, COL_DATA_E));
    // ID 0xA5 keeps P2's S apart from the own SCANRs to group 9
    resp2 = ppr_pkt_scan::make(8'hA5, 4'b0010, 128, 32);
    resp2.code = RSP_SCANR;
    resp2.cols[0][15:8] = RSP_SCANR;
    packet_columns(resp2, p2);

    // Long SCAN, then short ones up to XOFF
    out_tee.items.delete();
    mon.col_log.delete();
    mon.col_slot.delete();
    mon.log_cols = 1'b1;
    send(long_scan());
    while (env.ate.busy()) @(posedge vif.ate_clk);
    if (drain_p1) env.wait_cycles(delay);
    env.ate.obey_xoff = 1'b0;
    if (x1()) begin
      repeat (count) send(short_scan());
      short_scans = count;
    end else begin
      while (env.ate.rx_flow != LINK_XOFF) begin
        if (env.ate.queue.size() < 2) begin
          send(short_scan());
          short_scans++;
        end
        @(posedge vif.ate_clk);
      end
      short_scans -= env.ate.queue.size();
      env.ate.flush();
    end

    // P1 without its T, the cut word, and an IDLE set every 64 words
    script_idle();
    for (int w = 0; w < p1_words; w++) begin
      word.delete();
      for (int c = 0; c < WORD_COLS; c++) word.push_back(p1[w*WORD_COLS+c]);
      script_word(word);
      if (w % 64 == 63) script_idle();
    end
    play();
    if (drain_p1) begin
      wait_p1_out(mon, p1, left, t_left);
      ppr_log::note($sformatf(
                    "the word before the cut %s on TX %0.0f cycles after XOFF reached the ATE",
                    left ? "left" : "had not left",
                    (t_left - env.ate.t_flow) / CORE_PERIOD
                    ));
    end
    word.delete();
    if (cut == 1) word.push_back(p1[$]);
    for (int c = 0; word.size() < WORD_COLS; c++) word.push_back(p2[c]);
    script_word(word);
    play();
    drain();
    t_stop = $realtime;
    ppr_log::note($sformatf(
                  "%0d short SCANs, P1 of %0d columns, cut in column %0d%s",
                  short_scans,
                  p1.size(),
                  cut,
                  drain_p1 ? ", P1 drained first" : ""
                  ));

    // The ATE kept within its reaction to XOFF
    for (waited = 0; waited < 20000 && env.ate.rx_flow != LINK_XOFF; waited++)
      @(posedge vif.ate_clk);
    t_x = env.ate.t_flow;
    ppr_log::check(env.ate.rx_flow == LINK_XOFF, "no XOFF reached the ATE");
    ppr_log::note($sformatf(
                  "the ATE stopped %0.0f cycles after XOFF reached it", (t_stop - t_x) / CORE_PERIOD
                  ));
    ppr_log::check(t_stop - t_x <= ATE_REACTION_CYCLES * CORE_PERIOD, $sformatf(
                   "the ATE sent for %0.0f cycles after XOFF, more than its reaction of %0d",
                   (t_stop - t_x) / CORE_PERIOD,
                   ATE_REACTION_CYCLES
                   ));

    // A hang here ends at the cycle watchdog
    for (waited = 0; env.ate.rx_flow != LINK_XON; waited++) begin
      if (waited == 100000)
        ppr_log::note($sformatf(
                      "still XOFF on TX, %0d responses back, %0d columns on TX since the long SCAN",
                      responses(
                          0
                      ) - answered,
                      mon.col_log.size()
                      ));
      @(posedge vif.ate_clk);
    end
    ppr_log::note($sformatf("XON on TX %0d cycles after the ATE stopped", waited));

    // The rest of P2, more SCANs and a RESET
    word.delete();
    for (int c = WORD_COLS - cut; c < p2.size(); c++) word.push_back(p2[c]);
    script_words(word);
    play();
    env.ate.obey_xoff = 1'b1;
    extra = $urandom_range(6, 2);
    for (int i = 0; i < extra; i++) send(scan(0, 9, 4'b0010, $urandom_range(100, 1)));
    send(reset_pkt(RESET_TYPE_TMS));
    quiet();
    mon.log_cols = 1'b0;
    mon.sink = env;
    env.mons[0].sink = env;

    ppr_log::check(responses(0) == answered + 1 + short_scans + extra + 1, $sformatf(
                   "D0 returned %0d responses for %0d SCANs and a RESET",
                   responses(
                       0
                   ) - answered,
                   short_scans + extra + 1
                   ));
    check_order(out_tee, p1, t_x);
    close = check_columns(mon, p1, p2);
    ppr_log::measure("p1_close_at_cut", close == CLOSE_AT_CUT, "closes");
    ppr_log::measure("p1_close_in_place", close == CLOSE_IN_PLACE, "closes");
    if (drain_p1) begin
      ppr_log::check(left,
                     "case not reached: the word before the cut had not left TX when the ATE sent the cut word");
      ppr_log::check(!left || close == CLOSE_AT_CUT, $sformatf(
                     "the word before the cut had left TX, but P1 was %s, E and T at the cut expected",
                     close_name(
                         close
                     )
                     ));
    end
    begin
      bit [63:0] status;
      read_status(0, status);
      ppr_log::check(status_byte(status, 2) == status_byte(earlier, 2) + 1, $sformatf(
                     "FORMAT_ERRORS rose by %0d for the S that ended P1",
                     status_byte(
                         status, 2
                     ) - status_byte(
                         earlier, 2
                     )
                     ));
    end
    final_status();
  endtask

  // P1 left on TX under the XOFF and ahead of the long SCANR, which lacked room
  function void check_order(ppr_item_tee tee, ref col_t p1[$], input realtime t_x);
    realtime t_p1 = -1.0;
    realtime t_long = -1.0;
    realtime t_xoff = -1.0;
    foreach (tee.items[i]) begin
      ppr_rx_item item = tee.items[i];
      if (item.kind == RX_FLOW && item.flow == LINK_XOFF && t_xoff < 0.0) t_xoff = item.t_end;
      if (item.kind == RX_PKT && item.cols.size() > 0 && item.cols[0] == p1[0]) t_p1 = item.t_start;
      if (item.kind == RX_PKT && item.good && item.code() == RSP_SCANR && item.cols.size() > 1000
          && t_long < 0.0)
        t_long = item.t_start;
    end
    ppr_log::note($sformatf(
                  "P1 left on TX %0.0f cycles after XOFF reached the ATE, the long SCANR %0.0f",
                  (t_p1 - t_x) / CORE_PERIOD,
                  (t_long - t_x) / CORE_PERIOD
                  ));
    ppr_log::check(t_p1 > 0.0, "P1 never left on TX");
    ppr_log::check(t_long > 0.0, "the long SCANR never left on TX");
    ppr_log::check(t_xoff > 0.0 && t_xoff < t_p1, "P1 left on TX with the RX buffer's XOFF off");
    ppr_log::check(t_p1 > 0.0 && t_long > t_p1, $sformatf(
                   "the long SCANR left %0.0f cycles ahead of P1, so P1 never started under the XOFF",
                   (t_p1 - t_long) / CORE_PERIOD
                   ));
  endfunction

  // From P1's S on TX, one of three ends of P1: E and T in place of its last
  // two columns, P1 whole with E and T in the cut column and the next and P
  // to the end of that word, or P1 whole and P2's S at once. After the close
  // only P columns and whole own responses up to P2's S in the cut column,
  // and P2 whole.
  function close_e check_columns(ppr_link_rx mon, ref col_t p1[$], ref col_t p2[$]);
    int          at = -1;
    int          n = p1.size();
    int          same;
    int          k;
    int          closed;
    int unsigned own = 0;
    bit          in_own = 1'b0;
    close_e      close;
    foreach (mon.col_log[i])
    if (mon.col_log[i] == p1[0]) begin
      at = i;
      break;
    end
    ppr_log::check(at >= 0, "P1's S not found on TX");
    if (at < 0) return CLOSE_BAD;
    if (at + n + 2 > mon.col_log.size()) begin
      ppr_log::error("TX ends inside P1");
      return CLOSE_BAD;
    end
    for (same = 0; same < n && mon.col_log[at+same] == p1[same]; same++);

    if (same == n && mon.col_log[at+n] == p2[0]) begin
      close = CLOSE_NONE;
      k     = at + n;
    end else if (same == n && mon.col_log[at+n].kind == COL_E && mon.col_log[at+n+1].kind == COL_T) begin
      close = CLOSE_AT_CUT;
      k     = at + n + 2;
      ppr_log::check(mon.col_slot[at+n] == cut, $sformatf(
                     "E of the close at the cut in place %0d of its word, %0d expected",
                     mon.col_slot[at+n],
                     cut
                     ));
      for (; k < mon.col_log.size() && mon.col_slot[k] != 0; k++)
      ppr_log::check(mon.col_log[k].kind == COL_P, $sformatf(
                     "%s in place %0d of the closing word, P expected",
                     col_name(
                         mon.col_log[k]
                     ),
                     mon.col_slot[k]
                     ));
    end else if (same == n - 2 && mon.col_log[at+n-2].kind == COL_E
                 && mon.col_log[at+n-1].kind == COL_T) begin
      close = CLOSE_IN_PLACE;
      k     = at + n;
      ppr_log::check(mon.col_slot[at+n-2] == (cut + WORD_COLS - 2) % WORD_COLS, $sformatf(
                     "E of the close in place in place %0d of its word, %0d expected",
                     mon.col_slot[at+n-2],
                     (cut + WORD_COLS - 2) % WORD_COLS
                     ));
    end else begin
      show(mon, at + same - 4, 20);
      if (same == n)
        ppr_log::error($sformatf(
                       "P1 whole, then %s and %s in places %0d and %0d, E and T or P2's S expected",
                       col_name(
                           mon.col_log[at+n]
                       ),
                       col_name(
                           mon.col_log[at+n+1]
                       ),
                       mon.col_slot[at+n],
                       mon.col_slot[at+n+1]
                       ));
      else if (mon.col_log[at+same].kind == COL_P)
        ppr_log::error($sformatf("P column in the open P1 at its column %0d of %0d", same, n));
      else
        ppr_log::error($sformatf(
                       "P1 on TX differs at its column %0d of %0d and has no E and T in place or at the cut",
                       same,
                       n
                       ));
      return CLOSE_BAD;
    end
    ppr_log::note($sformatf("P1 %s", close_name(close)));
    if (close != CLOSE_NONE) show(mon, at + n - 4, 20);

    // Own responses and P columns up to P2's S
    closed = k;
    for (; k < mon.col_log.size() && mon.col_log[k] != p2[0]; k++) begin
      col_t col = mon.col_log[k];
      if (in_own) begin
        if (col.kind == COL_T) in_own = 1'b0;
        continue;
      end
      if (col.kind == COL_S && col.data[15:8] >= RSP_CONFIGR && col.data[15:8] <= RSP_BONDR) begin
        in_own = 1'b1;
        own++;
        continue;
      end
      ppr_log::check(col.kind == COL_P, $sformatf(
                     "%s between P1 and P2 outside a response", col_name(col)));
    end
    ppr_log::note($sformatf("%0d own responses between P1 and P2 on TX", own));
    ppr_log::check(k < mon.col_log.size(), "P2's S not found on TX");
    if (k >= mon.col_log.size()) return close;
    ppr_log::check(mon.col_slot[k] == cut, $sformatf(
                   "P2's S in place %0d of its word, %0d expected", mon.col_slot[k], cut));
    if (cut == 1 && k > closed)
      ppr_log::check(mon.col_log[k-1].kind == COL_P && mon.col_slot[k-1] == 0,
                     "no P ahead of P2's S in its word");
    for (int j = 0; j < p2.size(); j++)
    if (k + j >= mon.col_log.size() || mon.col_log[k+j] != p2[j]) begin
      ppr_log::error($sformatf("P2 on TX differs at column %0d of %0d", j, p2.size()));
      return close;
    end
    ppr_log::checks++;
    return close;
  endfunction

  function string close_name(close_e close);
    case (close)
      CLOSE_NONE:     return "not closed, P2's S right behind it";
      CLOSE_IN_PLACE: return "closed by E and T in place of its last two columns";
      CLOSE_AT_CUT:   return "closed by E and T at the cut";
      default:        return "not closed as specified";
    endcase
  endfunction

  // TX columns around a mismatch, with their places in the word
  function void show(ppr_link_rx mon, int from, int count);
    string text = "";
    if (from < 0) from = 0;
    for (int i = from; i < from + count && i < mon.col_log.size(); i++)
    text = {text, $sformatf(" %0d:%s", mon.col_slot[i], col_name(mon.col_log[i]))};
    ppr_log::note($sformatf("TX columns from %0d, place:kind%s", from, text));
  endfunction

  function string col_name(col_t col);
    case (col.kind)
      COL_S:   return "S";
      COL_D:   return "D";
      COL_T:   return "T";
      COL_P:   return "P";
      default: return "E";
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
function automatic ppr_test ppr_xoff_wait_test(string name);
  ppr_test_xoff_received_hold received_hold;
  ppr_test_xoff_split_close   split_close;
  case (name)
    "xoff_received_hold": begin
      received_hold = new(name);
      return received_hold;
    end
    "xoff_split_close": begin
      split_close = new(name);
      return split_close;
    end
    default: return null;
  endcase
endfunction
