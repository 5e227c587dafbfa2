// =============================================================================
// ppr_test_random.svh : constrained-random commands, features and errors
// =============================================================================

typedef enum {
  CMD_KIND_SCAN,
  CMD_KIND_BIG_SCAN,
  CMD_KIND_CHSEL,
  CMD_KIND_RESET,
  CMD_KIND_TARGET,
  CMD_KIND_CONFIG,
  CMD_KIND_UNKNOWN,
  CMD_KIND_CLEAR,
  CMD_KIND_BRIDGE_WRITE,
  CMD_KIND_BRIDGE_READ,
  CMD_KIND_PIN,
  CMD_KIND_BCAST,
  CMD_KIND_RAW
} cmd_kind_e;

typedef enum {
  FAULT_NONE,
  FAULT_CRC,
  FAULT_E_COLUMN,
  FAULT_FORMAT,
  FAULT_FRAMES,
  FAULT_BIT,
  FAULT_LONG
} fault_e;

// -----------------------------------------------------------------------------
// One random command, or one episode of a feature that needs a quiet link
// -----------------------------------------------------------------------------
class ppr_random_cmd;
  bit                     allow_bcast  = 1'b1;
  bit                     allow_raw    = 1'b1;

  rand cmd_kind_e         kind;
  rand fault_e            fault;
  rand bit          [3:0] icsu;
  rand int unsigned       cycles;
  rand int unsigned       group;
  rand int unsigned       count;
  rand int unsigned       target_pick;
  rand bit          [3:0] reg_code;
  rand bit          [1:0] ilv_log2;
  rand bit                fixed_round;
  rand int unsigned       divider;
  rand int unsigned       pulses;
  rand int unsigned       spacing;
  rand int unsigned       settle;
  rand bit                split;

  localparam int unsigned DRAW_ATTEMPTS = 32;

  // Filled after randomization, because randomize() is slow on arrays
  bit [15:0] entries[$];
  bit [31:0] value;

  constraint c_kind {
    kind dist {
      CMD_KIND_SCAN         := 30,
      CMD_KIND_BIG_SCAN     := 3,
      CMD_KIND_CHSEL        := 14,
      CMD_KIND_RESET        := 5,
      CMD_KIND_TARGET       := 6,
      CMD_KIND_CONFIG       := 3,
      CMD_KIND_UNKNOWN      := 2,
      CMD_KIND_CLEAR        := 4,
      CMD_KIND_BRIDGE_WRITE := 10,
      CMD_KIND_BRIDGE_READ  := 5,
      CMD_KIND_PIN          := 2,
      CMD_KIND_BCAST        := 3,
      CMD_KIND_RAW          := 2
    };
    !allow_bcast -> kind != CMD_KIND_BCAST;
    !allow_raw -> kind != CMD_KIND_RAW;
  }
  constraint c_fault {
    fault dist {
      FAULT_NONE     := 80,
      FAULT_CRC      := 4,
      FAULT_E_COLUMN := 3,
      FAULT_FORMAT   := 4,
      FAULT_FRAMES   := 3,
      FAULT_BIT      := 4,
      FAULT_LONG     := 2
    };
    kind inside {CMD_KIND_CLEAR, CMD_KIND_PIN, CMD_KIND_BCAST, CMD_KIND_RAW} -> fault == FAULT_NONE;
    fault == FAULT_LONG ->
    kind inside {CMD_KIND_SCAN, CMD_KIND_BIG_SCAN, CMD_KIND_CHSEL,
                                        CMD_KIND_RESET, CMD_KIND_UNKNOWN};
  }
  constraint c_fields {
    icsu[3] == 1'b0;
    icsu[1] dist {
      1'b1 := 9,
      1'b0 := 1
    };
    cycles inside {[1 : 160]};
    group inside {[1 : 32]};
    count inside {[1 : 4]};
    group + count <= 33;
    target_pick < 100;
    reg_code inside {IR_IDCODE, IR_SCAN, IR_GROUP, IR_CAPTURE, IR_STATUS, IR_COMPARE, IR_BYPASS};
    divider dist {
      2       := 6,
      [3 : 4] := 1
    };
    pulses inside {[0 : 3]};
    spacing dist {
      [0 :  4] := 8,
      [5 : 63] := 1
    };
    settle inside {[1 : 4]};
  }

  // The solver of Verilator settles each dist bucket before the other
  // constraints and fails where they rule that bucket out, so a failed draw
  // is repeated
  function bit draw();
    for (int attempt = 0; attempt < DRAW_ATTEMPTS; attempt++) if (randomize()) return 1'b1;
    return 1'b0;
  endfunction

  // The kind and fault weights are set aside only when that solver misses
  // the pair through them
  function bit draw_long_scan();
    if (randomize() with {
          kind == CMD_KIND_SCAN;
          fault == FAULT_LONG;
        })
      return 1'b1;
    c_kind.constraint_mode(0);
    c_fault.constraint_mode(0);
    draw_long_scan = randomize() with {
      kind == CMD_KIND_SCAN;
      fault == FAULT_LONG;
    };
    c_kind.constraint_mode(1);
    c_fault.constraint_mode(1);
  endfunction

  function void post_randomize();
    entries.delete();
    for (int i = 0; i < count; i++)
    entries.push_back($urandom_range(3) == 0 ? 16'h0 : 16'($urandom()));
    value = $urandom();
  endfunction
endclass

