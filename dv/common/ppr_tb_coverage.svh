// =============================================================================
// ppr_tb_coverage.svh : functional coverage of the top-level runs
// =============================================================================

typedef class ppr_env;

// Error conditions of the error table, one code each
typedef enum int unsigned {
  ERR_CODE,
  ERR_E_COLUMN,
  ERR_CRC,
  ERR_FRAMING,
  ERR_FORMAT,
  ERR_OVERFLOW,
  ERR_FRAMES,
  ERR_ALIGNMENT,
  ERR_CAPTURE_TIMEOUT
} cov_error_e;

// Framing errors one by one
typedef enum int unsigned {
  FRAME_NONE,
  FRAME_S_TOO_CLOSE,
  FRAME_S_INSIDE,
  FRAME_P_INSIDE,
  FRAME_TOO_LONG,
  FRAME_CLEAR,
  FRAME_LOCK_LOST,
  FRAME_OTHER
} cov_framing_e;

// Round size against N x I
typedef enum int unsigned {
  ROUND_NATURAL,
  ROUND_EXACT,
  ROUND_PADDED,
  ROUND_BAD
} cov_round_e;

// End of a RAW loop
typedef enum int unsigned {
  RAW_END_COUNT,
  RAW_END_CLEAR,
  RAW_END_TRST
} cov_raw_end_e;

// Corner cases
typedef enum int unsigned {
  CORNER_CRC_LAST_FRAME,
  CORNER_CRC_FULL_SCAN,
  CORNER_E_LAST_FRAME,
  CORNER_XOFF_IN_PACKET,
  CORNER_XON_IN_PACKET,
  CORNER_XOFF_OUT_PACKET,
  CORNER_TARGET_WORD_X1,
  CORNER_TARGET_WORD_BONDED,
  CORNER_DELETE_ONE_LANE,
  CORNER_DELETE_LANES,
  CORNER_TRST_PIN_SHIFT,
  CORNER_TRST_PIN_TAP_SHIFT,
  CORNER_TRST_PACKET_SHIFT
} cov_corner_e;

