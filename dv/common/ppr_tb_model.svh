// =============================================================================
// ppr_tb_model.svh : transaction-level reference model of one device
// =============================================================================

typedef enum {
  RAW_OFF,
  RAW_ARMED,
  RAW_LOOP
} raw_state_e;

class ppr_ref_device;
  // ERROR words of a loss of alignment that also enters error hold, its own
  // and that of the entry (section 3.4)
  localparam int unsigned ALIGN_LOSS_WORDS = 2;

  int                                device;
  ppr_cfg_t                          cfg;
  ppr_scan_sb                        sb;
  ppr_link_rx                        in_mon;
  ppr_link_rx                        out_mon;
  ppr_latency_meter                  meter;

  // Selection and error state
  bit               [          15:0] target_id;
  bit                                match;
  bit                                hold;

  // Scan tables and the applied register fields
  bit               [          15:0] entry                [NUM_GROUPS+1];
  bit               [          15:0] bcast_entry;
  int unsigned                       ilv_log2;
  int unsigned                       round_bits;
  bit               [          31:0] group_set;
  int unsigned                       capture_pulses                           = 1;

  // Applied registers as read back, reserved bits zero
  bit               [          15:0] link_reg;
  bit               [          31:0] scan_reg;
  bit               [          31:0] group_reg;
  bit               [          31:0] capture_reg;
  bit               [           1:0] mode_reg;
  bit               [          63:0] status_expect;
  bit               [          63:0] status_care;
  int unsigned                       reg_writes;

  // Bridge controller, parked in Pause of the IR or the DR
  bit               [           3:0] bridge_ir;
  jtag_data_t                        bridge_sr;
  int unsigned                       bridge_width;
  bit                                bridge_paused;
  bit                                bridge_paused_ir;
  jtag_data_t                        bridge_care;
  int unsigned                       bridge_scans;
  bit                                bridge_tdo_unknown;
  int unsigned                       trst_packets;
  bit               [          31:0] last_resp_data       [           $];

  // RAW: records behind RAW wait until the loop has ended
  raw_state_e                        raw_state;
  int unsigned                       raw_count;
  int unsigned                       rawr_seen;
  ppr_rx_item                        raw_parked           [           $];
  bit                                raw_parked_selected  [           $];

  // Don't-care bits of an expected response, by column
  bit               [          31:0] resp_ignore          [     ppr_pkt] [$];
  int unsigned                       capture_timeouts;
  ppr_chain                          chains               [   NUM_CHANS];
  int unsigned                       scan_seq;

  // Settings of every capture, by tile in SCAN order, for the train checks
  capture_setting_t                  capture_q            [  NUM_GROUPS] [$];

  // Capture controllers that cannot answer, and the STATUS they leave
  bit               [NUM_GROUPS-1:0] starved;
  int unsigned                       partial_pulses       [  NUM_GROUPS];
  bit                                status_timeout;
  int unsigned                       timeout_tile;

  // Broadcast compare results and scan-out faults of the tile models
  bit               [ NUM_CHANS-1:0] cmp_fail;
  bit               [          31:0] first_fail           [  NUM_GROUPS];
  int unsigned                       faults               [   NUM_CHANS] [$];
  int unsigned                       bcast_scans;
  int unsigned                       cmp_mismatches;

  // Expected output in order: forwarded stream and own responses
  ppr_rx_item                        fwd_q                [           $];
  ppr_pkt                            resp_q               [           $];
  bit                                busy_at_input        [ ppr_rx_item];
  bit                                closed_early         [ ppr_rx_item];
  bit                                resp_optional        [     ppr_pkt];

  // A packet cut by a loss of alignment fails like any other, and a closed
  // packet keeps the arrival stamps of its columns for the latency meter
  bit                                fail_on_align_cut;
  bit                                stamp_closes;

  // Reset windows
  bit                                in_reset;
  realtime                           ignore_in_before;
  realtime                           ignore_out_before;
  realtime                           lost_from;
  realtime                           lost_to;

  // Statistics
  int unsigned                       holds;
  int unsigned                       error_word_allowance;
  int unsigned                       discards;
  int unsigned                       long_forwards;
  int unsigned                       stray_runs;
  int unsigned                       stream_breaks;
  int unsigned                       break_holds;
  int unsigned                       dropped_inputs;
  int unsigned                       responses_seen;
  int unsigned                       forwards_seen;
  int unsigned                       scans_executed;
  int unsigned                       acted;
  realtime                           resp_starts          [           $];
  ppr_pkt                            resp_log             [           $];
  realtime                           in_flow_times        [           $];
  link_e                             in_flow_states       [           $];
  realtime                           flow_times           [           $];
  link_e                             flow_states          [           $];

  function new(int device, ppr_scan_sb sb);
    this.device = device;
    this.sb     = sb;
    cfg         = CFG_BUILD;
    lost_from   = -1.0;
    lost_to     = -2.0;
    foreach (chains[c]) chains[c] = new(8);
    reset_state();
  endfunction

  function void reset_state();
    raw_state = RAW_OFF;
    raw_parked.delete();
    raw_parked_selected.delete();
    target_id   = 16'h0000;
    match       = 1'b0;
    hold        = 1'b0;
    bcast_entry = '0;
    foreach (entry[g]) entry[g] = '0;
    link_reg = '0;
    test_reset();
    bridge_reset();
    status_timeout = 1'b0;
    timeout_tile   = 0;
    clear_compare();
  endfunction

  function void clear_compare();
    cmp_fail = '0;
    foreach (first_fail[g]) first_fail[g] = '1;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // TAP reset: every test register but LINK
  function void test_reset();
    apply_reg(IR_SCAN, 32'h0000_0002);
    apply_reg(IR_GROUP, '0);
    apply_reg(IR_CAPTURE, {8'h00, 12'd1024, 4'd2, 6'd1, 2'd0});
    apply_reg(IR_COMPARE, '0);
  endfunction

  function void bridge_reset();
    bridge_ir     = IR_IDCODE;
    bridge_paused = 1'b0;
  endfunction

  // Update of the IR, or of the DR of the register the IR selects
  function void bridge_update(bit use_ir);
    if (use_ir) bridge_ir = bridge_sr[3:0];
    else if (writable(bridge_ir)) apply_reg(bridge_ir, bridge_sr);
  endfunction

  function void apply_reg(bit [3:0] code, jtag_data_t value);
    case (code)
      IR_LINK: link_reg = value[15:0] & 16'h0003;
      IR_SCAN: begin
        scan_reg   = value[31:0] & 32'h0007_FFFF;
        ilv_log2   = scan_reg[5:4];
        round_bits = scan_reg[18:6];
      end
      IR_GROUP: begin
        group_reg = value[31:0];
        group_set = group_reg;
      end
      IR_CAPTURE: begin
        capture_reg    = value[31:0] & 32'h00FF_FFFF;
        capture_pulses = cfg.has_capture ? capture_reg[1:0] + 1 : 1;
      end
      IR_COMPARE: begin
        mode_reg = value[1:0];
        clear_compare();
      end
      default: ;
    endcase
  endfunction

  // The COMPARE register as a read returns it
  function bit [1567:0] compare_value();
    bit [1567:0] value = '0;
    value[1:0] = mode_reg;
    for (int c = 0; c < NUM_CHANS; c++) value[32+c] = cmp_fail[c];
    for (int g = 0; g < NUM_GROUPS; g++) value[544+32*g+:32] = first_fail[g];
    return value;
  endfunction

  // Faults of the tile models, by shift of the next SCAN that shifts the channel
  function void inject_fault(int unsigned chan, int unsigned index);
    faults[chan].push_back(index);
  endfunction

  function bit sample (int unsigned chan, int unsigned index);
    bit value = chains[chan].scan_out();
    for (int i = 0; i < faults[chan].size(); i++) if (faults[chan][i] == index) value = ~value;
    return value;
  endfunction

  // The test writes through the pin with no record arriving meanwhile
  function void pin_write(bit [3:0] code, jtag_data_t value);
    reg_writes++;
    apply_reg(code, value);
  endfunction

  function int unsigned reg_width(bit [3:0] code);
    case (code)
      IR_IDCODE:  return 32;
      IR_LINK:    return 16;
      IR_SCAN, IR_GROUP, IR_CAPTURE: return 32;
      IR_STATUS:  return 64;
      IR_COMPARE: return 1568;
      default:    return 1;
    endcase
  endfunction

  function bit writable(bit [3:0] code);
    return code inside {IR_LINK, IR_SCAN, IR_GROUP, IR_CAPTURE, IR_COMPARE};
  endfunction

  // Value loaded at Capture-DR; STATUS as far as the test has set it
  function jtag_data_t reg_value(bit [3:0] code);
    jtag_data_t value = '0;
    case (code)
      IR_IDCODE:  value[31:0] = cfg.idcode;
      IR_LINK:    value[15:0] = link_reg;
      IR_SCAN:    value[31:0] = scan_reg;
      IR_GROUP:   value[31:0] = group_reg;
      IR_CAPTURE: value[31:0] = capture_reg;
      IR_STATUS:  value[63:0] = status_expect;
      IR_COMPARE: value[1567:0] = compare_value();
      default: ;
    endcase
    return value;
  endfunction

  function jtag_data_t reg_care(bit [3:0] code);
    jtag_data_t care = '0;
    if (code == IR_STATUS) care[63:0] = status_care;
    else for (int i = 0; i < reg_width(code); i++) care[i] = 1'b1;
    return care;
  endfunction

  function int unsigned divider();
    return scan_reg[3:0] < 2 ? 2 : scan_reg[3:0];
  endfunction

  function int unsigned se_settle();
    return capture_reg[11:8];
  endfunction

  function capture_setting_t capture_setting();
    capture_setting_t setting;
    setting.pulses  = capture_pulses;
    setting.spacing = capture_reg[7:2] == 0 ? 1 : capture_reg[7:2];
    setting.settle  = se_settle();
    setting.divider = divider();
    return setting;
  endfunction

  // A later register write must not change the checks of an earlier capture
  function void queue_captures(bit [NUM_GROUPS-1:0] tiles);
    for (int g = 0; g < NUM_GROUPS; g++) if (tiles[g]) capture_q[g].push_back(capture_setting());
  endfunction

  function void sync_chains(ppr_chain_bank bank);
    foreach (chains[c]) chains[c].copy_from(bank.chains[c]);
  endfunction

  function bit quiet();
    foreach (resp_q[i]) if (!resp_optional.exists(resp_q[i])) return 1'b0;
    return fwd_q.size() == 0 && sb.quiet();
  endfunction

  function bit selected();
    return target_id == 16'h0000 || match;
  endfunction

  function void enter_hold(string reason);
    ppr_log::debug(1, $sformatf(
                   "model D%0d: error hold (%s)%s", device, reason, hold ? ", already held" : ""));
    if (!hold) holds++;
    hold = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset windows, set by the tests
  // ---------------------------------------------------------------------------
  function void core_reset_begin();
    in_reset = 1'b1;
    fwd_q.delete();
    resp_q.delete();
    foreach (capture_q[g]) capture_q[g].delete();
    sb.flush();
    sb.enabled = 1'b0;
  endfunction

  function void core_reset_end(ppr_chain_bank bank);
    in_reset          = 1'b0;
    ignore_in_before  = $realtime;
    ignore_out_before = $realtime;
    reset_state();
    sync_chains(bank);
    sb.enabled = 1'b1;
  endfunction

  // A stretch of traffic whose outcome the model cannot predict, such as an
  // RX buffer overflow. It ends out of error hold, with the chains as they are.
  function void ignore_begin();
    core_reset_begin();
  endfunction

  function void ignore_end(ppr_chain_bank bank);
    in_reset          = 1'b0;
    hold              = 1'b0;
    ignore_in_before  = $realtime;
    ignore_out_before = $realtime;
    sync_chains(bank);
    sb.enabled = 1'b1;
  endfunction

  function void lane_lost(realtime from_time, realtime to_time);
    lost_from = from_time;
    lost_to   = to_time;
  endfunction

  // ---------------------------------------------------------------------------
  // RAW mode, switched by the test from what the monitors see
  // ---------------------------------------------------------------------------
  // In the loop the device frames nothing and sends nothing of its own, so
  // both streams are left to the block comparison of the test.
  function void raw_loop_begin();
    if (raw_state != RAW_ARMED)
      ppr_log::error($sformatf("model D%0d: loop started without a RAW", device));
    raw_state = RAW_LOOP;
  endfunction

  // The waiting records execute in order once the loop has ended
  function void raw_end();
    ppr_rx_item parked  [$] = raw_parked;
    bit         selected[$] = raw_parked_selected;
    raw_state = RAW_OFF;
    raw_parked.delete();
    raw_parked_selected.delete();
    foreach (parked[i]) begin
      if (parked[i].kind == RX_PKT) act_on(parked[i], selected[i]);
      else stream_error(parked[i], selected[i]);
    end
  endfunction

  // trst_n ends the loop at once and resets the test registers
  function void raw_tap_reset();
    test_reset();
    raw_end();
  endfunction

  // ---------------------------------------------------------------------------
  // Scan layout
  // ---------------------------------------------------------------------------
  function void selected_chans(bit [7:0] id, ref int unsigned chans[$]);
    chans.delete();
    if (id == SCAN_ID_BRIDGE) begin
      if (entry[0] == 16'h0001) chans.push_back(0);
    end else if (id >= 1 && id <= NUM_GROUPS) begin
      for (int c = 0; c < GROUP_CHANS; c++)
      if (entry[id][c]) chans.push_back((id - 1) * GROUP_CHANS + c);
    end else if (id == SCAN_ID_ALL) begin
      for (int g = 1; g <= NUM_GROUPS; g++)
      for (int c = 0; c < GROUP_CHANS; c++)
      if (entry[g][c]) chans.push_back((g - 1) * GROUP_CHANS + c);
    end else if (id == SCAN_ID_BCAST) begin
      for (int g = 1; g <= NUM_GROUPS; g++)
      if (group_set[g-1])
        for (int c = 0; c < GROUP_CHANS; c++)
        if (bcast_entry[c]) chans.push_back((g - 1) * GROUP_CHANS + c);
    end
  endfunction

  function int unsigned ilv();
    return 1 << ilv_log2;
  endfunction

  // Slot count N of a SCAN to id; 0 for an invalid layout
  function int unsigned slots(bit [7:0] id);
    int unsigned chans[$];
    if (id == SCAN_ID_BCAST) return group_set == 0 ? 0 : popcount16(bcast_entry);
    selected_chans(id, chans);
    return chans.size();
  endfunction

  function int unsigned round_size(int unsigned n);
    return round_bits == 0 ? n * ilv() : round_bits;
  endfunction

  function bit layout_ok(bit [7:0] id);
    int unsigned n = slots(id);
    return n > 0 && round_size(n) >= n * ilv() && round_size(n) <= MAX_ROUND_BITS;
  endfunction

  // Expected-and-mask compare sends three sub-rounds per round
  function int unsigned sub_rounds(bit [7:0] id);
    return id == SCAN_ID_BCAST && mode_reg == 2'd2 ? 3 : 1;
  endfunction

  function int unsigned frames_for(bit [7:0] id, bit shift, int unsigned cycles);
    int unsigned n = slots(id);
    int unsigned rounds = shift ? ceil_div(cycles, ilv()) : 0;
    return ceil_div(rounds * sub_rounds(id) * round_size(n), COL_BITS);
  endfunction

  // ---------------------------------------------------------------------------
  // Input stream of the device
  // ---------------------------------------------------------------------------
  function void on_input(ppr_rx_item item);
    bit               act;
    bit               fwd;
    bit         [7:0] code;
    bit               was_selected;
    ppr_rx_item       exp;

    if (in_reset || item.t_start < ignore_in_before
        || (item.t_end >= lost_from && item.t_start <= lost_to)
        || (raw_state == RAW_LOOP && !in_mon.loop_over)) begin
      if (item.kind != RX_FLOW) dropped_inputs++;
      return;
    end

    case (item.kind)
      RX_FLOW: begin
        in_flow_times.push_back(item.t_end);
        in_flow_states.push_back(item.flow);
        return;
      end
      RX_CLEAR: begin
        hold = 1'b0;
        fwd_q.push_back(item);
        return;
      end
      RX_BOND: begin
        if (item.good) fwd_q.push_back(item);
        return;
      end
      RX_STRAY, RX_BREAK: begin
        stream_error(item, selected());
        return;
      end
      default: ;
    endcase

    code         = item.code();
    was_selected = selected();
    case (code)
      CMD_TARGET: begin
        act = 1'b1;
        fwd = 1'b1;
      end
      CMD_CONFIG: begin
        act = target_id == 16'h0000;
        fwd = !act;
      end
      default: begin
        if (code >= RSP_CONFIGR && code <= RSP_BONDR) begin
          act = 1'b0;
          fwd = 1'b1;
        end else begin
          act = was_selected;
          fwd = !was_selected;
        end
      end
    endcase

    if (item.cut) begin
      // A forwarded packet cut by CLEAR or by an accepted S is closed with E
      // and T in the place of any column after its S, or passes cut as it came
      if (fwd && cfg.has_forward && item.reason inside {"cut by CLEAR", "S inside packet"}) begin
        exp = new(RX_PKT);
        exp.cols = item.cols;
        exp.reason = item.reason;
        if (item.reason == "cut by CLEAR") exp.cols.push_back(make_col(COL_E, COL_DATA_E));
        if (stamp_closes) begin
          exp.arrive = item.arrive;
          exp.serial = item.serial;
        end
        closed_early[exp] = 1'b1;
        fwd_q.push_back(exp);
      end

      // A packet ended by framing (an S in it, or past the limit before the
      // cut) failed, so acting on it holds the device
      if (act && item.framing_fail) act_on(item, was_selected);
      else if (act && fail_on_align_cut && item.reason.substr(0, 13) == "alignment lost")
        act_on(item, was_selected);
      return;
    end

    // A forwarded packet past the limit passes whole and counts one framing
    // error. Acting on it fails it at its 1,033rd column.
    if (fwd) begin
      if (cfg.has_forward) begin
        if (item.over_length) long_forwards++;
        fwd_q.push_back(item);
        if (resp_q.size() > 0) busy_at_input[item] = 1'b1;
      end else discards++;
    end
    if (act && raw_state != RAW_OFF) begin
      raw_parked.push_back(item);
      raw_parked_selected.push_back(was_selected);
    end else if (act) begin
      act_on(item, was_selected);
    end
  endfunction

  // A framing error outside a packet or a break of the word stream leaves a
  // FAIL marker in stream order, so behind a RAW it waits with the records
  function void stream_error(ppr_rx_item item, bit was_selected);
    if (raw_state != RAW_OFF) begin
      raw_parked.push_back(item);
      raw_parked_selected.push_back(was_selected);
      return;
    end
    if (item.kind == RX_STRAY) stray_runs++;
    else stream_breaks++;
    if (was_selected && !hold && item.kind == RX_BREAK) break_holds++;
    if (was_selected) enter_hold(item.sprint());
  endfunction

  function void act_on(ppr_rx_item item, bit was_selected);
    bit           [31:0] data       [$];
    ppr_pkt              pkt;
    ppr_pkt_ident        ident;
    ppr_pkt_ident        resp_ident;
    ppr_pkt_reset        reset;
    ppr_pkt_reset        resp_reset;
    ppr_pkt_chsel        chsel;
    ppr_pkt_chsel        resp_chsel;
    ppr_pkt_raw          resp_raw;
    ppr_pkt_scan         scan;

    acted++;
    if (!item.good) begin
      if (was_selected) enter_hold({"failed packet: ", item.reason});
      return;
    end
    item.record(data);
    pkt = ppr_pkt::parse(data);
    if (!pkt.format_ok(cfg)) begin
      if (was_selected) enter_hold({"format error: ", pkt.name()});
      return;
    end

    case (pkt.code)
      CMD_CONFIG: begin
        $cast(ident, pkt);
        target_id = ident.id;
        match     = 1'b0;
        if (!hold) begin
          resp_ident = new(RSP_CONFIGR, ident.id);
          resp_q.push_back(resp_ident);
        end
      end
      CMD_TARGET: begin
        $cast(ident, pkt);
        match = ident.id == target_id;
        if (match && !hold) begin
          resp_ident = new(RSP_TARGETR, target_id);
          resp_q.push_back(resp_ident);
        end
      end
      CMD_RESET: begin
        $cast(reset, pkt);
        if (!hold) begin
          if (reset.reset_type == RESET_TYPE_TRST) begin
            trst_packets++;
            test_reset();
          end else begin
            bridge_reset();
          end
          resp_reset = new(RSP_RESETR, reset.reset_type);
          resp_q.push_back(resp_reset);
        end
      end
      CMD_CHSELECT: begin
        $cast(chsel, pkt);
        if (!hold) begin
          foreach (chsel.entries[i]) begin
            if (chsel.group == GROUP_BCAST) bcast_entry = chsel.entries[i];
            else entry[chsel.group+i] = chsel.entries[i];
          end
          resp_chsel = new(RSP_CHSELECTR);
          resp_chsel.cols = chsel.cols;
          resp_chsel.cols[0][15:8] = RSP_CHSELECTR;
          resp_chsel.unpack();
          resp_q.push_back(resp_chsel);
        end
      end
      CMD_RAW: begin
        if (!hold) begin
          resp_raw = new(RSP_RAWR);
          resp_raw.cols = pkt.cols;
          resp_raw.cols[0][15:8] = RSP_RAWR;
          resp_raw.unpack();
          resp_q.push_back(resp_raw);
          raw_count = resp_raw.count;
          raw_state = RAW_ARMED;
        end
      end
      CMD_SCAN: begin
        $cast(scan, pkt);
        if (!hold) exec_scan(scan);
      end
      default: ppr_log::error($sformatf("model D%0d: %s is not modelled", device, pkt.name()));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // SCAN: capture, shifts and update, and the SCANR it returns
  // ---------------------------------------------------------------------------
  function void exec_scan(ppr_pkt_scan scan);
    int unsigned chans[$];
    int unsigned slot_of[$];
    int unsigned n;
    int unsigned r;
    int unsigned i = ilv();
    int unsigned sub = sub_rounds(scan.id);
    int unsigned reference;
    int unsigned starved_tile;
    bit bcast = scan.id == SCAN_ID_BCAST;
    bit samples[$];
    ppr_pkt_scan resp;
    ppr_update_exp exp;
    bit [NUM_GROUPS-1:0] tiles;

    if (!layout_ok(scan.id)) begin
      enter_hold("layout error");
      return;
    end
    if (scan.frames != frames_for(scan.id, scan.flag(ICSU_S), scan.cycles)) begin
      enter_hold("FRAMES does not match the layout");
      return;
    end
    if (scan.id == SCAN_ID_BRIDGE) begin
      exec_bridge(scan);
      return;
    end

    selected_chans(scan.id, chans);
    n = bcast ? popcount16(bcast_entry) : chans.size();
    r = round_size(n);
    tiles = '0;
    foreach (chans[x]) tiles[chans[x]/GROUP_CHANS] = 1'b1;
    for (reference = 0; reference < NUM_GROUPS && !tiles[reference]; reference++);
    // Slot of each channel; in a broadcast every tile repeats the entry's slots
    foreach (chans[x]) begin
      bit [15:0] below = (16'h1 << (chans[x] % GROUP_CHANS)) - 1;
      slot_of.push_back(bcast ? popcount16(bcast_entry & below) : x);
    end

    // A capture controller that never answers: the SCAN is abandoned
    if (scan.flag(
            ICSU_C
        ) && cfg.has_capture && (capture_timeouts > 0 || (starved & tiles) != 0)) begin
      if (capture_timeouts > 0) capture_timeouts--;
      queue_captures(tiles);
      starved_tile = reference;
      for (int g = NUM_GROUPS - 1; g >= 0; g--) if (tiles[g] && starved[g]) starved_tile = g;
      status_timeout = 1'b1;
      timeout_tile   = starved_tile;
      // Pulses that a tile gave before its reset cut the train short
      foreach (chans[x]) begin
        for (int p = 0; p < partial_pulses[chans[x]/GROUP_CHANS]; p++) begin
          sb.expect_op(chans[x], OP_CAPTURE, 1'b0, scan_seq + 1, p);
          chains[chans[x]].capture();
        end
      end
      enter_hold("capture timeout");
      return;
    end

    scan_seq++;
    scans_executed++;
    if (bcast) bcast_scans++;

    resp        = new(RSP_SCANR);
    resp.id     = scan.id;
    resp.flags  = scan.flags;
    resp.frames = sub > 1 ? ceil_div(ceil_div(scan.cycles, i) * r, COL_BITS) : scan.frames;
    resp.cycles = scan.cycles;
    resp.pack();
    for (int k = 0; k < resp.frames; k++) resp.cols.push_back(32'h0);

    if (scan.flag(ICSU_C)) begin
      queue_captures(tiles);
      foreach (chans[j]) begin
        for (int p = 0; p < capture_pulses; p++) begin
          sb.expect_op(chans[j], OP_CAPTURE, 1'b0, scan_seq, p);
          chains[chans[j]].capture();
        end
      end
    end

    if (scan.flag(ICSU_S)) begin
      for (int k = 0; k < scan.cycles; k++) begin
        int unsigned round = k / i;
        int unsigned slot_bit = k % i;
        bit reference_bits[GROUP_CHANS];

        // Every channel presents its bit before the shift edge
        samples.delete();
        foreach (chans[x]) begin
          samples.push_back(sample (chans[x], k));
          if (chans[x] / GROUP_CHANS == reference) reference_bits[slot_of[x]] = samples[x];
        end

        foreach (chans[x]) begin
          int unsigned c = chans[x];
          int unsigned tile = c / GROUP_CHANS;
          int unsigned j = slot_of[x];
          int unsigned offset = j * i + slot_bit;
          bit          value = scan.get_bit(round * sub * r + offset);
          bit          fail = 1'b0;

          if (!bcast || tile == reference) resp.set_bit(round * r + offset, samples[x]);
          if (bcast && mode_reg == 2'd1) fail = samples[x] != reference_bits[j];
          if (bcast && mode_reg == 2'd2)
            fail = scan.get_bit(
                round * sub * r + 2 * r + offset
            ) && samples[x] != scan.get_bit(
                round * sub * r + r + offset
            );
          if (fail) begin
            cmp_mismatches++;
            cmp_fail[c] = 1'b1;
            if (first_fail[tile] == '1) first_fail[tile] = k;
          end

          sb.expect_op(c, OP_SHIFT, value, scan_seq, k);
          chains[c].shift(value);
        end
      end
    end
    foreach (chans[x]) faults[chans[x]].delete();

    if (scan.flag(ICSU_U)) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!tiles[g]) continue;
        exp         = new();
        exp.seq     = scan_seq;
        exp.group   = g;
        exp.divider = divider();
        foreach (chans[j]) begin
          if (chans[j] / GROUP_CHANS == g) begin
            ppr_chain copy = new();
            copy.copy_from(chains[chans[j]]);
            exp.chans.push_back(chans[j]);
            exp.contents.push_back(copy);
          end
        end
        sb.expect_update(exp);
      end
    end

    resp_q.push_back(resp);
  endfunction

  // ---------------------------------------------------------------------------
  // SCAN to the bridge: one TAP scan, TDO returned as payload
  // ---------------------------------------------------------------------------
  function void exec_bridge(ppr_pkt_scan scan);
    bit          use_ir = scan.flag(ICSU_I);
    int unsigned i = ilv();
    int unsigned r = round_size(1);
    ppr_pkt_scan resp;

    scans_executed++;
    bridge_scans++;
    resp        = new(RSP_SCANR);
    resp.id     = scan.id;
    resp.flags  = scan.flags;
    resp.frames = scan.frames;
    resp.cycles = scan.cycles;
    resp.pack();
    for (int k = 0; k < scan.frames; k++) resp.cols.push_back(32'h0);
    for (int k = 0; k < scan.frames; k++) resp_ignore[resp].push_back(32'h0);

    if (bridge_tdo_unknown && scan.frames > 0)
      for (int k = 0; k < scan.frames; k++) resp_ignore[resp][k] = '1;

    // Capture unless C is clear and the scan continues one parked on the
    // same register. A parked scan that does not continue passes its Update.
    if (scan.flags[2:0] != 3'b000 && (scan.flag(
            ICSU_C
        ) || !bridge_paused || bridge_paused_ir != use_ir)) begin
      if (bridge_paused) bridge_update(bridge_paused_ir);
      bridge_paused = 1'b0;
      bridge_width  = use_ir ? IR_BITS : reg_width(bridge_ir);
      bridge_sr     = use_ir ? jtag_data_t'(4'b0001) : reg_value(bridge_ir);
      bridge_care   = use_ir ? jtag_data_t'(4'hF) : reg_care(bridge_ir);
    end

    if (scan.flag(ICSU_S)) begin
      for (int k = 0; k < scan.cycles; k++) begin
        int unsigned position = (k / i) * r + k % i;
        resp.set_bit(position, bridge_sr[0]);
        if (!bridge_care[0]) resp_ignore[resp][position/32][position%32] = 1'b1;
        bridge_sr = bridge_sr >> 1;
        bridge_sr[bridge_width-1] = scan.get_bit(position);
        bridge_care = bridge_care >> 1;
        bridge_care[bridge_width-1] = 1'b1;
      end
    end

    // Without U every move ends parked in Pause
    if (scan.flag(ICSU_U)) bridge_update(use_ir);
    if (scan.flags[2:0] != 3'b000) begin
      bridge_paused    = !scan.flag(ICSU_U);
      bridge_paused_ir = use_ir;
    end
    resp_q.push_back(resp);
  endfunction

  // ---------------------------------------------------------------------------
  // Output stream of the device
  // ---------------------------------------------------------------------------
  function bit fwd_match(ppr_rx_item exp, ppr_rx_item item);
    if (exp.kind != item.kind) return 1'b0;
    if (item.kind == RX_CLEAR || item.kind == RX_BOND) return 1'b1;
    if (closed_early.exists(exp)) return early_match(exp, item);
    return exp.same_cols(item);
  endfunction

  // The same cut, or the received columns with E and T in place of the last
  // two. Where the RX buffer's XOFF splits the word of an accepted S, the E
  // takes the place of the S instead. A close anywhere else would hide a lost
  // or added column.
  function bit early_match(ppr_rx_item exp, ppr_rx_item item);
    int unsigned kept = item.cols.size() - 1;
    int unsigned sent = exp.cols.size() - (exp.reason == "cut by CLEAR");
    bit          in_place = kept + 2 == sent;
    if (item.cut) begin
      if (item.reason != exp.reason || item.cols.size() != sent) return 1'b0;
      foreach (item.cols[i]) if (item.cols[i] != exp.cols[i]) return 1'b0;
      return 1'b1;
    end
    if (item.good || item.cols.size() < 2) return 1'b0;
    if (!in_place && !(kept == sent && exp.reason == "S inside packet")) return 1'b0;
    if (item.cols[kept].kind != COL_E) return 1'b0;
    for (int i = 0; i < kept; i++) if (item.cols[i] != exp.cols[i]) return 1'b0;
    if (in_place) for (int i = kept; i < sent; i++) if (exp.cols[i].kind == COL_S) return 1'b0;
    return 1'b1;
  endfunction

  function bit resp_match(ppr_pkt exp, ppr_rx_item item);
    bit [31:0] data[$];
    if (item.kind != RX_PKT || !item.good) return 1'b0;
    item.record(data);
    if (data.size() != exp.cols.size()) return 1'b0;
    foreach (data[i]) begin
      bit [31:0] ignore = 32'h0;
      if (resp_ignore.exists(exp) && i >= 3 && i - 3 < resp_ignore[exp].size())
        ignore = resp_ignore[exp][i-3];
      if ((data[i] ^ exp.cols[i]) & ~ignore) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void on_output(ppr_rx_item item);
    if (in_reset || item.t_start < ignore_out_before || raw_state == RAW_LOOP) return;
    if (item.kind == RX_BREAK) return;
    if (item.kind == RX_FLOW) begin
      flow_times.push_back(item.t_end);
      flow_states.push_back(item.flow);
      return;
    end

    ppr_log::checks++;
    if (fwd_q.size() > 0 && fwd_match(fwd_q[0], item)) begin
      ppr_rx_item exp = fwd_q.pop_front();
      // A close in place of columns leaves fewer of them, each in its slot
      if (closed_early.exists(exp) && exp.arrive.size() > item.depart.size())
        exp.arrive = exp.arrive[0:item.depart.size()-1];
      if (meter != null && item.kind == RX_PKT)
        meter.pair(exp, item, resp_q.size() > 0 || busy_at_input.exists(exp));
      if (busy_at_input.exists(exp)) busy_at_input.delete(exp);
      if (closed_early.exists(exp)) closed_early.delete(exp);
      forwards_seen++;
      return;
    end
    if (resp_q.size() > 0 && resp_match(resp_q[0], item)) begin
      item.record(last_resp_data);
      if (resp_q[0].code == RSP_RAWR) rawr_seen++;
      if (resp_ignore.exists(resp_q[0])) resp_ignore.delete(resp_q[0]);
      resp_log.push_back(resp_q.pop_front());
      responses_seen++;
      resp_starts.push_back(item.t_start);
      return;
    end

    // A response that the specification lets the device lose
    if (resp_q.size() > 0 && resp_optional.exists(resp_q[0])) begin
      ppr_log::note($sformatf("D%0d did not return %s, which it may lose", device, resp_q[0].name()
                    ));
      resp_optional.delete(resp_q.pop_front());
      ppr_log::checks--;
      on_output(item);
      return;
    end

    for (int k = 1; k < fwd_q.size(); k++) begin
      if (fwd_match(fwd_q[k], item)) begin
        ppr_log::error($sformatf(
                       "D%0d output: %0d forwarded items lost ahead of %s", device, k, item.sprint()
                       ));
        for (int m = 0; m <= k; m++) void'(fwd_q.pop_front());
        return;
      end
    end
    for (int k = 1; k < resp_q.size(); k++) begin
      if (resp_match(resp_q[k], item)) begin
        ppr_log::error($sformatf(
                       "D%0d output: %0d responses missing ahead of %s, first %s",
                       device,
                       k,
                       resp_q[k].name(),
                       resp_q[0].name()
                       ));
        for (int m = 0; m <= k; m++) void'(resp_q.pop_front());
        return;
      end
    end
    ppr_log::error($sformatf(
                   "D%0d output: unexpected %s; next forward %s; next response %s",
                   device,
                   item.sprint(),
                   fwd_q.size() > 0 ? fwd_q[0].sprint() : "none",
                   resp_q.size() > 0 ? {resp_q[0].name(), resp_q[0].dump()} : "none"
                   ));
    if (resp_q.size() > 0) resp_diff(resp_q[0], item);
  endfunction

  // The first columns in which a response of the expected length differs
  function void resp_diff(ppr_pkt exp, ppr_rx_item item);
    bit [31:0] data[$];
    int unsigned shown;
    item.record(data);
    if (data.size() != exp.cols.size()) return;
    foreach (data[i]) begin
      bit [31:0] ignore = 32'h0;
      if (resp_ignore.exists(exp) && i >= 3 && i - 3 < resp_ignore[exp].size())
        ignore = resp_ignore[exp][i-3];
      if (((data[i] ^ exp.cols[i]) & ~ignore) == 0 || shown >= 8) continue;
      ppr_log::note($sformatf(
                    "D%0d column %0d: got %08h, expected %08h", device, i, data[i], exp.cols[i]));
      shown++;
    end
  endfunction

  function void final_check();
    while (resp_q.size() > 0 && resp_optional.exists(resp_q[0])) void'(resp_q.pop_front());
    if (fwd_q.size() > 0)
      ppr_log::error(
          $sformatf(
          "D%0d: %0d forwarded items never left, first %s", device, fwd_q.size(), fwd_q[0].sprint()
          ));
    if (resp_q.size() > 0)
      ppr_log::error(
          $sformatf(
          "D%0d: %0d responses never arrived, first %s", device, resp_q.size(), resp_q[0].name()));
    sb.final_check();
  endfunction
endclass
