// =============================================================================
// ppr_test_fill_cut.svh : forwarded packet cut after a word of fill
// =============================================================================

// -----------------------------------------------------------------------------
// A forwarded RESETR with D and P columns and no T, words of P, then the S
// of a RAWR that ends it
// -----------------------------------------------------------------------------
// DATA_COLS=k (1 to 14) puts k D columns behind the S, and DATA_COLS=all runs
// every k in turn. FILL_WORDS=n (default 1) sets the words of P between the
// cut packet's last word and the RAWR. The output is read column by column
// from the monitor logs, so a lost or added word shows as a shift of the
// RAWR's S.
class ppr_test_forward_fill_cut extends ppr_test_forward_stream;
  localparam bit [31:0] CUT_S = 32'h5A01_83FB;
  localparam bit [31:0] NEXT_S = 32'h3301_84FB;
  localparam int unsigned MAX_DATA_COLS = 14;

  int unsigned data_cols[$];
  int unsigned fill_words = 1;
  ppr_link_tee tee;
  int unsigned closed;
  int unsigned passed;

  function new(string name);
    super.new(name);
    min_checks = 20;
  endfunction

  virtual function void configure();
    string       text;
    int unsigned count;
    super.configure();
    void'($value$plusargs("FILL_WORDS=%d", fill_words));
    if ($value$plusargs("DATA_COLS=%s", text) && text == "all") begin
      for (int k = 1; k <= MAX_DATA_COLS; k++) data_cols.push_back(k);
    end else if ($value$plusargs("DATA_COLS=%d", count)) begin
      if (count < 1 || count > MAX_DATA_COLS)
        ppr_log::error($sformatf("DATA_COLS=%0d is outside 1 to %0d", count, MAX_DATA_COLS));
      data_cols.push_back(count);
    end else begin
      data_cols.push_back($urandom_range(MAX_DATA_COLS, 1));
    end
  endfunction

  function bit same_col(col_t got, col_t want);
    if (got.kind != want.kind) return 1'b0;
    return !(got.kind inside {COL_S, COL_D}) || got.data == want.data;
  endfunction

  function string col_text(col_t col);
    return $sformatf("%s:%08h", kind_name(col.kind), col.data);
  endfunction

  virtual task body();
    bit [63:0] earlier;
    bit [63:0] later;
    int unsigned format_from;
    int unsigned format_to;
    int unsigned crc_from;
    int unsigned crc_to;

    send(config_pkt(16'h2468));
    quiet();
    env.models[0].stamp_closes = 1'b1;
    tee                        = new();
    tee.next                   = env;
    env.mons[0].sink           = tee;
    env.mons[1].sink           = tee;
    env.mons[0].log_cols       = 1'b1;
    env.mons[1].log_cols       = 1'b1;
    read_status(0, earlier);

    foreach (data_cols[i]) fill_cut(data_cols[i]);

    env.mons[0].sink     = env;
    env.mons[1].sink     = env;
    env.mons[0].log_cols = 1'b0;
    env.mons[1].log_cols = 1'b0;
    ppr_log::note($sformatf("%0d cuts passed as they came, %0d closed in place", passed, closed));

    // One framing error for each S that ended a packet, and no CRC error
    read_status(0, later);
    format_from = status_byte(earlier, 2);
    format_to   = status_byte(later, 2);
    crc_from    = status_byte(earlier, 1);
    crc_to      = status_byte(later, 1);
    ppr_log::check(
        format_to == format_from + data_cols.size(), $sformatf(
        "FORMAT_ERRORS went from %0d to %0d over %0d cuts", format_from, format_to, data_cols.size()
        ));
    ppr_log::check(crc_to == crc_from, $sformatf("CRC_ERRORS went from %0d to %0d", crc_from, crc_to
                   ));
    ppr_log::check(!later[48], "D0 in error hold");
    check_latency();
  endtask

  // ---------------------------------------------------------------------------
  // One cut packet and the packet behind it
  // ---------------------------------------------------------------------------
  task fill_cut(int unsigned count);
    ppr_pkt      next = new(RSP_RAWR);
    col_t        sent                                  [$];
    col_t        tail                                  [$];
    col_t        got                                   [$];
    int unsigned got_slot                              [$];
    int unsigned in_from = env.mons[0].col_log.size();
    int unsigned out_from = env.mons[1].col_log.size();
    int unsigned in_packets = tee.packets[0].size();
    int unsigned out_packets = tee.packets[1].size();
    int unsigned cut_cols;
    int unsigned first;

    // Cut packet to the end of its word, then the words of P
    sent.push_back(make_col(COL_S, CUT_S));
    repeat (count) sent.push_back(d_col($urandom()));
    while (sent.size() % WORD_COLS != 0) sent.push_back(p_col());
    repeat (fill_words * WORD_COLS) sent.push_back(p_col());
    cut_cols = sent.size();

    next.cols.push_back(NEXT_S);
    next.cols.push_back($urandom());
    packet_columns(next, tail);
    foreach (tail[i]) sent.push_back(tail[i]);
    while (sent.size() % WORD_COLS != 0) sent.push_back(p_col());
    script_words(sent);
    play();
    quiet();

    // The monitor of the input framed exactly the script
    ppr_log::check(env.mons[0].col_log.size() - in_from == sent.size(), $sformatf(
                   "%0d D columns: %0d columns on the input for %0d sent",
                   count,
                   env.mons[0].col_log.size() - in_from,
                   sent.size()
                   ));

    // Output from the cut packet's S on; only P may come ahead of it
    first = out_from;
    while (first < env.mons[1].col_log.size() && env.mons[1].col_log[first].kind == COL_P) first++;
    for (int i = first; i < env.mons[1].col_log.size(); i++) begin
      got.push_back(env.mons[1].col_log[i]);
      got_slot.push_back(env.mons[1].col_slot[i]);
    end
    check_cut(count, cut_cols, sent, got, got_slot);
    check_next_latency(count, in_packets, out_packets);
  endtask

  // Every column up to the accepted S as it came, or the last two of them E
  // and T, and the S and its packet where they came
  function void check_cut(int unsigned count, int unsigned cut_cols, ref col_t sent[$],
                          ref col_t got[$], ref int unsigned got_slot[$]);
    int unsigned tail_end = cut_cols + 4;
    int unsigned wrong = cut_cols;
    int unsigned next_at;
    bit          close;

    if (got.size() < tail_end) begin
      ppr_log::error($sformatf(
                     "%0d D columns: %0d columns out from the cut packet's S, expected %0d or more",
                     count,
                     got.size(),
                     tail_end
                     ));
    end
    for (next_at = 1; next_at < got.size(); next_at++) if (got[next_at].kind == COL_S) break;
    ppr_log::note($sformatf(
                  "%0d D columns: accepted S %0d columns after the cut packet's S, sent %0d after it",
                  count,
                  next_at,
                  cut_cols
                  ));
    ppr_log::check(next_at == cut_cols, $sformatf(
                   "%0d D columns: the accepted S left %0d columns after the cut packet's S, sent %0d after it",
                   count,
                   next_at,
                   cut_cols
                   ));
    if (next_at < got.size())
      ppr_log::check(got_slot[next_at] == 0, $sformatf(
                     "%0d D columns: the accepted S left in column %0d of its word, sent in column 0",
                     count,
                     got_slot[next_at]
                     ));

    close = got.size() >= cut_cols && got[cut_cols-2].kind == COL_E
        && got[cut_cols-1].kind == COL_T;
    for (int i = 0; i < cut_cols && i < got.size(); i++) begin
      if (close && i >= cut_cols - 2) continue;
      if (!same_col(got[i], sent[i])) begin
        wrong = i;
        break;
      end
    end
    if (wrong < cut_cols) begin
      string left = col_text(got[wrong]);
      string want = col_text(sent[wrong]);
      ppr_log::error($sformatf(
                     "%0d D columns: cut packet column %0d left as %s, sent %s%s",
                     count,
                     wrong,
                     left,
                     want,
                     close ? " (closed by E and T)" : ""
                     ));
    end else if (got.size() >= cut_cols) begin
      ppr_log::checks++;
      if (close) closed++;
      else passed++;
    end

    for (int i = cut_cols; i < got.size(); i++) begin
      bit ok = i < tail_end ? same_col(got[i], sent[i]) : got[i].kind == COL_P;
      if (!ok) begin
        string left = col_text(got[i]);
        string want = i < sent.size() ? col_text(sent[i]) : "nothing";
        ppr_log::error($sformatf(
                       "%0d D columns: column %0d after the cut packet's S left as %s, sent %s",
                       count,
                       i,
                       left,
                       want
                       ));
        break;
      end
    end
    ppr_log::checks++;
  endfunction

  // Every block of the RAWR within the forwarding latency of section 10
  function void check_next_latency(int unsigned count, int unsigned in_packets,
                                   int unsigned out_packets);
    ppr_rx_item  in_item;
    ppr_rx_item  out_item;
    int unsigned low = x1() ? 22 : 19;
    for (int i = in_packets; i < tee.packets[0].size(); i++)
    if (tee.packets[0][i].code() == RSP_RAWR) in_item = tee.packets[0][i];
    for (int i = out_packets; i < tee.packets[1].size(); i++)
    if (tee.packets[1][i].code() == RSP_RAWR) out_item = tee.packets[1][i];
    if (in_item == null || out_item == null) begin
      ppr_log::error($sformatf(
                     "%0d D columns: the RAWR was not seen on %s",
                     count,
                     in_item == null ? "the input" : "the output"
                     ));
      return;
    end
    ppr_log::check(out_item.good && out_item.same_cols(in_item), $sformatf(
                   "%0d D columns: the RAWR left as %s", count, out_item.sprint()));
    if (out_item.depart.size() != in_item.arrive.size()) return;
    ppr_log::note(
        $sformatf(
        "%0d D columns: RAWR forwarded in %0d cycles", count, out_item.depart[0] - in_item.arrive[0]
        ));
    for (int k = 0; k < in_item.arrive.size(); k++) begin
      longint unsigned latency = out_item.depart[k] - in_item.arrive[k];
      ppr_log::check(latency >= low && latency <= low + 1, $sformatf(
                     "%0d D columns: RAWR column %0d forwarded in %0d cycles, expected %0d or %0d",
                     count,
                     k,
                     latency,
                     low,
                     low + 1
                     ));
    end
  endfunction
endclass