class ppr_coverage;
  ppr_env                env;

  // State of the model ahead of each input item
  int unsigned           acted_before     [NUM_DEVICES];
  int unsigned           scans_before     [NUM_DEVICES];
  int unsigned           mismatches_before[NUM_DEVICES];
  int unsigned           trst_before      [NUM_DEVICES];
  bit                    hold_before      [NUM_DEVICES];
  bit                    selected_before  [NUM_DEVICES];
  bit                    timeout_before   [NUM_DEVICES];
  bit                    layout_before    [NUM_DEVICES];
  int unsigned           frames_before    [NUM_DEVICES];
  int unsigned           ilv_before       [NUM_DEVICES];
  cov_round_e            round_before     [NUM_DEVICES];

  // Last packet end on each input link, for packets that share a word
  bit              [7:0] last_code        [NUM_DEVICES];
  longint unsigned       last_end_col     [NUM_DEVICES];

  // RAW loops and pin resets
  bit                    raw_trst         [NUM_DEVICES];
  bit                    raw_looping      [NUM_DEVICES];
  int unsigned           raw_resets       [NUM_DEVICES];

  // Hits of every bin, printed at the end of the run because the coverage
  // query of a covergroup does not give its bins in every simulator
  int unsigned           hits[string];

  // ---------------------------------------------------------------------------
  // Covergroups
  // ---------------------------------------------------------------------------
  // Width times 256 plus the skew in blocks, up to 255
  covergroup cg_link with function sample (int unsigned link_case);
    cp_link: coverpoint link_case {
      bins x1 = {256};
      bins x2_skew_0 = {512};
      bins x2_skew_1_to_63 = {[513 : 575]};
      bins x2_skew_64 = {576};
      bins x4_skew_0 = {1024};
      bins x4_skew_1_to_63 = {[1025 : 1087]};
      bins x4_skew_64 = {1088};
    }
  endgroup

  covergroup cg_layout with function sample (int unsigned ilv, int unsigned round);
    cp_ilv: coverpoint ilv {bins i1 = {1}; bins i2 = {2}; bins i4 = {4}; bins i8 = {8};}
    cp_round: coverpoint round {
      bins natural = {ROUND_NATURAL};
      bins exact = {ROUND_EXACT};
      bins padded = {ROUND_PADDED};
      bins layout_error = {ROUND_BAD};
    }
    cx_ilv_round: cross cp_ilv, cp_round;
  endgroup

  covergroup cg_chsel with function sample (
      bit [15:0] group, int unsigned count, int unsigned channels
  );
    cp_group: coverpoint group {
      bins bridge = {0};
      bins group_1 = {1};
      bins groups_2_to_31 = {[2 : 31]};
      bins group_32 = {32};
      bins broadcast = {16'h00FE};
    }
    cp_count: coverpoint count {bins one = {1}; bins two_to_31 = {[2 : 31]}; bins all_32 = {32};}
    cp_channels: coverpoint channels {
      bins none = {0}; bins one = {1}; bins two_to_15 = {[2 : 15]}; bins all_16 = {16};
    }
  endgroup

  covergroup cg_scan with function sample (bit [7:0] id, bit [3:0] icsu);
    cp_id: coverpoint id {
      bins bridge = {0};
      bins group_1 = {1};
      bins groups_2_to_31 = {[2 : 31]};
      bins group_32 = {32};
      bins all = {8'hFF};
      bins broadcast = {8'hFE};
    }
    cp_icsu: coverpoint icsu {
      bins none = {4'b0000};
      bins u = {4'b0001};
      bins s = {4'b0010};
      bins su = {4'b0011};
      bins c = {4'b0100};
      bins cu = {4'b0101};
      bins cs = {4'b0110};
      bins csu = {4'b0111};
      bins i = {4'b1000};
      bins iu = {4'b1001};
      bins is = {4'b1010};
      bins isu = {4'b1011};
      bins ic = {4'b1100};
      bins icu = {4'b1101};
      bins ics = {4'b1110};
      bins icsu = {4'b1111};
    }
  endgroup

  covergroup cg_capture with function sample (int unsigned pulses, int unsigned spacing);
    cp_pulses: coverpoint pulses {bins p1 = {1}; bins p2 = {2}; bins p3 = {3}; bins p4 = {4};}
    cp_spacing: coverpoint spacing {
      bins s1 = {1}; bins s2 = {2}; bins s3_to_62 = {[3 : 62]}; bins s63 = {63};
    }
    cx_pulses_spacing: cross cp_pulses, cp_spacing;
  endgroup

  covergroup cg_compare with function sample (bit [1:0] mode, bit fail);
    cp_mode: coverpoint mode {bins off = {0, 3}; bins tile = {1}; bins expected = {2};}
    cp_fail: coverpoint fail {bins pass = {0}; bins fail = {1};}
    // MODE 0 and 3 compare nothing, so they cannot fail
    cx_mode_fail: cross cp_mode, cp_fail{
      ignore_bins off_fail = binsof (cp_mode.off) && binsof (cp_fail.fail);
    }
  endgroup

  covergroup cg_raw with function sample (int unsigned finish, int unsigned lanes, bit ring);
    cp_end: coverpoint finish {
      bins count = {RAW_END_COUNT}; bins clear = {RAW_END_CLEAR}; bins trst = {RAW_END_TRST};
    }
    cp_width: coverpoint lanes {bins x1 = {1}; bins x2 = {2}; bins x4 = {4};}
    cp_ring: coverpoint ring {bins single = {0}; bins ring = {1};}
    cx_end_width: cross cp_end, cp_width;
  endgroup

  covergroup cg_error with function sample (int unsigned condition, int unsigned framing);
    cp_condition: coverpoint condition {
      bins code_error = {ERR_CODE};
      bins e_column = {ERR_E_COLUMN};
      bins crc_mismatch = {ERR_CRC};
      bins framing_error = {ERR_FRAMING};
      bins format_error = {ERR_FORMAT};
      bins rx_overflow = {ERR_OVERFLOW};
      bins frames_mismatch = {ERR_FRAMES};
      bins loss_of_alignment = {ERR_ALIGNMENT};
      bins capture_timeout = {ERR_CAPTURE_TIMEOUT};
    }
    cp_framing: coverpoint framing {
      bins s_too_close = {FRAME_S_TOO_CLOSE};
      bins s_inside_packet = {FRAME_S_INSIDE};
      bins p_inside_packet = {FRAME_P_INSIDE};
      bins too_long = {FRAME_TOO_LONG};
      bins cut_by_clear = {FRAME_CLEAR};
      bins cut_by_lock_loss = {FRAME_LOCK_LOST};
    }
  endgroup

  covergroup cg_corner with function sample (int unsigned corner);
    cp_corner: coverpoint corner {
      bins crc_error_last_frame = {CORNER_CRC_LAST_FRAME};
      bins crc_error_1024_frames = {CORNER_CRC_FULL_SCAN};
      bins e_column_last_frame = {CORNER_E_LAST_FRAME};
      bins xoff_in_packet_to_device = {CORNER_XOFF_IN_PACKET};
      bins xon_in_packet_to_device = {CORNER_XON_IN_PACKET};
      bins xoff_in_packet_from_device = {CORNER_XOFF_OUT_PACKET};
      bins target_shares_word_x1 = {CORNER_TARGET_WORD_X1};
      bins target_shares_word_bonded = {CORNER_TARGET_WORD_BONDED};
      bins idle_deletion_one_lane = {CORNER_DELETE_ONE_LANE};
      bins idle_deletion_several_lanes = {CORNER_DELETE_LANES};
      bins trst_pin_during_shift = {CORNER_TRST_PIN_SHIFT};
      bins trst_pin_during_tap_shift = {CORNER_TRST_PIN_TAP_SHIFT};
      bins trst_packet_during_shift = {CORNER_TRST_PACKET_SHIFT};
    }
  endgroup

  function new(ppr_env env);
    this.env   = env;
    cg_link    = new();
    cg_layout  = new();
    cg_chsel   = new();
    cg_scan    = new();
    cg_capture = new();
    cg_compare = new();
    cg_raw     = new();
    cg_error   = new();
    cg_corner  = new();
    register_bins();
  endfunction

  // ---------------------------------------------------------------------------
  // Bin names and hit counts, kept in step with the covergroups above
  // ---------------------------------------------------------------------------
  localparam string LINK_BINS[7] = '{
      "x1",
      "x2_skew_0",
      "x2_skew_1_to_63",
      "x2_skew_64",
      "x4_skew_0",
      "x4_skew_1_to_63",
      "x4_skew_64"
  };
  localparam string ILV_BINS[4] = '{"i1", "i2", "i4", "i8"};
  localparam string ROUND_BINS[4] = '{"natural", "exact", "padded", "layout_error"};
  localparam string GROUP_BINS[5] = '{
      "bridge",
      "group_1",
      "groups_2_to_31",
      "group_32",
      "broadcast"
  };
  localparam string COUNT_BINS[3] = '{"one", "two_to_31", "all_32"};
  localparam string CHANNEL_BINS[4] = '{"none", "one", "two_to_15", "all_16"};
  localparam string ID_BINS[6] = '{
      "bridge",
      "group_1",
      "groups_2_to_31",
      "group_32",
      "all",
      "broadcast"
  };
  localparam string ICSU_BINS[16] = '{
      "none",
      "u",
      "s",
      "su",
      "c",
      "cu",
      "cs",
      "csu",
      "i",
      "iu",
      "is",
      "isu",
      "ic",
      "icu",
      "ics",
      "icsu"
  };
  localparam string PULSE_BINS[4] = '{"p1", "p2", "p3", "p4"};
  localparam string SPACING_BINS[4] = '{"s1", "s2", "s3_to_62", "s63"};
  localparam string MODE_BINS[3] = '{"off", "tile", "expected"};
  localparam string FAIL_BINS[2] = '{"pass", "fail"};
  localparam string END_BINS[3] = '{"count", "clear", "trst"};
  localparam string WIDTH_BINS[3] = '{"x1", "x2", "x4"};
  localparam string RING_BINS[2] = '{"single", "ring"};
  localparam string ERROR_BINS[9] = '{
      "code_error",
      "e_column",
      "crc_mismatch",
      "framing_error",
      "format_error",
      "rx_overflow",
      "frames_mismatch",
      "loss_of_alignment",
      "capture_timeout"
  };
  localparam string FRAMING_BINS[8] = '{
      "",
      "s_too_close",
      "s_inside_packet",
      "p_inside_packet",
      "too_long",
      "cut_by_clear",
      "cut_by_lock_loss",
      ""
  };
  localparam string CORNER_BINS[13] = '{
      "crc_error_last_frame",
      "crc_error_1024_frames",
      "e_column_last_frame",
      "xoff_in_packet_to_device",
      "xon_in_packet_to_device",
      "xoff_in_packet_from_device",
      "target_shares_word_x1",
      "target_shares_word_bonded",
      "idle_deletion_one_lane",
      "idle_deletion_several_lanes",
      "trst_pin_during_shift",
      "trst_pin_during_tap_shift",
      "trst_packet_during_shift"
  };

  function void register_bins();
    foreach (LINK_BINS[i]) hits[{"cg_link.cp_link.", LINK_BINS[i]}] = 0;
    foreach (ILV_BINS[i]) begin
      hits[{"cg_layout.cp_ilv.", ILV_BINS[i]}] = 0;
      foreach (ROUND_BINS[j])
      hits[{"cg_layout.cx_ilv_round.", ILV_BINS[i], "_x_", ROUND_BINS[j]}] = 0;
    end
    foreach (ROUND_BINS[j]) hits[{"cg_layout.cp_round.", ROUND_BINS[j]}] = 0;
    foreach (GROUP_BINS[i]) hits[{"cg_chsel.cp_group.", GROUP_BINS[i]}] = 0;
    foreach (COUNT_BINS[i]) hits[{"cg_chsel.cp_count.", COUNT_BINS[i]}] = 0;
    foreach (CHANNEL_BINS[i]) hits[{"cg_chsel.cp_channels.", CHANNEL_BINS[i]}] = 0;
    foreach (ID_BINS[i]) hits[{"cg_scan.cp_id.", ID_BINS[i]}] = 0;
    foreach (ICSU_BINS[i]) hits[{"cg_scan.cp_icsu.", ICSU_BINS[i]}] = 0;
    foreach (PULSE_BINS[i]) begin
      hits[{"cg_capture.cp_pulses.", PULSE_BINS[i]}] = 0;
      foreach (SPACING_BINS[j])
      hits[{"cg_capture.cx_pulses_spacing.", PULSE_BINS[i], "_x_", SPACING_BINS[j]}] = 0;
    end
    foreach (SPACING_BINS[j]) hits[{"cg_capture.cp_spacing.", SPACING_BINS[j]}] = 0;
    foreach (MODE_BINS[i]) begin
      hits[{"cg_compare.cp_mode.", MODE_BINS[i]}] = 0;
      foreach (FAIL_BINS[j])
      if (i != 0 || j != 1)
        hits[{"cg_compare.cx_mode_fail.", MODE_BINS[i], "_x_", FAIL_BINS[j]}] = 0;
    end
    foreach (FAIL_BINS[j]) hits[{"cg_compare.cp_fail.", FAIL_BINS[j]}] = 0;
    foreach (END_BINS[i]) begin
      hits[{"cg_raw.cp_end.", END_BINS[i]}] = 0;
      foreach (WIDTH_BINS[j]) hits[{"cg_raw.cx_end_width.", END_BINS[i], "_x_", WIDTH_BINS[j]}] = 0;
    end
    foreach (WIDTH_BINS[j]) hits[{"cg_raw.cp_width.", WIDTH_BINS[j]}] = 0;
    foreach (RING_BINS[j]) hits[{"cg_raw.cp_ring.", RING_BINS[j]}] = 0;
    foreach (ERROR_BINS[i]) hits[{"cg_error.cp_condition.", ERROR_BINS[i]}] = 0;
    foreach (FRAMING_BINS[i])
    if (FRAMING_BINS[i] != "") hits[{"cg_error.cp_framing.", FRAMING_BINS[i]}] = 0;
    foreach (CORNER_BINS[i]) hits[{"cg_corner.cp_corner.", CORNER_BINS[i]}] = 0;
  endfunction

  function void count(string name);
    if (!hits.exists(name)) ppr_log::error($sformatf("coverage: no bin %s", name));
    else hits[name]++;
  endfunction

  // One line per bin, for the coverage report to merge over runs
  function void print_bins();
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling, each covergroup with its own hit counts
  // ---------------------------------------------------------------------------
  function void sample_link(int unsigned link_case);
    int unsigned lanes = link_case / 256;
    int unsigned skew = link_case % 256;
    int index;
    cg_link.sample(link_case);
    if (lanes == 1 && skew == 0) index = 0;
    else if (lanes == 2 || lanes == 4) begin
      index = lanes == 2 ? 1 : 4;
      if (skew == 64) index += 2;
      else if (skew >= 1 && skew <= 63) index += 1;
      else if (skew != 0) return;
    end else return;
    count({"cg_link.cp_link.", LINK_BINS[index]});
  endfunction

  function void sample_layout(int unsigned ilv, int unsigned round);
    int index = ilv == 1 ? 0 : ilv == 2 ? 1 : ilv == 4 ? 2 : 3;
    cg_layout.sample(ilv, round);
    count({"cg_layout.cp_ilv.", ILV_BINS[index]});
    count({"cg_layout.cp_round.", ROUND_BINS[round]});
    count({"cg_layout.cx_ilv_round.", ILV_BINS[index], "_x_", ROUND_BINS[round]});
  endfunction

  function void sample_chsel(bit [15:0] group, int unsigned count, int unsigned channels);
    int group_index = group == 0 ? 0 : group == 1 ? 1 : group <= 31 ? 2 : group == 32 ? 3 :
        group == 16'h00FE ? 4 : -1;
    cg_chsel.sample(group, count, channels);
    if (group_index >= 0) this.count({"cg_chsel.cp_group.", GROUP_BINS[group_index]});
    if (count >= 1 && count <= 32)
      this.count({"cg_chsel.cp_count.", COUNT_BINS[count==1?0 : count==32?2 : 1]});
    this.count(
        {"cg_chsel.cp_channels.", CHANNEL_BINS[channels==0?0 : channels==1?1 : channels==16?3 : 2]
        });
  endfunction

  function void sample_scan(bit [7:0] id, bit [3:0] icsu);
    int index = id == 0 ? 0 : id == 1 ? 1 : id <= 31 ? 2 : id == 32 ? 3 : id == 8'hFF ? 4 :
        id == 8'hFE ? 5 : -1;
    cg_scan.sample(id, icsu);
    if (index >= 0) count({"cg_scan.cp_id.", ID_BINS[index]});
    count({"cg_scan.cp_icsu.", ICSU_BINS[icsu]});
  endfunction

  function void sample_capture(int unsigned pulses, int unsigned spacing);
    int space = spacing == 1 ? 0 : spacing == 2 ? 1 : spacing == 63 ? 3 : spacing <= 62 ? 2 : -1;
    cg_capture.sample(pulses, spacing);
    if (pulses >= 1 && pulses <= 4) count({"cg_capture.cp_pulses.", PULSE_BINS[pulses-1]});
    if (space >= 0) count({"cg_capture.cp_spacing.", SPACING_BINS[space]});
    if (pulses >= 1 && pulses <= 4 && space >= 0)
      count({"cg_capture.cx_pulses_spacing.", PULSE_BINS[pulses-1], "_x_", SPACING_BINS[space]});
  endfunction

  function void sample_compare(bit [1:0] mode, bit fail);
    int index = mode == 1 ? 1 : mode == 2 ? 2 : 0;
    cg_compare.sample(mode, fail);
    count({"cg_compare.cp_mode.", MODE_BINS[index]});
    count({"cg_compare.cp_fail.", FAIL_BINS[fail]});
    count({"cg_compare.cx_mode_fail.", MODE_BINS[index], "_x_", FAIL_BINS[fail]});
  endfunction

  function void sample_raw(int unsigned finish, int unsigned lanes, bit ring);
    int width = lanes == 1 ? 0 : lanes == 2 ? 1 : 2;
    cg_raw.sample(finish, lanes, ring);
    count({"cg_raw.cp_end.", END_BINS[finish]});
    count({"cg_raw.cp_width.", WIDTH_BINS[width]});
    count({"cg_raw.cp_ring.", RING_BINS[ring]});
    count({"cg_raw.cx_end_width.", END_BINS[finish], "_x_", WIDTH_BINS[width]});
  endfunction

  function void sample_error(int unsigned condition, int unsigned framing);
    cg_error.sample(condition, framing);
    count({"cg_error.cp_condition.", ERROR_BINS[condition]});
    if (FRAMING_BINS[framing] != "") count({"cg_error.cp_framing.", FRAMING_BINS[framing]});
  endfunction

  function void sample_corner(int unsigned corner);
    cg_corner.sample(corner);
    count({"cg_corner.cp_corner.", CORNER_BINS[corner]});
  endfunction

  // ---------------------------------------------------------------------------
  // Input and output items of the monitors
  // ---------------------------------------------------------------------------
  function void before_item(int link, ppr_rx_item item);
    ppr_ref_device       model;
    bit            [7:0] id;
    int unsigned         slots;
    if (link >= env.ndev || item.kind != RX_PKT) return;
    model                   = env.models[link];
    acted_before[link]      = model.acted;
    scans_before[link]      = model.scans_executed;
    mismatches_before[link] = model.cmp_mismatches;
    trst_before[link]       = model.trst_packets;
    hold_before[link]       = model.hold;
    selected_before[link]   = model.selected();
    timeout_before[link]    = model.status_timeout;
    ilv_before[link]        = model.ilv();
    if (item.code() != CMD_SCAN || item.cols.size() < 3) return;

    id = item.cols[0].data[23:16];
    slots = model.slots(id);
    layout_before[link] = model.layout_ok(id);
    frames_before[link] =
        model.frames_for(id, item.cols[0].data[24+ICSU_S], swap32(item.cols[2].data));
    if (!layout_before[link]) round_before[link] = ROUND_BAD;
    else if (model.round_bits == 0) round_before[link] = ROUND_NATURAL;
    else if (model.round_bits == slots * model.ilv()) round_before[link] = ROUND_EXACT;
    else round_before[link] = ROUND_PADDED;
  endfunction

  function void after_item(int link, ppr_rx_item item);
    if (item.kind == RX_FLOW) begin
      if (!env.mons[link].in_pkt) return;
      if (link == 0)
        sample_corner(item.flow == LINK_XOFF ? CORNER_XOFF_IN_PACKET : CORNER_XON_IN_PACKET);
      else if (item.flow == LINK_XOFF) sample_corner(CORNER_XOFF_OUT_PACKET);
      return;
    end
    if (link >= env.ndev || item.kind != RX_PKT) return;

    for (int d = 0; d < env.ndev; d++) watch_raw(d);
    shared_word(link, item);

    // A packet that CLEAR or a lost lock cuts leaves no record, so the device
    // never acts on it and the cut is taken from the monitor alone
    if (item.cut && !item.framing_fail && selected_before[link]) begin
      if (item.reason == "cut by CLEAR") sample_error(ERR_FRAMING, FRAME_CLEAR);
      if (item.reason == "lock lost") sample_error(ERR_FRAMING, FRAME_LOCK_LOST);
    end
    if (env.models[link].acted == acted_before[link]) return;
    // The parsed packet is a new object, which would draw a seed from the
    // monitor's process and change its random sequence
    if (!item.good) begin
      failed_packet(item);
    end else begin
      string state = process::self().get_randstate();
      good_packet(link, item);
      process::self().set_randstate(state);
    end
  endfunction

  // TARGET whose T lies in the word where the next S is
  function void shared_word(int link, ppr_rx_item item);
    ppr_link_rx      mon = env.mons[link];
    longint unsigned start = mon.last_sop;
    if (!item.cut && last_code[link] == CMD_TARGET && start > last_end_col[link]
        && start / WORD_COLS == last_end_col[link] / WORD_COLS)
      sample_corner(mon.lanes > 1 ? CORNER_TARGET_WORD_BONDED : CORNER_TARGET_WORD_X1);
    last_code[link]    = item.cut ? 8'h00 : item.code();
    last_end_col[link] = mon.col_index;
  endfunction

  function void failed_packet(ppr_rx_item item);
    int unsigned last_payload = item.cols.size() - 2;
    if (item.framing_fail) begin
      sample_error(ERR_FRAMING, framing_kind(item.reason));
      return;
    end
    if (item.has_e) begin
      sample_error(ERR_E_COLUMN, FRAME_NONE);
      if (item.code() == CMD_SCAN && item.cols.size() > 4 && item.cols[last_payload].kind == COL_E)
        sample_corner(CORNER_E_LAST_FRAME);
      return;
    end
    sample_error(ERR_CRC, FRAME_NONE);
    if (item.code() == CMD_SCAN && item.cols.size() > 4 && item.cols[0].data[24+ICSU_U]) begin
      sample_corner(CORNER_CRC_LAST_FRAME);
      if (swap32(item.cols[1].data) == MAX_PAYLOAD_FRAMES) sample_corner(CORNER_CRC_FULL_SCAN);
    end
  endfunction

  function cov_framing_e framing_kind(string reason);
    case (reason)
      "S too close":     return FRAME_S_TOO_CLOSE;
      "S inside packet": return FRAME_S_INSIDE;
      "P inside packet": return FRAME_P_INSIDE;
      "too long":        return FRAME_TOO_LONG;
      "cut by CLEAR":    return FRAME_CLEAR;
      "lock lost":       return FRAME_LOCK_LOST;
      default:           return FRAME_OTHER;
    endcase
  endfunction

  function void good_packet(int link, ppr_rx_item item);
    ppr_ref_device        model = env.models[link];
    bit            [31:0] data                     [$];
    ppr_pkt               pkt;
    ppr_pkt_chsel         chsel;
    ppr_pkt_scan          scan;
    ppr_pkt_reset         reset;

    item.record(data);
    pkt = ppr_pkt::parse(data);
    if (!pkt.format_ok(model.cfg)) begin
      sample_error(ERR_FORMAT, FRAME_NONE);
      return;
    end
    if (hold_before[link]) return;

    if ($cast(chsel, pkt))
      foreach (chsel.entries[i])
      sample_chsel(chsel.group, chsel.count, popcount16(chsel.entries[i]));

    if ($cast(reset, pkt) && model.trst_packets != trst_before[link] && shifting(link))
      sample_corner(CORNER_TRST_PACKET_SHIFT);

    if (!$cast(scan, pkt)) return;
    sample_scan(scan.id, scan.icsu());
    if (!layout_before[link]) sample_layout(ilv_before[link], ROUND_BAD);
    else if (scan.frames != frames_before[link]) sample_error(ERR_FRAMES, FRAME_NONE);
    else if (scan.flag(ICSU_S)) sample_layout(ilv_before[link], round_before[link]);
    if (model.status_timeout && !timeout_before[link])
      sample_error(ERR_CAPTURE_TIMEOUT, FRAME_NONE);
    if (scan.id == SCAN_ID_BCAST && model.scans_executed != scans_before[link])
      sample_compare(model.mode_reg, model.cmp_mismatches != mismatches_before[link]);
  endfunction

  // ---------------------------------------------------------------------------
  // Capture trains and register reads
  // ---------------------------------------------------------------------------
  function void capture_train(int unsigned pulses, int unsigned spacing);
    sample_capture(pulses, spacing);
  endfunction

  function void status_read(bit [63:0] status);
    if (status[47:40] != 0) sample_error(ERR_OVERFLOW, FRAME_NONE);
  endfunction

  // ---------------------------------------------------------------------------
  // Pin resets and the end of RAW
  // ---------------------------------------------------------------------------
  // A SCAN counts as shifting while the scoreboard still expects its events
  function bit shifting(int device);
    return env.sbs[device].pending > 0;
  endfunction

  function void pin_trst(int device);
    if (device >= env.ndev) return;
    if (env.models[device].raw_state != RAW_OFF) raw_trst[device] = 1'b1;
    if (shifting(device)) sample_corner(CORNER_TRST_PIN_SHIFT);
    if (env.vif.tdo_en[device] === 1'b1) sample_corner(CORNER_TRST_PIN_TAP_SHIFT);
  endfunction

  // A loop ends by trst_n if the JTAG driver pulled it during the loop, else
  // by CLEAR when COUNT is zero. The tests end the model's loop ahead of the
  // pin, so the reset count of the driver decides.
  function void watch_raw(int device);
    ppr_ref_device model = env.models[device];
    if (model.raw_state != RAW_OFF) begin
      if (!raw_looping[device]) raw_resets[device] = env.jtag[device].resets;
      raw_looping[device] = 1'b1;
      return;
    end
    if (!raw_looping[device]) return;
    raw_looping[device] = 1'b0;
    if (raw_trst[device] || env.jtag[device].resets != raw_resets[device])
      sample_raw(RAW_END_TRST, env.mons[device].lanes, env.ring);
    else if (model.raw_count != 0) sample_raw(RAW_END_COUNT, env.mons[device].lanes, env.ring);
    else sample_raw(RAW_END_CLEAR, env.mons[device].lanes, env.ring);
    raw_trst[device] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // End of run: links, deletions and the counters of the monitors
  // ---------------------------------------------------------------------------
  function void final_sample();
    int unsigned deleting;
    for (int d = 0; d < env.ndev; d++) watch_raw(d);
    for (int l = 0; l <= env.last_link(); l++) begin
      int unsigned lanes = env.mons[l].lanes;
      int unsigned most = 0;
      int unsigned least = '1;
      for (int k = 0; k < lanes; k++) begin
        if (env.lanes[l][k].skew_blocks > most) most = env.lanes[l][k].skew_blocks;
        if (env.lanes[l][k].skew_blocks < least) least = env.lanes[l][k].skew_blocks;
      end
      sample_link(lanes * 256 + (most - least > 255 ? 255 : most - least));
    end

    // ATE lanes faster than device 0 delete IDLE in its elastic buffers
    if (env.mons[0].lanes > 1) begin
      for (int k = 0; k < env.mons[0].lanes; k++)
      if ((k == 0 ? env.vif.ppm[0] : env.vif.lane_ppm[k]) > env.vif.ppm[1] + 1.0) deleting++;
      if (deleting == 1) sample_corner(CORNER_DELETE_ONE_LANE);
      if (deleting > 1) sample_corner(CORNER_DELETE_LANES);
    end

    for (int d = 0; d < env.ndev; d++) begin
      if (env.mons[d].code_errors > 0) sample_error(ERR_CODE, FRAME_NONE);
      if (env.mons[d].align_losses > 0) sample_error(ERR_ALIGNMENT, FRAME_NONE);
    end
    print_bins();
  endfunction
endclass
