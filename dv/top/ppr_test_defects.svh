// =============================================================================
// ppr_test_defects.svh : stream breaks, forwarded closes and restarts
// =============================================================================

// -----------------------------------------------------------------------------
// Blocks written straight to the ATE lanes
// -----------------------------------------------------------------------------
// A script bypasses the word source, so a test can place a column, a damaged
// block or a link word exactly where the device must meet it. Block k of a
// word goes on logical lane k mod n.
class ppr_test_script extends ppr_test;
  bit [65:0] script[NUM_LANES][$];

  function new(string name);
    super.new(name);
  endfunction

  function col_t p_col();
    return make_col(COL_P, COL_DATA_P);
  endfunction

  function col_t d_col(bit [31:0] data);
    return make_col(COL_D, data);
  endfunction

  function void script_raw(int lane, bit [65:0] raw);
    script[lane].push_back(raw);
  endfunction

  function void script_block(int lane, block_t blk);
    script[lane].push_back(block_encode(blk));
  endfunction

  // One word, P after the last column given
  function void script_word(col_t cols[$]);
    int unsigned lanes = env.ate.lanes;
    if (cols.size() > WORD_COLS) ppr_log::error("a scripted word holds more than eight columns");
    while (cols.size() < WORD_COLS) cols.push_back(p_col());
    for (int b = 0; b < WORD_COLS / BLOCK_COLS; b++)
    script_block(b % lanes, column_block(cols[2*b], cols[2*b+1]));
  endfunction

  function void script_words(col_t cols[$]);
    col_t word[$];
    foreach (cols[i]) begin
      word.push_back(cols[i]);
      if (word.size() == WORD_COLS) begin
        script_word(word);
        word.delete();
      end
    end
    if (word.size() > 0) script_word(word);
  endfunction

  function void script_link(link_e link);
    for (int l = 0; l < env.ate.lanes; l++) script_block(l, link_block(link));
  endfunction

  // BOND set whose last logical lane fails its CRC
  function void script_broken_bond();
    for (int l = 0; l < env.ate.lanes; l++) begin
      ppr_pkt_bond bond = new(CMD_BOND, l[7:0]);
      col_t        cols                         [$];
      bond.link_columns(cols);
      if (l == env.ate.lanes - 1) cols[1].data ^= 32'h0000_0100;
      script_block(l, column_block(cols[0], cols[1]));
      script_block(l, column_block(cols[2], p_col()));
    end
  endfunction

  // The script follows whatever the word source has queued
  task play();
    while (env.ate.busy()) @(posedge vif.ate_clk);
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < script[l].size(); k++)
      env.ate.put_block(env.ate.physical(l), script[l][k]);
      script[l].delete();
    end
  endtask

  // Waits until the word source has sent the script
  task drain();
    for (int l = 0; l < env.ate.lanes; l++)
      while (env.ate.lane_q[env.ate.physical(l)].size() > 1) @(posedge vif.ate_clk);
  endtask

  function void packet_columns(ppr_pkt pkt, ref col_t cols[$]);
    pkt.link_columns(cols);
  endfunction

  function bit [7:0] status_byte(bit [63:0] status, int index);
    return status[8*index+:8];
  endfunction
endclass

