// =============================================================================
// ppr_test_random.svh : constrained-random commands with errors
// =============================================================================

typedef enum {
  CMD_KIND_SCAN,
  CMD_KIND_BIG_SCAN,
  CMD_KIND_CHSEL,
  CMD_KIND_RESET,
  CMD_KIND_TARGET,
  CMD_KIND_CONFIG,
  CMD_KIND_UNKNOWN,
  CMD_KIND_CLEAR
} cmd_kind_e;

typedef enum {
  FAULT_NONE,
  FAULT_CRC,
  FAULT_E_COLUMN,
  FAULT_FORMAT,
  FAULT_FRAMES,
  FAULT_BIT
} fault_e;

class ppr_random_cmd;
  rand cmd_kind_e         kind;
  rand fault_e            fault;
  rand bit          [3:0] icsu;
  rand int unsigned       cycles;
  rand int unsigned       group;
  rand int unsigned       count;
  rand bit                all_groups;

  constraint c_kind {
    kind dist {
      CMD_KIND_SCAN     := 40,
      CMD_KIND_BIG_SCAN := 6,
      CMD_KIND_CHSEL    := 18,
      CMD_KIND_RESET    := 5,
      CMD_KIND_TARGET   := 8,
      CMD_KIND_CONFIG   := 4,
      CMD_KIND_UNKNOWN  := 2,
      CMD_KIND_CLEAR    := 4
    };
  }
  constraint c_fault {
    fault dist {
      FAULT_NONE     := 82,
      FAULT_CRC      := 4,
      FAULT_E_COLUMN := 3,
      FAULT_FORMAT   := 4,
      FAULT_FRAMES   := 3,
      FAULT_BIT      := 4
    };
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
  }
endclass

class ppr_test_random_traffic extends ppr_test;
  int unsigned commands         = 150;
  bit          expect_hold;
  bit          expect_selected;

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
    env.ate.reaction_cycles = $urandom_range(ATE_REACTION_CYCLES);
    env.noisy_links[0]      = 1'b1;
  endfunction

  // Random bit errors on every lane from the ATE once the link is up,
  // +BIT_ERRORS=n per 10^9 bits
  function void start_bit_errors();
    int unsigned per_billion;
    if ($value$plusargs("BIT_ERRORS=%d", per_billion))
      for (int k = 0; k < link_lanes; k++) env.lanes[0][k].error_rate = real'(per_billion) * 1.0e-9;
  endfunction

  function bit [7:0] pick_scan_id(int dev, bit all_groups);
    int unsigned used[$];
    if (all_groups) return SCAN_ID_ALL;
    for (int g = 1; g <= NUM_GROUPS; g++) if (shadow[dev][g] != 0) used.push_back(g);
    if (used.size() == 0 || $urandom_range(24) == 0) return $urandom_range(NUM_GROUPS, 1);
    return used[$urandom_range(used.size()-1)];
  endfunction

  function void send_faulty(ppr_pkt pkt, fault_e fault);
    ppr_tx_item item = new(TX_PACKET);
    item.pkt = pkt;
    case (fault)
      FAULT_CRC: item.crc_xor = 32'h1 << $urandom_range(31);
      FAULT_E_COLUMN: begin
        if (pkt.cols.size() >= 2) item.e_col = $urandom_range(pkt.cols.size(), 2);
        else item.crc_xor = 32'h8000_0000;
      end
      default:   ;
    endcase
    env.ate.send_item(item);
    if (fault == FAULT_BIT) env.lanes[0][0].flip_bit($urandom_range(BLOCK_BITS - 1));
  endfunction

  task one_command(int dev, ppr_random_cmd cmd);
    ppr_pkt              pkt;
    ppr_pkt_scan         scan_pkt;
    ppr_pkt_chsel        chsel_pkt;
    ppr_pkt_reset        reset;
    bit           [15:0] entries           [$];
    bit                  applies;
    fault_e              fault = cmd.fault;

    case (cmd.kind)
      CMD_KIND_SCAN, CMD_KIND_BIG_SCAN: begin
        bit [7:0]    id = pick_scan_id(dev, cmd.all_groups);
        int unsigned cycles = cmd.cycles;
        int unsigned n = slots(dev, id);
        if (cmd.kind == CMD_KIND_BIG_SCAN && n > 0) cycles = MAX_PAYLOAD_FRAMES * COL_BITS / n;
        if (cycles > 2048) cycles = 2048;
        scan_pkt = scan(dev, id, cmd.icsu, cycles,
                        fault == FAULT_FRAMES ? ($urandom_range(1) ? 1 : -1) : 0);
        if (fault == FAULT_FRAMES) begin
          // Length still matches FRAMES, so only the executor sees the fault
          fault = FAULT_NONE;
        end else if (fault == FAULT_FORMAT) begin
          scan_pkt.flags[4+$urandom_range(3)] = 1'b1;
          scan_pkt.cols[0] = scan_pkt.s_col(scan_pkt.id, scan_pkt.flags);
        end
        pkt = scan_pkt;
      end
      CMD_KIND_CHSEL: begin
        for (int i = 0; i < cmd.count; i++)
        entries.push_back($urandom_range(3) == 0 ? 16'h0 : 16'($urandom()));
        applies   = expect_selected && !expect_hold && fault == FAULT_NONE;
        chsel_pkt = chsel(dev, cmd.group, entries, applies);
        if (fault == FAULT_FORMAT) begin
          chsel_pkt.count = cmd.count + 2;
          chsel_pkt.pack();
          chsel_pkt.entries = entries;
        end
        pkt = chsel_pkt;
      end
      CMD_KIND_RESET: begin
        reset = reset_pkt(
            fault == FAULT_FORMAT ? 16'h0002 + $urandom_range(7) : 16'($urandom_range(1)));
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
  endtask

  virtual task body();
    ppr_random_cmd cmd = new();
    int            dev = 0;

    start_bit_errors();
    enumerate();
    for (int d = env.ndev - 1; d >= 0; d--) begin
      target(d);
      send(chsel(
           d,
           1,
           '{16'($urandom() | 1), 16'($urandom() | 2), 16'($urandom() | 4), 16'($urandom() | 8)}
           ));
    end
    expect_selected = 1'b1;
    for (int i = 0; i < commands; i++) begin
      if (!cmd.randomize()) ppr_log::error("command randomization failed");
      if (i % 40 == 39 || (env.ndev > 1 && cmd.kind == CMD_KIND_TARGET)) begin
        // A bit error can cost the alignment, which only a BOND set restores
        if (link_lanes > 1) env.ate.send_bond();
        env.ate.send_link(LINK_CLEAR);
        expect_hold = 1'b0;
        quiet();
        if (env.ndev > 1) begin
          dev = $urandom_range(env.ndev - 1);
          target(dev);
          expect_selected = 1'b1;
        end
        if (cmd.kind == CMD_KIND_TARGET) continue;
      end
      if (expect_hold && $urandom_range(1) == 0) begin
        env.ate.send_link(LINK_CLEAR);
        expect_hold = 1'b0;
      end
      one_command(dev, cmd);
      if ($urandom_range(9) == 0) env.wait_cycles($urandom_range(400));
    end
    env.ate.send_link(LINK_CLEAR);
    quiet();
  endtask
endclass