// -----------------------------------------------------------------------------
// Random traffic with every command and feature, on one device or the ring
// -----------------------------------------------------------------------------
class ppr_test_random_traffic extends ppr_test_capture_base;
  localparam bit [31:0] CAPTURE_RESET = {8'h00, 12'd1024, 4'd2, 6'd1, 2'd0};

  localparam int unsigned QUEUE_MAX = 24;

  int unsigned        commands                       = 100;
  int unsigned        time_limit_us;
  bit                 free_clocks                    = 1'b1;
  int                 bcast_at;
  int                 raw_at;
  int                 long_at;
  bit                 expect_hold;
  bit                 expect_selected;
  int                 dev;

  // Against the behavioural stand-in: no RAW loop, no scan-out faults, and
  // the scan clock divider and SE settle at their reset values
  bit                 standin;

  // Registers and tables of each device as the test expects them when its
  // next packet executes; shadow[d][0] holds the bridge entry
  bit          [31:0] scan_regs       [NUM_DEVICES];
  bit          [31:0] group_regs      [NUM_DEVICES];
  bit          [31:0] capture_regs    [NUM_DEVICES];
  bit          [ 1:0] mode_regs       [NUM_DEVICES];
  bit          [15:0] bcast_entries   [NUM_DEVICES];

  // Features run, for the report
  int unsigned        bridge_writes;
  int unsigned        bridge_reads;
  int unsigned        pin_accesses;
  int unsigned        bcast_episodes;
  int unsigned        compare_reads;
  int unsigned        raw_episodes;
  int unsigned        faults_armed;
  int unsigned        long_packets;

  // +LOST_START=n: n % of the good group SCANs lose the header of their S block
  int unsigned        lost_start_rate;
  int unsigned        lost_starts;

  function new(string name);
    super.new(name);
    min_checks = 300;
    max_cycles = 4_000_000;
    chain_max  = 64;
    max_skew   = 8;
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("COMMANDS=%d", commands));
    void'($value$plusargs("TIME_LIMIT_US=%d", time_limit_us));
    void'($value$plusargs("STANDIN=%d", standin));
    void'($value$plusargs("FREE_CLOCKS=%d", free_clocks));
    void'($value$plusargs("LOST_START=%d", lost_start_rate));
    env.ate.reaction_cycles = $urandom_range(ATE_REACTION_CYCLES);
    env.noisy_links[0]      = 1'b1;
  endfunction

  // Channel c of every tile has the length of channel c of tile 1, so that
  // a broadcast SCAN can leave the tiles of its set alike
  virtual function void setup_chains();
    super.setup_chains();
    for (int d = 0; d < NUM_DEVICES; d++) begin
      for (int c = GROUP_CHANS; c < NUM_CHANS; c++) begin
        env.banks[d].chains[c].resize(env.banks[d].chains[c%GROUP_CHANS].length);
        env.banks[d].chains[c].randomize_cells();
        env.banks[d].shadow[c].copy_from(env.banks[d].chains[c]);
      end
      env.models[d].sync_chains(env.banks[d]);
    end
  endfunction

  // Random bit errors on every lane from the ATE once the link is up,
  // +BIT_ERRORS=n per 10^9 bits
  function void start_bit_errors();
    int unsigned per_billion;
    if ($value$plusargs("BIT_ERRORS=%d", per_billion))
      for (int k = 0; k < link_lanes; k++) env.lanes[0][k].error_rate = real'(per_billion) * 1.0e-9;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected state
  // ---------------------------------------------------------------------------
  // Once the link is quiet the model holds what the device holds
  function void sync_shadow(int d);
    ppr_ref_device m = model(d);
    for (int g = 0; g <= NUM_GROUPS; g++) shadow[d][g] = m.entry[g];
    scan_regs[d]     = m.scan_reg;
    group_regs[d]    = m.group_reg;
    capture_regs[d]  = m.capture_reg;
    mode_regs[d]     = m.mode_reg;
    bcast_entries[d] = m.bcast_entry;
    if (d == dev) begin
      expect_hold     = m.hold;
      expect_selected = m.selected();
    end
  endfunction

  function void sync_all();
    for (int d = 0; d < env.ndev; d++) sync_shadow(d);
  endfunction

  function bit applies(fault_e fault = FAULT_NONE);
    return expect_selected && !expect_hold && fault == FAULT_NONE;
  endfunction

  function void shadow_write(int d, bit [3:0] code, bit [31:0] value);
    case (code)
      IR_SCAN:    scan_regs[d] = value & 32'h0007_FFFF;
      IR_GROUP:   group_regs[d] = value;
      IR_CAPTURE: capture_regs[d] = value & 32'h00FF_FFFF;
      IR_COMPARE: mode_regs[d] = value[1:0];
      default:    ;
    endcase
  endfunction

  function void shadow_test_reset(int d);
    scan_regs[d]    = 32'h0000_0002;
    group_regs[d]   = '0;
    capture_regs[d] = CAPTURE_RESET;
    mode_regs[d]    = '0;
  endfunction

  function bit [31:0] shadow_value(int d, bit [3:0] code);
    case (code)
      IR_SCAN:    return scan_regs[d];
      IR_GROUP:   return group_regs[d];
      IR_CAPTURE: return capture_regs[d];
      IR_COMPARE: return 32'(mode_regs[d]);
      default:    return '0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Scan layout as the test expects it
  // ---------------------------------------------------------------------------
  function int unsigned ilv_of(int d);
    return 1 << scan_regs[d][5:4];
  endfunction

  function int unsigned round_of(int d, int unsigned n);
    return scan_regs[d][18:6] == 0 ? n * ilv_of(d) : scan_regs[d][18:6];
  endfunction

  function int unsigned slots_of(int d, bit [7:0] id);
    if (id == SCAN_ID_BRIDGE) return shadow[d][0] == 16'h0001 ? 1 : 0;
    if (id == SCAN_ID_BCAST) return group_regs[d] == 0 ? 0 : popcount16(bcast_entries[d]);
    return slots(d, id);
  endfunction

  function int unsigned sub_of(int d, bit [7:0] id);
    return id == SCAN_ID_BCAST && mode_regs[d] == 2'd2 ? 3 : 1;
  endfunction

  function bit layout_fits(int d, bit [7:0] id);
    int unsigned n = slots_of(d, id);
    if (id == SCAN_ID_BCAST && !CFG_BUILD.has_compare) return 1'b0;
    return n > 0 && round_of(d, n) >= n * ilv_of(d) && round_of(d, n) <= MAX_ROUND_BITS;
  endfunction

  function int unsigned frames_of(int d, bit [7:0] id, int unsigned cycles);
    int unsigned n = slots_of(d, id);
    return ceil_div(ceil_div(cycles, ilv_of(d)) * sub_of(d, id) * round_of(d, n), COL_BITS);
  endfunction

  // Most shifts whose payload fits in one packet
  function int unsigned max_cycles_of(int d, bit [7:0] id);
    int unsigned bits = sub_of(d, id) * round_of(d, slots_of(d, id));
    if (bits == 0) return 2048;
    return (MAX_PAYLOAD_FRAMES * COL_BITS / bits) * ilv_of(d);
  endfunction

  function ppr_pkt_scan layout_scan(int d, bit [7:0] id, bit [3:0] icsu, int unsigned cycles,
                                    int frames_delta = 0);
    int unsigned frames;
    if (!icsu[ICSU_S]) cycles = 0;
    frames = frames_of(d, id, cycles);
    if (frames_delta < 0 && frames < -frames_delta) frames_delta = 1;
    return ppr_pkt_scan::make(id, icsu, cycles, frames + frames_delta);
  endfunction

  // ---------------------------------------------------------------------------
  // Packet faults
  // ---------------------------------------------------------------------------
  function void send_faulty(ppr_pkt pkt, fault_e fault);
    ppr_tx_item item = new(TX_PACKET);
    item.pkt = pkt;
    case (fault)
      FAULT_CRC: item.crc_xor = 32'h1 << $urandom_range(31);
      FAULT_E_COLUMN: begin
        if (pkt.cols.size() >= 2) item.e_col = $urandom_range(pkt.cols.size(), 2);
        else item.crc_xor = 32'h8000_0000;
      end
      FAULT_LONG: begin
        int unsigned length = $urandom_range(1100, MAX_PACKET_COLS + 1);
        while (pkt.cols.size() + 2 < length) pkt.cols.push_back($urandom());
        long_packets++;
      end
      default:   ;
    endcase
    env.ate.send_item(item);
    if (fault == FAULT_BIT) env.lanes[0][0].flip_bit($urandom_range(BLOCK_BITS - 1));
  endfunction

  // A FRAMES fault keeps the length in step, so only the executor sees it
  function void scan_fault(ppr_pkt_scan pkt, fault_e fault);
    if (fault != FAULT_FORMAT) return;
    pkt.flags[4+$urandom_range(3)] = 1'b1;
    pkt.cols[0] = pkt.s_col(pkt.id, pkt.flags);
  endfunction

  // ---------------------------------------------------------------------------
  // SCAN to groups, all groups and the broadcast set
  // ---------------------------------------------------------------------------
  function bit [7:0] pick_scan_id(ppr_random_cmd cmd);
    bit [7:0] used[$];
    for (int g = 1; g <= NUM_GROUPS; g++)
    if (shadow[dev][g] != 0 && layout_fits(dev, g)) used.push_back(g);
    if (cmd.target_pick < 4) return $urandom_range(NUM_GROUPS, 1);
    if (cmd.target_pick < 24 && layout_fits(dev, SCAN_ID_ALL)) return SCAN_ID_ALL;
    if (cmd.target_pick < 40 && layout_fits(dev, SCAN_ID_BCAST)) return SCAN_ID_BCAST;
    if (used.size() == 0) return $urandom_range(NUM_GROUPS, 1);
    return used[$urandom_range(used.size()-1)];
  endfunction

  task random_scan(ppr_random_cmd cmd);
    bit [7:0] id = pick_scan_id(cmd);
    int unsigned cycles = cmd.cycles;
    ppr_pkt_scan pkt;
    if (cmd.kind == CMD_KIND_BIG_SCAN) cycles = 2048;
    if (layout_fits(dev, id) && cycles > max_cycles_of(dev, id)) cycles = max_cycles_of(dev, id);
    if (cycles == 0) cycles = 1;
    pkt = layout_scan(dev, id, cmd.icsu, cycles,
                      cmd.fault == FAULT_FRAMES ? ($urandom_range(1) ? 1 : -1) : 0);
    scan_fault(pkt, cmd.fault);
    if (applies(cmd.fault) && (!layout_fits(dev, id) || pkt.frames > MAX_PAYLOAD_FRAMES))
      expect_hold = 1'b1;
    if (cmd.fault != FAULT_NONE && expect_selected) expect_hold = 1'b1;
    if (lost_start_rate > 0 && cmd.fault == FAULT_NONE && $urandom_range(
            99
        ) < lost_start_rate) begin
      send_lost_start(pkt);
      return;
    end
    send_faulty(pkt, cmd.fault);
  endtask

  // The rest of the packet is a run of stray columns, which holds a selected
  // device until the next CLEAR
  function void send_lost_start(ppr_pkt pkt);
    ppr_tx_item item = new(TX_PACKET);
    item.pkt       = pkt;
    item.start_col = $urandom_range(WORD_COLS - 1);
    item.sop_sync  = $urandom_range(1) ? 2'b00 : 2'b11;
    env.ate.send_item(item);
    if (expect_selected) expect_hold = 1'b1;
    lost_starts++;
    ppr_log::debug(1, $sformatf("S block of a SCAN to D%0d damaged", dev));
  endfunction

  // ---------------------------------------------------------------------------
  // CH-SELECT of tile groups, the bridge entry and the broadcast entry
  // ---------------------------------------------------------------------------
  task random_chsel(ppr_random_cmd cmd);
    bit [15:0] group = cmd.group;
    bit [15:0] entries[$] = cmd.entries;
    int unsigned pick = $urandom_range(99);
    ppr_pkt_chsel pkt;
    bit ok = applies(cmd.fault);
    if (pick < 8) begin
      group   = 16'h0000;
      entries = '{$urandom_range(5) == 0 ? 16'h0000 : 16'h0001};
    end else if (pick < 18) begin
      group   = GROUP_BCAST;
      entries = '{16'($urandom()) | 16'h1 << $urandom_range(15)};
    end
    pkt = chsel(dev, group, entries, ok);
    if (ok && group == 16'h0000) shadow[dev][0] = entries[0];
    if (ok && group == GROUP_BCAST) begin
      if (CFG_BUILD.has_compare) bcast_entries[dev] = entries[0];
      else expect_hold = 1'b1;
    end
    if (cmd.fault == FAULT_FORMAT) begin
      pkt.count = entries.size() + 2;
      pkt.pack();
      pkt.entries = entries;
    end
    if (cmd.fault != FAULT_NONE && expect_selected) expect_hold = 1'b1;
    send_faulty(pkt, cmd.fault);
  endtask

  // ---------------------------------------------------------------------------
  // Register access through the bridge, in the layout the test expects
  // ---------------------------------------------------------------------------
  function ppr_pkt_scan bridge_pkt(int d, bit use_ir, bit [2:0] csu, int unsigned cycles,
                                   jtag_data_t tdi);
    int unsigned i = ilv_of(d);
    int unsigned r = round_of(d, 1);
    int unsigned frames = ceil_div(ceil_div(cycles, i) * r, COL_BITS);
    ppr_pkt_scan pkt = ppr_pkt_scan::make(SCAN_ID_BRIDGE, {use_ir, csu}, cycles, frames, 1'b1);
    for (int k = 0; k < cycles; k++) pkt.set_bit((k / i) * r + k % i, tdi[k]);
    return pkt;
  endfunction

  function bit bridge_fits(int d, int unsigned cycles);
    return layout_fits(d, SCAN_ID_BRIDGE) &&
        ceil_div(ceil_div(cycles, ilv_of(d)) * round_of(d, 1), COL_BITS) <= MAX_PAYLOAD_FRAMES;
  endfunction

  // An IR scan and a DR scan, the fault on the DR scan. A split DR scan parks
  // in Pause-DR between its two SCANs, only on read-only registers, because a
  // scan parked on a writable register would be updated by a RESET TMS.
  task send_bridge_access(int d, bit [3:0] code, jtag_data_t value, fault_e fault = FAULT_NONE,
                          bit split = 1'b0);
    int unsigned width = model(d).reg_width(code);
    int unsigned first;
    ppr_pkt_scan pkt;
    bit ok;

    if (shadow[d][0] != 16'h0001) begin
      send(chsel(d, 0, '{16'h0001}));
      if (applies()) shadow[d][0] = 16'h0001;
    end
    ok = applies() && layout_fits(d, SCAN_ID_BRIDGE);
    if (applies() && !ok) expect_hold = 1'b1;
    send(bridge_pkt(d, 1'b1, 3'b111, IR_BITS, jtag_data_t'(code)));

    if (split && width > 1 && !model(d).writable(code)) begin
      first = $urandom_range(width - 1, 1);
      send(bridge_pkt(d, 1'b0, 3'b110, first, value));
      width = width - first + $urandom_range(6);
      value = value >> first;
      pkt   = bridge_pkt(d, 1'b0, 3'b011, width, value);
    end else begin
      pkt = bridge_pkt(d, 1'b0, 3'b111, width, value);
    end
    if (fault == FAULT_FRAMES) begin
      pkt.frames += $urandom_range(1) || pkt.frames == 0 ? 1 : -1;
      pkt = ppr_pkt_scan::make(pkt.id, pkt.icsu(), pkt.cycles, pkt.frames);
    end
    scan_fault(pkt, fault);
    send_faulty(pkt, fault);
    if (ok && fault == FAULT_NONE) shadow_write(d, code, value[31:0]);
    if (ok && fault != FAULT_NONE) expect_hold = 1'b1;
  endtask

  // New register values that keep TIMEOUT long enough for every tile clock
  function bit [31:0] new_value(int d, bit [3:0] code, ppr_random_cmd cmd);
    bit [31:0] value = cmd.value;
    int unsigned ilv = 1 << cmd.ilv_log2;
    case (code)
      IR_SCAN: begin
        value[3:0] = standin ? 4'd2 : 4'(cmd.divider);
        value[5:4] = cmd.ilv_log2;
        value[18:6] = !cmd.fixed_round ? 0 : $urandom_range(3) == 0 ? $urandom_range(ilv * 16, 1) :
            $urandom_range(ilv * 16 + 48, ilv * 16);
      end
      IR_GROUP: value = $urandom() & $urandom() & $urandom();
      IR_CAPTURE: begin
        value[1:0]   = cmd.pulses;
        value[7:2]   = cmd.spacing;
        value[11:8]  = standin ? 4'd2 : 4'(cmd.settle);
        value[23:12] = $urandom_range(4095, 1024);
      end
      IR_COMPARE: value[1:0] = $urandom_range(3);
      default:    ;
    endcase
    return value;
  endfunction

  task random_bridge(ppr_random_cmd cmd, bit write);
    bit [3:0] code = cmd.reg_code;
    jtag_data_t value;
    if (write) begin
      bit [3:0] writable[4] = '{IR_SCAN, IR_GROUP, IR_CAPTURE, IR_COMPARE};
      code  = $urandom_range(1) ? IR_SCAN : writable[$urandom_range(3)];
      value = jtag_data_t'(new_value(dev, code, cmd));
      bridge_writes++;
    end else begin
      value = jtag_data_t'(shadow_value(dev, code));
      bridge_reads++;
      if (code == IR_COMPARE) compare_reads++;
    end
    // A register too long for one SCAN in this layout is read through the pin
    if (!bridge_fits(dev, model(dev).reg_width(code))) code = IR_IDCODE;
    send_bridge_access(dev, code, value, cmd.fault, cmd.split);
  endtask

  // ---------------------------------------------------------------------------
  // Pin TAP, after the link has gone quiet
  // ---------------------------------------------------------------------------
  // A RESET TRST may have reset the pin TAP behind the driver's back
  task pin_ready(int d);
    quiet();
    env.jtag[d].tap_reset();
  endtask

  task pin_set(int d, bit [3:0] code, bit [31:0] value);
    pin_ready(d);
    pin_write(d, code, jtag_data_t'(value));
    env.jtag[d].idle(8);
    shadow_write(d, code, value);
    pin_accesses++;
  endtask

  task random_pin(ppr_random_cmd cmd);
    bit [3:0] writable[4] = '{IR_SCAN, IR_GROUP, IR_CAPTURE, IR_COMPARE};
    bit [3:0] code = writable[$urandom_range(3)];
    if (code == IR_COMPARE && $urandom_range(7) != 0) code = IR_SCAN;
    if ($urandom_range(2) != 0) begin
      pin_set(dev, code, new_value(dev, code, cmd));
    end else begin
      pin_ready(dev);
      pin_check(dev, code, "random read");
      pin_accesses++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Episodes start on a quiet link with the target selected and not held
  // ---------------------------------------------------------------------------
  task settle_target();
    quiet();
    if (link_lanes > 1) env.ate.send_bond();
    env.ate.send_link(LINK_CLEAR);
    if (!model(dev).selected()) target(dev);
    quiet();
    sync_all();
  endtask

  // ---------------------------------------------------------------------------
  // Broadcast compare with scan-out faults
  // ---------------------------------------------------------------------------
  function int unsigned slot_chan(bit [15:0] entry, int unsigned j);
    int unsigned count;
    for (int c = 0; c < GROUP_CHANS; c++)
    if (entry[c]) begin
      if (count == j) return c;
      count++;
    end
    return 0;
  endfunction

  // COMPARE is 1,568 bits long, which takes 31 us through the pin
  task set_register(bit [3:0] code, bit [31:0] value, bit by_bridge);
    if (code == IR_COMPARE && bridge_fits(dev, 1568) && $urandom_range(7) != 0) by_bridge = 1'b1;
    if (!bridge_fits(dev, model(dev).reg_width(code))) by_bridge = 1'b0;
    if (by_bridge) send_bridge_access(dev, code, jtag_data_t'(value));
    else pin_set(dev, code, value);
  endtask

  // Built from the model once the link is quiet. In expected-and-mask mode
  // the expected bits come from copies of the reference tile's chains, which
  // follow the SCANs of the episode.
  function ppr_pkt_scan bcast_pkt(bit [3:0] icsu, int unsigned cycles, ppr_chain refs[$],
                                  bit wrong_bit);
    ppr_ref_device m = model(dev);
    int unsigned n = popcount16(m.bcast_entry);
    int unsigned i = m.ilv();
    int unsigned r = m.round_size(n);
    ppr_pkt_scan pkt = ppr_pkt_scan::make(
        SCAN_ID_BCAST, icsu, cycles, m.frames_for(SCAN_ID_BCAST, 1'b1, cycles)
    );
    if (m.sub_rounds(SCAN_ID_BCAST) == 1) return pkt;
    if (icsu[ICSU_C]) foreach (refs[j]) repeat (m.capture_pulses) refs[j].capture();
    for (int k = 0; k < cycles; k++) begin
      for (int j = 0; j < n; j++) begin
        int unsigned position = (k / i) * 3 * r + j * i + k % i;
        pkt.set_bit(position + r, refs[j].scan_out());
        pkt.set_bit(position + 2 * r, $urandom_range(9) != 0);
        refs[j].shift(pkt.get_bit(position));
      end
    end
    if (wrong_bit) begin
      int unsigned k = $urandom_range(cycles - 1);
      int unsigned position = (k / i) * 3 * r + $urandom_range(n - 1) * i + k % i;
      pkt.set_bit(position + r, ~pkt.get_bit(position + r));
      pkt.set_bit(position + 2 * r, 1'b1);
    end
    return pkt;
  endfunction

  task bcast_episode();
    ppr_ref_device m = model(dev);
    bit [15:0] entry = 16'($urandom() & $urandom()) | 16'h1 << $urandom_range(15);
    bit [31:0] tiles = 0;
    bit [1:0] mode = $urandom_range(1) ? 2'd1 : 2'd2;
    bit by_bridge;
    int unsigned n = popcount16(entry);
    int unsigned ilv_log2 = $urandom_range(3);
    int unsigned flush = 1;
    int unsigned reference;
    int unsigned scans = $urandom_range(3, 1);
    bit [31:0] scan_value;
    ppr_chain refs[$];

    settle_target();
    by_bridge = $urandom_range(2) != 0 && layout_fits(dev, SCAN_ID_BRIDGE);
    if ($urandom_range(7) == 0) tiles = '1;
    else repeat ($urandom_range(5, 1)) tiles[$urandom_range(NUM_GROUPS-1)] = 1'b1;
    for (reference = 0; !tiles[reference]; reference++);
    scan_value = scan_regs[dev];
    scan_value[5:4] = ilv_log2;
    scan_value[18:6] = $urandom_range(1) ? 0 : n * (1 << ilv_log2) + $urandom_range(24);
    ppr_log::debug(1, $sformatf(
                   "D%0d broadcast: entry %04h tiles %08h mode %0d scan %08h by %s",
                   dev,
                   entry,
                   tiles,
                   mode,
                   scan_value,
                   by_bridge ? "bridge" : "pin"
                   ));
    bcast_episodes++;

    // Set-up, then a SCAN that shifts the same bits into every tile of the set
    set_register(IR_SCAN, scan_value, by_bridge);
    set_register(IR_GROUP, tiles, by_bridge);
    set_register(IR_COMPARE, 32'd1, by_bridge);
    send(chsel(dev, GROUP_BCAST, '{entry}));
    bcast_entries[dev] = entry;
    for (int c = 0; c < GROUP_CHANS; c++)
      if (entry[c] && env.banks[dev].chains[c].length > flush)
        flush = env.banks[dev].chains[c].length;
    send(layout_scan(dev, SCAN_ID_BCAST, 4'b0010, flush));
    set_register(IR_COMPARE, 32'(mode), by_bridge);
    quiet();
    if (m.hold || m.bcast_entry != entry || m.group_set != tiles || m.mode_reg != mode) begin
      ppr_log::note($sformatf(
                    "D%0d: broadcast set-up lost (hold %0b entry %04h tiles %08h mode %0d), episode skipped",
                    dev,
                    m.hold,
                    m.bcast_entry,
                    m.group_set,
                    m.mode_reg
                    ));
      sync_all();
      return;
    end

    // Faults only before the first SCAN, since the tile models count shifts
    // from the moment a fault is armed
    for (int j = 0; j < n; j++) begin
      ppr_chain copy = new();
      copy.copy_from(m.chains[reference*GROUP_CHANS+slot_chan(entry, j)]);
      refs.push_back(copy);
    end
    for (int s = 0; s < scans; s++) begin
      bit [3:0] icsu = {1'b0, 1'($urandom_range(1)), 1'b1, 1'($urandom_range(1))};
      int unsigned cycles = $urandom_range(80, 1);
      if (cycles > max_cycles_of(dev, SCAN_ID_BCAST)) cycles = max_cycles_of(dev, SCAN_ID_BCAST);
      if (s == 0 && !standin) begin
        repeat ($urandom_range(
            4
        )) begin
          int unsigned tile;
          int unsigned chan;
          int unsigned shift;
          // Without C the bit before the first shift is already on the port
          int unsigned first = icsu[ICSU_C] ? 0 : 1;
          if (cycles <= first) break;
          do tile = $urandom_range(NUM_GROUPS - 1); while (!tiles[tile]);
          chan  = tile * GROUP_CHANS + slot_chan(entry, $urandom_range(n - 1));
          shift = $urandom_range(cycles - 1, first);
          env.banks[dev].inject_fault(chan, shift);
          m.inject_fault(chan, shift);
          faults_armed++;
        end
      end
      send(bcast_pkt(icsu, cycles, refs, $urandom_range(5) == 0));
    end

    // Results through the bridge, which the model checks bit for bit, or the pin
    if ($urandom_range(7) != 0 && bridge_fits(dev, 1568)) begin
      send_bridge_access(dev, IR_COMPARE, jtag_data_t'(mode));
    end else begin
      pin_ready(dev);
      check_compare($sformatf("D%0d broadcast episode %0d", dev, bcast_episodes), dev);
    end
    compare_reads++;
  endtask

  // ---------------------------------------------------------------------------
  // RAW loop, ended by COUNT, a CLEAR block or trst_n, then CLEAR and BOND
  // ---------------------------------------------------------------------------
  task raw_episode();
    string names[3] = '{"raw_count", "raw_clear", "raw_trst"};
    ppr_test_raw_loop raw;
    real rates[NUM_LANES];
    int unsigned bonds = env.mons[env.last_link()].bond_items;

    // In the ring the loop is checked in a device that the previous one
    // feeds, which the monitors follow on x1 links only
    if (env.ndev > 1 && link_lanes > 1) return;
    if (env.ndev > 1 && dev == 0) dev = $urandom_range(env.ndev - 1, 1);
    settle_target();
    raw     = new(names[$urandom_range(2)]);
    raw.env = env;
    raw.vif = vif;
    raw.dev = dev;
    if (raw.ending == RAW_END_COUNT)
      raw.count = env.ndev > 1 ? $urandom_range(6, 1) : $urandom_range(300, 1);
    else raw.count = 0;
    raw_episodes++;
    ppr_log::note($sformatf("D%0d: RAW episode %s, count %0d", dev, names[raw.ending], raw.count));

    // The looped blocks are compared with those the ATE sent
    foreach (rates[k]) begin
      rates[k] = env.lanes[0][k].error_rate;
      env.lanes[0][k].error_rate = 0.0;
    end
    raw.enter_loop();
    if (env.ndev > 1) raw.ring_pattern();
    else raw.single_pattern();
    raw.leave_loop();

    env.ate.send_link(LINK_CLEAR);
    env.ate.send_bond();
    for (int i = 0; i < 20000 && env.mons[env.last_link()].bond_items == bonds; i++)
      @(posedge vif.ate_clk);
    ppr_log::check(env.mons[env.last_link()].bond_items > bonds, "no BOND set came back after RAW");
    quiet();
    foreach (rates[k]) env.lanes[0][k].error_rate = rates[k];
    sync_all();
  endtask

  // ---------------------------------------------------------------------------
  // Packets over the length limit: a response, which every device forwards
  // whole, and a SCAN that the target acts on and fails
  // ---------------------------------------------------------------------------
  task long_episode();
    ppr_random_cmd cmd = new();
    ppr_pkt response = new(RSP_CONFIGR + $urandom_range(RSP_BONDR - RSP_CONFIGR));
    response.pack();
    send_faulty(response, FAULT_LONG);
    if (!cmd.draw_long_scan()) ppr_log::error("command randomization failed");
    random_scan(cmd);
  endtask

  // ---------------------------------------------------------------------------
  // One command
  // ---------------------------------------------------------------------------
  task one_command(ppr_random_cmd cmd);
    ppr_pkt pkt;
    ppr_pkt_reset reset;
    fault_e fault = cmd.fault;

    case (cmd.kind)
      CMD_KIND_SCAN, CMD_KIND_BIG_SCAN: begin
        random_scan(cmd);
        return;
      end
      CMD_KIND_CHSEL: begin
        random_chsel(cmd);
        return;
      end
      CMD_KIND_BRIDGE_WRITE, CMD_KIND_BRIDGE_READ: begin
        random_bridge(cmd, cmd.kind == CMD_KIND_BRIDGE_WRITE);
        return;
      end
      CMD_KIND_PIN: begin
        random_pin(cmd);
        return;
      end
      CMD_KIND_BCAST: begin
        bcast_episode();
        return;
      end
      CMD_KIND_RAW: begin
        raw_episode();
        return;
      end
      CMD_KIND_RESET: begin
        reset = reset_pkt(
            fault == FAULT_FORMAT ? 16'h0002 + $urandom_range(7) : 16'($urandom_range(1)));
        if (cmd.split && cmd.fixed_round) scan_ahead(cmd);
        if (applies(fault) && reset.reset_type == RESET_TYPE_TRST) shadow_test_reset(dev);
        pkt = reset;
      end
      CMD_KIND_TARGET: begin
        if (env.ndev == 1 && $urandom_range(2) == 0) begin
          pkt = target_pkt(16'h0009);
          expect_selected = 1'b0;
        end else begin
          pkt = target_pkt(dev + 1);
          expect_selected = 1'b1;
        end
      end
      CMD_KIND_CONFIG: pkt = config_pkt(16'h0100 + $urandom_range(255));
      CMD_KIND_UNKNOWN: begin
        // Now and then a response code, which every device forwards
        if (fault == FAULT_LONG && $urandom_range(1)) begin
          pkt = new(RSP_CONFIGR + $urandom_range(RSP_BONDR - RSP_CONFIGR));
          pkt.pack();
          send_faulty(pkt, fault);
          return;
        end
        pkt = new(8'h08 + $urandom_range(8'h70));
        pkt.pack();
        repeat ($urandom_range(3)) pkt.cols.push_back($urandom());
        if (expect_selected) expect_hold = 1'b1;
      end
      default: begin
        env.ate.send_link(LINK_CLEAR);
        expect_hold = 1'b0;
        return;
      end
    endcase

    if (fault != FAULT_NONE && expect_selected && cmd.kind != CMD_KIND_CONFIG) expect_hold = 1'b1;
    send_faulty(pkt, fault);
    if (cmd.kind == CMD_KIND_RESET && cmd.split) capture_behind(cmd);
  endtask

  // Now and then a RESET follows a SCAN that is still shifting, and a
  // capture follows the RESET. Each must use the registers in force at its
  // own place in the stream.
  task scan_ahead(ppr_random_cmd cmd);
    bit [7:0] id = pick_scan_id(cmd);
    int unsigned cycles = $urandom_range(100, 40);
    if (!applies() || !layout_fits(dev, id)) return;
    if (cycles > max_cycles_of(dev, id)) cycles = max_cycles_of(dev, id);
    send(layout_scan(dev, id, 4'b0011, cycles));
  endtask

  task capture_behind(ppr_random_cmd cmd);
    bit [7:0] id = pick_scan_id(cmd);
    int unsigned cycles = cmd.cycles;
    if (!applies() || !layout_fits(dev, id)) return;
    if (cycles > max_cycles_of(dev, id)) cycles = max_cycles_of(dev, id);
    send(layout_scan(dev, id, 4'b0111, cycles));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  virtual task body();
    ppr_random_cmd cmd = new();

    start_bit_errors();
    enumerate();
    sync_all();

    // Channels, the bridge, and an interleave and capture train of their own
    // for every device
    for (int d = env.ndev - 1; d >= 0; d--) begin
      target(d);
      dev             = d;
      expect_selected = 1'b1;
      expect_hold     = 1'b0;
      send(chsel(
           d,
           1,
           '{16'($urandom() | 1), 16'($urandom() | 2), 16'($urandom() | 4), 16'($urandom() | 8)}
           ));
      send(chsel(d, 0, '{16'h0001}));
      shadow[d][0] = 16'h0001;
      if (CFG_BUILD.has_compare) send(chsel(d, GROUP_BCAST, '{16'($urandom() | 1)}));
      send_bridge_access(d, IR_SCAN, jtag_data_t'({
                         13'd0, 13'd0, 2'($urandom_range(3)), 4'(standin ? 2 : $urandom_range(3, 2))
                         }));
      send_bridge_access(d, IR_CAPTURE, jtag_data_t'({
                         8'h00,
                         12'($urandom_range(4095, 1024)),
                         4'(standin ? 2 : $urandom_range(4, 1)),
                         6'($urandom_range(4)),
                         2'($urandom_range(3))
                         }));
    end
    quiet();
    sync_all();

    // Tile clocks run free from here on, each from a phase of its own, which
    // the set-up above does without to save run time
    if (free_clocks)
      for (int d = 0; d < env.ndev; d++) begin
        env.tile_clocks[d].free_running = 1'b1;
        for (int g = 0; g < NUM_GROUPS; g++) env.tile_clocks[d].keep_alive(g, 1);
      end
    cmd.allow_bcast = CFG_BUILD.has_compare;
    cmd.allow_raw   = CFG_BUILD.has_raw && !standin && (env.ndev == 1 || link_lanes == 1);
    bcast_at        = cmd.allow_bcast ? $urandom_range(commands < 20 ? commands - 1 : 19) : -1;
    raw_at          = cmd.allow_raw ? $urandom_range(commands < 20 ? commands - 1 : 19) : -1;
    long_at         = $urandom_range(commands < 20 ? commands - 1 : 19);

    for (int i = 0; i < commands; i++) begin
      // The ATE queue is kept short, so that the run follows the time limit
      while (env.ate.queue.size() > QUEUE_MAX) @(posedge vif.ate_clk);
      if (time_limit_us > 0 && $realtime > time_limit_us * 1us) begin
        ppr_log::note($sformatf("time limit reached after %0d commands", i));
        if (i <= long_at) long_episode();
        if (i <= bcast_at) bcast_episode();
        if (i <= raw_at) raw_episode();
        break;
      end
      if (!cmd.draw()) ppr_log::error("command randomization failed");
      // Every run holds a broadcast episode and a RAW episode at least
      if (i == bcast_at) cmd.kind = CMD_KIND_BCAST;
      if (i == raw_at) cmd.kind = CMD_KIND_RAW;
      if (i % 40 == 39 || (env.ndev > 1 && cmd.kind == CMD_KIND_TARGET)) begin
        // A bit error can cost the alignment, which only a BOND set restores
        if (link_lanes > 1) env.ate.send_bond();
        env.ate.send_link(LINK_CLEAR);
        quiet();
        if (env.ndev > 1) begin
          dev = $urandom_range(env.ndev - 1);
          target(dev);
        end
        sync_all();
        if (cmd.kind == CMD_KIND_TARGET) continue;
      end
      if (expect_hold && $urandom_range(1) == 0) begin
        env.ate.send_link(LINK_CLEAR);
        expect_hold = 1'b0;
      end
      ppr_log::debug(1, $sformatf(
                     "command %0d: %s %s to D%0d", i, cmd.kind.name(), cmd.fault.name(), dev));
      one_command(cmd);
      if (i == long_at) long_episode();
      if ($urandom_range(9) == 0) env.wait_cycles($urandom_range(400));
    end
    env.ate.send_link(LINK_CLEAR);
    quiet();

    // Registers after every write of the run, pin against model
    for (int d = 0; d < env.ndev; d++) begin
      env.jtag[d].tap_reset();
      for (int code = IR_SCAN; code <= IR_CAPTURE; code++) pin_check(d, code, "end of run");
    end
  endtask

  virtual function void final_check();
    int unsigned bcast_scans;
    int unsigned bridge_scans;
    int unsigned mismatches;
    if (lost_start_rate > 0) begin
      ppr_log::check(lost_starts > 0, "no SCAN lost its S block");
      ppr_log::check(env.mons[0].framing_runs >= lost_starts, $sformatf(
                     "%0d runs of stray columns for %0d lost packet starts",
                     env.mons[0].framing_runs,
                     lost_starts
                     ));
      ppr_log::note(
          $sformatf(
          "%0d packet starts lost, %0d stray runs on link 0", lost_starts, env.mons[0].framing_runs
          ));
    end
    for (int d = 0; d < env.ndev; d++) begin
      bcast_scans += env.models[d].bcast_scans;
      bridge_scans += env.models[d].bridge_scans;
      mismatches += env.models[d].cmp_mismatches;
    end
    ppr_log::note($sformatf(
                  "random features: %0d bridge writes, %0d bridge reads, %0d pin accesses, %0d broadcast episodes, %0d COMPARE reads, %0d faults, %0d RAW episodes, %0d broadcast and %0d bridge SCANs executed, %0d compare mismatches, %0d packets over the length limit",
                  bridge_writes,
                  bridge_reads,
                  pin_accesses,
                  bcast_episodes,
                  compare_reads,
                  faults_armed,
                  raw_episodes,
                  bcast_scans,
                  bridge_scans,
                  mismatches,
                  long_packets
                  ));
  endfunction
endclass