// -----------------------------------------------------------------------------
// A word cut after an S in its last column
// -----------------------------------------------------------------------------
// In x1 a damaged IDLE block shifts the word framing by one block, so the S of
// the sender's column 5 lands in the device's column 7, and an XON drops the
// part word behind it. In x2 and x4 a broken BOND set ends alignment right
// after such a word. CUT=reset cuts a RESET in place of the SCAN.
class ppr_test_stream_break extends ppr_test_script;
  bit cut_reset;

  function new(string name);
    super.new(name);
    min_checks = 10;
  endfunction

  virtual function void configure();
    string cut;
    super.configure();
    if ($value$plusargs("CUT=%s", cut)) cut_reset = cut == "reset";
    env.noisy_links[0] = 1'b1;
  endfunction

  virtual task body();
    int unsigned          group = $urandom_range(NUM_GROUPS, 1);
    bit            [15:0] entry = 16'($urandom_range(16'hFFFF, 1));
    ppr_pkt               cut;
    col_t                 cols                                     [$];
    col_t                 word                                     [$];
    col_t                 rest                                     [$];
    int unsigned          answered;
    int unsigned          error_words;
    bit            [63:0] earlier;
    bit            [63:0] status;
    ppr_ref_device        model = env.models[0];

    send(chsel(0, group, '{entry}));
    quiet();
    read_status(0, earlier);
    answered    = responses(0);
    error_words = env.mons[1].error_words;
    model.fail_on_align_cut = 1'b1;

    if (cut_reset) cut = reset_pkt(RESET_TYPE_TRST);
    else cut = scan(0, group[7:0], 4'b0011, $urandom_range(40, 1));
    packet_columns(cut, cols);
    ppr_log::note(
        $sformatf(
        "group %0d entry %04h, cut %s of %0d columns", group, entry, cut.name(), cols.size()));

    // The cut word and what the sender puts behind it
    if (env.ate.lanes == 1) begin
      bit [65:0] damaged = block_encode(link_block(LINK_IDLE));
      damaged[1:0] = 2'b00;
      script_raw(0, damaged);
      repeat (5) word.push_back(p_col());
      for (int i = 0; i < 3; i++) word.push_back(cols[i]);
      script_word(word);
      script_link(LINK_XON);
      for (int i = 3; i < cols.size(); i++) rest.push_back(cols[i]);
      if (rest.size() > 0) script_words(rest);
      play();
    end else begin
      repeat (7) word.push_back(p_col());
      word.push_back(cols[0]);
      script_word(word);
      script_broken_bond();
      play();
      drain();
      // The BOND packets of the broken set leave the deskew FIFOs before the
      // next set, which needs 256 blocks or more on every lane
      env.ate.fill_words = 1'b1;
      env.wait_cycles(300 * WORD_COLS / BLOCK_COLS / env.ate.lanes);
      env.ate.fill_words = 1'b0;
      env.ate.send_bond();
    end

    // Held: the SCAN with U must not update
    send(scan(0, group[7:0], 4'b0011, $urandom_range(40, 1)));
    quiet();
    read_status(0, status);
    ppr_log::check(status[48], "D0 not in error hold after the cut packet");
    ppr_log::check(responses(0) == answered, $sformatf(
                   "D0 answered %0d packets between the cut and the CLEAR", responses(0) - answered
                   ));
    ppr_log::check(env.mons[1].error_words > error_words, "D0 sent no ERROR word after the cut");
    if (env.ate.lanes > 1)
      ppr_log::check(
          status_byte(status, 4) == status_byte(earlier, 4) + 1, $sformatf(
          "ALIGN_LOSSES went from %0d to %0d", status_byte(earlier, 4), status_byte(status, 4)));

    env.ate.send_link(LINK_CLEAR);
    send(scan(0, group[7:0], 4'b0011, $urandom_range(40, 1)));
    send(reset_pkt(RESET_TYPE_TMS));
    quiet();
    ppr_log::check(responses(0) == answered + 2, $sformatf(
                   "D0 returned %0d of SCANR and RESETR after the CLEAR", responses(0) - answered));
    ppr_log::check(model.holds == 1, $sformatf(
                   "the model entered error hold %0d times, expected once", model.holds));
    read_status(0, status);
    ppr_log::check(!status[48], "D0 still in error hold after the CLEAR");
    ppr_log::check(status_byte(status, 0) > status_byte(earlier, 0) || env.ate.lanes > 1,
                   "D0 counted no code error for the damaged block that cut the packet");
    ppr_log::check(status_byte(status, 1) + status_byte(status, 2) == status_byte(earlier, 1
                   ) + status_byte(earlier, 2),
                   "D0 counted the cut packet in CRC_ERRORS or FORMAT_ERRORS");
  endtask
endclass

// -----------------------------------------------------------------------------
// XOFF held with a forwarded packet open
// -----------------------------------------------------------------------------
// The ATE fills the RX buffer with SCANs until XOFF, then sends the first word
// of a TARGET to the device's own ID and holds its T until XON.
class ppr_test_xoff_forwarded_open extends ppr_test_script;
  int unsigned wait_limit = 60000;

  function new(string name);
    super.new(name);
    min_checks = 100;
  endfunction

  virtual task body();
    bit           [15:0] id = 16'($urandom_range(16'hFFFE, 1));
    int unsigned         scans;
    int unsigned         answered;
    int unsigned         waited;
    ppr_pkt_ident        tgt;
    col_t                cols                                  [$];
    col_t                word                                  [$];
    bit           [63:0] status;

    void'($value$plusargs("XON_WAIT=%d", wait_limit));
    send(config_pkt(id));
    quiet();
    send(target_pkt(id));
    quiet();
    send(chsel(0, 9, '{16'h5A5A}));
    quiet();
    answered = responses(0);

    // SCANs back to back until XOFF reaches the ATE
    for (waited = 0; waited < 200000 && env.ate.rx_flow != LINK_XOFF; waited++) begin
      if (env.ate.queue.size() < 2) begin
        send(scan(0, 9, 4'b0010, $urandom_range(100, 1)));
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

    // First word of the TARGET, the T only after XON
    tgt = target_pkt(id);
    packet_columns(tgt, cols);
    repeat (6) word.push_back(p_col());
    word.push_back(cols[0]);
    word.push_back(cols[1]);
    script_word(word);
    play();
    drain();
    for (waited = 0; waited < wait_limit && env.ate.rx_flow != LINK_XON; waited++)
      @(posedge vif.ate_clk);
    ppr_log::check(env.ate.rx_flow == LINK_XON, $sformatf(
                   "XOFF held %0d cycles after the TARGET's first word, %0d of %0d SCANRs back",
                   waited,
                   responses(
                       0
                   ) - answered,
                   scans
                   ));
    if (env.ate.rx_flow == LINK_XON)
      ppr_log::note($sformatf("XON %0d cycles after the TARGET's first word", waited));
    word.delete();
    word.push_back(cols[2]);
    script_word(word);
    play();
    env.ate.obey_xoff = 1'b1;
    quiet();

    ppr_log::check(
        responses(0) == answered + scans + 1, $sformatf(
        "D0 returned %0d responses for %0d SCANs and a TARGET", responses(0) - answered, scans));
    read_status(0, status);
    ppr_log::check(status_byte(status, 5) == 0, $sformatf("OVERFLOWS is %0d", status_byte(status, 5)
                   ));
    ppr_log::check(!status[48], "D0 in error hold");
  endtask
endclass

// -----------------------------------------------------------------------------
// Forwarded stream of a configured, deselected device
// -----------------------------------------------------------------------------
class ppr_test_forward_stream extends ppr_test_script;
  int unsigned cuts;

  function new(string name);
    super.new(name);
    min_checks = 4;
  endfunction

  function bit x1();
    return env.ate.lanes == 1;
  endfunction

  function bit [31:0] s_data(bit [7:0] code);
    return {8'($urandom()), 8'($urandom()), code, CHAR_SOP};
  endfunction

  // Latency of every forwarded block against section 10
  function void check_latency();
    ppr_latency_stats stats = env.latency[0].free;
    int unsigned      low = x1() ? 22 : 19;
    ppr_log::check(stats.measured > 0, "no forwarded block was measured");
    ppr_log::check(stats.min_latency >= low && stats.max_latency <= low + 1, $sformatf(
                   "forwarding latency from %0d to %0d cycles, expected %0d or %0d",
                   stats.min_latency,
                   stats.max_latency,
                   low,
                   low + 1
                   ));
  endfunction

  virtual task body();
    send(config_pkt(16'h2222));
    quiet();
    env.models[0].stamp_closes = 1'b1;
    case (name)
      "forward_rejected_s": rejected_s();
      "forward_cut_latency": cut_latency();
      default: error_word();
    endcase
  endtask

  // A response with an S four columns after its own, then E, S and T
  task rejected_s();
    col_t word[$];
    repeat (5) word.push_back(p_col());
    word.push_back(make_col(COL_S, s_data(RSP_CONFIGR)));
    word.push_back(d_col($urandom()));
    word.push_back(d_col($urandom()));
    script_word(word);
    word.delete();
    word.push_back(make_col(COL_E, COL_DATA_E));
    word.push_back(make_col(COL_S, 32'hA304_4CFB));
    repeat (6) word.push_back(d_col($urandom()));
    script_word(word);
    word.delete();
    repeat (2) word.push_back(d_col($urandom()));
    word.push_back(make_col(COL_T, COL_DATA_T));
    script_word(word);
    play();
    quiet();
    check_latency();
  endtask

  // Packets of one word cut by the S of the next, then a short packet
  task cut_run(int unsigned count, bit by_clear);
    ppr_pkt_reset last = new(RSP_RESETR, 16'($urandom()));
    col_t         cols                                    [$];
    col_t         word                                    [$];
    for (int i = 0; i < count; i++) begin
      word.delete();
      word.push_back(make_col(COL_S, s_data(RSP_RESETR)));
      repeat (7) word.push_back(d_col($urandom()));
      script_word(word);
      if (i % 64 == 63) script_link(LINK_IDLE);
    end
    if (by_clear) script_link(LINK_CLEAR);
    packet_columns(last, cols);
    script_word(cols);
    play();
    quiet();
  endtask

  task cut_latency();
    void'($value$plusargs("CUTS=%d", cuts));
    cut_run(1, 1'b0);
    cut_run(2, 1'b0);
    cut_run(cuts > 0 ? cuts : $urandom_range(400, 20), 1'b0);
    if (x1()) cut_run(1, 1'b1);
    check_latency();
  endtask

  // The ERROR word of an upstream device, E in every column of one word. Its
  // latency is taken from the stamps of its last block, as the latency meter
  // takes that of packet blocks, so the delay of the output lane is left out.
  task error_word();
    ppr_tx_item      item = new(TX_ERROR_WORD);
    int unsigned     in_before = env.mons[0].error_words;
    int unsigned     out_before = env.mons[1].error_words;
    longint unsigned cycles;
    env.ate.send_item(item);
    for (int i = 0; i < 2000 && env.mons[1].error_words == out_before; i++) @(posedge vif.ate_clk);
    quiet();
    ppr_log::check(env.mons[0].error_words == in_before + 1, "the ATE sent no ERROR word");
    ppr_log::check(env.mons[1].error_words == out_before + 1, $sformatf(
                   "D0 passed on %0d ERROR words of one", env.mons[1].error_words - out_before));
    if (env.mons[0].error_words == in_before + 1 && env.mons[1].error_words == out_before + 1) begin
      cycles = env.mons[1].error_word_depart[$] - env.mons[0].error_word_arrive[$];
      ppr_log::note($sformatf("ERROR word forwarded after %0d cycles", cycles));
      ppr_log::check(cycles <= FORWARD_LATENCY_MAX, $sformatf(
                     "ERROR word forwarded after %0d cycles", cycles));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// First packet right after a core reset
// -----------------------------------------------------------------------------
// ARRIVE=k, 0 or more, places the last bit of the CH-SELECT's S block at the
// lane input k core cycles after core_rst_n rises. The block lag from the script to the
// lane input is taken from a packet sent before the reset.
class ppr_test_reset_first_packet extends ppr_test_script;
  int          arrive;
  int unsigned held;

  function new(string name);
    super.new(name);
    min_checks = 10;
  endfunction

  virtual function void configure();
    super.configure();
    arrive = $urandom_range(3);
    held   = $urandom_range(40, 5);
    void'($value$plusargs("ARRIVE=%d", arrive));
    void'($value$plusargs("RESET_CYCLES=%d", held));
  endfunction

  // Core edges of D0 from a scripted S block to its arrival
  task lag(output longint unsigned edges);
    ppr_link_tee     tee = new();
    ppr_pkt_chsel    pkt = chsel(0, 1, '{16'h0001});
    col_t            cols                           [$];
    longint unsigned pushed;
    tee.next = env;
    env.mons[0].sink = tee;
    packet_columns(pkt, cols);
    script_word(cols);
    while (env.ate.busy() || env.ate.lane_q[0].size() > 0) @(posedge vif.ate_clk);
    pushed = env.latency[0].core_edges;
    play();
    while (tee.packets[0].size() == 0) @(posedge vif.ate_clk);
    edges = tee.packets[0][0].arrive[0] - pushed;
    env.mons[0].sink = env;
    quiet();
  endtask

  virtual task body();
    ppr_link_tee            tee = new();
    ppr_pkt_chsel           pkt;
    ppr_pkt_reset           rst = reset_pkt(RESET_TYPE_TMS);
    col_t                   cols                                     [$];
    longint unsigned        edges;
    longint unsigned        released;
    longint unsigned        push_at;
    int                     landed;
    int unsigned            answered;
    bit              [15:0] entry = 16'($urandom_range(16'hFFFF, 1));
    bit              [63:0] status;

    lag(edges);
    ppr_log::note(
        $sformatf(
        "script to lane input %0d core cycles, reset %0d cycles, arrival %0d", edges, held, arrive
        ));

    // Core reset on an idle link
    while (env.ate.busy()) @(posedge vif.ate_clk);
    vif.core_rst_n[0] = 1'b0;
    env.mons[1].hold_lock = 1'b1;
    env.models[0].core_reset_begin();
    shadow[0] = '{default: 16'h0000};
    released = env.latency[0].core_edges + held;
    push_at = released + arrive - edges;

    // CH-SELECT and a RESET eight columns behind it
    pkt = chsel(0, 3, '{entry});
    packet_columns(pkt, cols);
    script_word(cols);
    packet_columns(rst, cols);
    script_word(cols);
    tee.next = env;
    env.mons[0].sink = tee;
    while (env.latency[0].core_edges < released && env.latency[0].core_edges < push_at)
      @(posedge vif.core_clk[0]);
    if (push_at <= released) play();
    while (env.latency[0].core_edges < released) @(posedge vif.core_clk[0]);
    #0.7ns;
    env.models[0].core_reset_end(env.banks[0]);
    vif.core_rst_n[0] = 1'b1;
    if (push_at > released) begin
      while (env.latency[0].core_edges < push_at) @(posedge vif.core_clk[0]);
      play();
    end
    answered = responses(0);
    for (int i = 0; i < 2000 && tee.packets[0].size() == 0; i++) @(posedge vif.ate_clk);
    if (tee.packets[0].size() == 0) begin
      ppr_log::error("the CH-SELECT never reached the lane input");
      return;
    end
    landed = int'(tee.packets[0][0].arrive[0] - released);
    ppr_log::note($sformatf("S block at the lane input %0d core cycles after the release", landed));
    env.mons[0].sink = env;
    env.wait_cycles(8);
    env.mons[1].hold_lock = 1'b0;
    quiet();

    ppr_log::check(responses(0) == answered + 2, $sformatf(
                   "D0 returned %0d of CH-SELECTR and RESETR", responses(0) - answered));
    answered = responses(0);
    send(scan(0, 3, 4'b0111, $urandom_range(40, 1)));
    quiet();
    ppr_log::check(responses(0) == answered + 1, "no SCANR in the CH-SELECT's layout");
    read_status(0, status);
    ppr_log::check(status_byte(status, 2) == 0, $sformatf(
                   "FORMAT_ERRORS is %0d", status_byte(status, 2)));
    ppr_log::check(!status[48], "D0 in error hold");
  endtask
endclass

// -----------------------------------------------------------------------------
// Merged flow state sent again after RAW mode
// -----------------------------------------------------------------------------
class ppr_flow_tee extends ppr_item_sink;
  ppr_item_sink next;
  int           link;
  realtime      times [$];
  link_e        states[$];

  virtual function void put(int link, ppr_rx_item item);
    if (link == this.link && item.kind == RX_FLOW) begin
      times.push_back($realtime);
      states.push_back(item.flow);
    end
    next.put(link, item);
  endfunction
endclass

class ppr_test_raw_flow_resend extends ppr_test_raw_loop;
  int unsigned limit = 400;

  function new(string name);
    super.new(name);
    extra = 0;
  endfunction

  virtual function void configure();
    super.configure();
    count = $urandom_range(20, 4);
    void'($value$plusargs("COUNT=%d", count));
  endfunction

  virtual task body();
    ppr_flow_tee tee = new();
    realtime     t_last;
    realtime     t_flow;
    int unsigned per_lane;

    enumerate();
    target(0);
    send(chsel(0, 1, '{16'h00FF}));
    quiet();
    read_status(0, status_before);

    // COUNT is a whole number of words, so that no raw block follows the loop.
    // The receive side restarts a few cycles after the last looped block, and
    // a raw block in that time would be framed or not by that timing alone.
    per_lane = WORD_COLS / BLOCK_COLS / lanes();
    count    = (count + per_lane - 1) / per_lane * per_lane;
    enter_loop();

    // COUNT looped blocks, then fill words with IDLE sets 60 to 100 blocks apart
    tee.next = env;
    tee.link = 1;
    env.mons[1].sink = tee;
    env.ate.raw_start();
    env.ate.raw_idle_chance = 0;
    env.ate.send_raw(ceil_div(count, per_lane));
    env.ate.idle_period = $urandom_range(100, 60);
    env.ate.fill_words  = 1'b1;
    for (int i = 0; i < 20000 && !env.mons[1].raw_all_done(); i++) @(posedge vif.ate_clk);
    ppr_log::check(env.mons[1].raw_all_done(), "the loop never ended");
    t_last = $realtime;
    for (int i = 0; i < 5000 && tee.times.size() == 0; i++) @(posedge vif.ate_clk);
    if (tee.times.size() > 0) begin
      t_flow = tee.times[0];
      ppr_log::note(
          $sformatf(
          "flow word %0.0f core cycles after the last looped block", (t_flow - t_last) / CORE_PERIOD
          ));
    end
    ppr_log::check(tee.times.size() > 0 && t_flow - t_last <= limit * CORE_PERIOD, $sformatf(
                   "no flow word within %0d core cycles of the last looped block", limit));
    ppr_log::check(tee.states.size() == 0 || tee.states[0] == LINK_XON,
                   "the first flow word after RAW is XOFF with nothing pending");
    env.mons[1].sink = env;
    env.ate.fill_words = 1'b0;
    env.ate.idle_period = ATE_IDLE_BLOCKS;
    env.ate.raw_idle_chance = 40;
    check_loop(env.ate.raw_sent, env.mons[1].raw_blocks, "ATE");
    leave_loop();
    realign_after();
  endtask

  // CLEAR and BOND as after any loop, then a SCAN
  task realign_after();
    int unsigned answered;
    bit [63:0] status;
    env.ate.send_link(LINK_CLEAR);
    env.ate.send_bond();
    quiet();
    answered = responses(0);
    send(scan(0, 1, 4'b0111, 24));
    quiet();
    ppr_log::check(responses(0) == answered + 1, "no SCANR after RAW");
    read_status(0, status);
    ppr_log::check(!status[48], "D0 in error hold after RAW");
    ppr_log::check(env.models[0].holds == 0, "error hold in the RAW test");
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
function automatic ppr_test ppr_defect_test(string name);
  ppr_test_stream_break        stream_break;
  ppr_test_xoff_forwarded_open xoff_forwarded_open;
  ppr_test_forward_stream      forward_stream;
  ppr_test_reset_first_packet  reset_first_packet;
  ppr_test_raw_flow_resend     raw_flow_resend;
  case (name)
    "stream_break_s": begin
      stream_break = new(name);
      return stream_break;
    end
    "xoff_forwarded_open": begin
      xoff_forwarded_open = new(name);
      return xoff_forwarded_open;
    end
    "forward_rejected_s", "forward_cut_latency", "forward_error_word": begin
      forward_stream = new(name);
      return forward_stream;
    end
    "reset_core_first_packet": begin
      reset_first_packet = new(name);
      return reset_first_packet;
    end
    "raw_flow_resend": begin
      raw_flow_resend = new(name);
      return raw_flow_resend;
    end
    default: return null;
  endcase
endfunction
