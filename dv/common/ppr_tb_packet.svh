// =============================================================================
// ppr_tb_packet.svh : command and response packets
// =============================================================================

typedef class ppr_pkt_ident;
typedef class ppr_pkt_reset;
typedef class ppr_pkt_raw;
typedef class ppr_pkt_chsel;
typedef class ppr_pkt_scan;
typedef class ppr_pkt_bond;

// -----------------------------------------------------------------------------
// Base packet: columns from S to the last payload column
// -----------------------------------------------------------------------------
class ppr_pkt;
  bit [ 7:0] code;
  bit [31:0] cols [$];

  function new(bit [7:0] code = 8'h00);
    this.code = code;
  endfunction

  function bit [7:0] get_byte(int unsigned index);
    return cols[index/4][8*(index%4)+:8];
  endfunction

  function void set_byte(int unsigned index, bit [7:0] value);
    cols[index/4][8*(index%4)+:8] = value;
  endfunction

  function bit is_response();
    return code >= RSP_CONFIGR && code <= RSP_BONDR;
  endfunction

  function bit [31:0] crc();
    int unsigned value = 0;
    foreach (cols[i]) value = ppr_crc32_col(value, cols[i], 4);
    return value;
  endfunction

  function bit [31:0] s_col(bit [7:0] byte2, bit [7:0] byte3);
    return {byte3, byte2, code, CHAR_SOP};
  endfunction

  virtual function void pack();
    cols.delete();
    cols.push_back(s_col(8'h00, 8'h00));
  endfunction

  virtual function void unpack();
    code = cols[0][15:8];
  endfunction

  // Codes outside the command set are format errors when acted on
  virtual function bit format_ok(ppr_cfg_t cfg);
    return 1'b0;
  endfunction

  virtual function string name();
    return $sformatf("code %02h", code);
  endfunction

  virtual function string sprint();
    return $sformatf("%s (%0d columns)", name(), cols.size());
  endfunction

  function bit same(ppr_pkt other);
    if (other == null || other.cols.size() != cols.size()) return 1'b0;
    foreach (cols[i]) if (cols[i] != other.cols[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Link columns: S, data, CRC and T
  function void link_columns(ref col_t out[$]);
    out.delete();
    foreach (cols[i]) out.push_back(make_col(i == 0 ? COL_S : COL_D, cols[i]));
    out.push_back(make_col(COL_D, crc()));
    out.push_back(make_col(COL_T, COL_DATA_T));
  endfunction

  function string dump(int max_cols = 6);
    string text = "";
    foreach (cols[i]) begin
      if (i >= max_cols) begin
        text = {text, " ..."};
        break;
      end
      text = {text, $sformatf(" %08h", cols[i])};
    end
    return text;
  endfunction

  static function ppr_pkt parse(bit [31:0] data[$]);
    ppr_pkt             pkt;
    ppr_pkt_ident       ident;
    ppr_pkt_reset       reset;
    ppr_pkt_raw         raw;
    ppr_pkt_chsel       chsel;
    ppr_pkt_scan        scan;
    ppr_pkt_bond        bond;
    bit           [7:0] code = data[0][15:8];

    case (code & 8'h7F)
      CMD_CONFIG, CMD_TARGET: begin
        ident = new(code);
        pkt   = ident;
      end
      CMD_RESET: begin
        reset = new(code);
        pkt   = reset;
      end
      CMD_RAW: begin
        raw = new(code);
        pkt = raw;
      end
      CMD_CHSELECT: begin
        chsel = new(code);
        pkt   = chsel;
      end
      CMD_SCAN: begin
        scan = new(code);
        pkt  = scan;
      end
      CMD_BOND: begin
        bond = new(code);
        pkt  = bond;
      end
      default: pkt = new(code);
    endcase
    if ((code & 8'h80) != 0 && !pkt.is_response()) pkt = new(code);
    pkt.cols = data;
    pkt.unpack();
    return pkt;
  endfunction
endclass

// -----------------------------------------------------------------------------
// CONFIG, TARGET and their responses
// -----------------------------------------------------------------------------
class ppr_pkt_ident extends ppr_pkt;
  bit [15:0] id;

  function new(bit [7:0] code = CMD_CONFIG, bit [15:0] id = 16'h0000);
    super.new(code);
    this.id = id;
    pack();
  endfunction

  virtual function void pack();
    cols.delete();
    cols.push_back(s_col(id[15:8], id[7:0]));
  endfunction

  virtual function void unpack();
    super.unpack();
    id = {get_byte(2), get_byte(3)};
  endfunction

  virtual function bit format_ok(ppr_cfg_t cfg);
    if (cols.size() != 1) return 1'b0;
    if (code == CMD_CONFIG) return id != 16'h0000;
    return 1'b1;
  endfunction

  virtual function string name();
    string kind = (code & 8'h7F) == CMD_CONFIG ? "CONFIG" : "TARGET";
    return $sformatf("%s%s id %04h", kind, is_response() ? "R" : "", id);
  endfunction
endclass

// -----------------------------------------------------------------------------
// RESET and RESETR
// -----------------------------------------------------------------------------
class ppr_pkt_reset extends ppr_pkt;
  bit [15:0] reset_type;

  function new(bit [7:0] code = CMD_RESET, bit [15:0] reset_type = RESET_TYPE_TMS);
    super.new(code);
    this.reset_type = reset_type;
    pack();
  endfunction

  virtual function void pack();
    cols.delete();
    cols.push_back(s_col(reset_type[15:8], reset_type[7:0]));
  endfunction

  virtual function void unpack();
    super.unpack();
    reset_type = {get_byte(2), get_byte(3)};
  endfunction

  virtual function bit format_ok(ppr_cfg_t cfg);
    return cols.size() == 1 && reset_type <= RESET_TYPE_TRST;
  endfunction

  virtual function string name();
    return $sformatf("RESET%s type %04h", is_response() ? "R" : "", reset_type);
  endfunction
endclass

// -----------------------------------------------------------------------------
// RAW and RAWR
// -----------------------------------------------------------------------------
class ppr_pkt_raw extends ppr_pkt;
  bit [31:0] count;

  function new(bit [7:0] code = CMD_RAW, bit [31:0] count = 0);
    super.new(code);
    this.count = count;
    pack();
  endfunction

  virtual function void pack();
    cols.delete();
    cols.push_back(s_col(8'h00, 8'h00));
    cols.push_back(swap32(count));
  endfunction

  virtual function void unpack();
    super.unpack();
    if (cols.size() > 1) count = swap32(cols[1]);
  endfunction

  virtual function bit format_ok(ppr_cfg_t cfg);
    return cols.size() == 2 && cfg.has_raw;
  endfunction

  virtual function string name();
    return $sformatf("RAW%s count %0d", is_response() ? "R" : "", count);
  endfunction
endclass

// -----------------------------------------------------------------------------
// CH-SELECT and CH-SELECTR
// -----------------------------------------------------------------------------
class ppr_pkt_chsel extends ppr_pkt;
  bit [15:0] group;
  bit [15:0] count;
  bit [15:0] entries[$];

  function new(bit [7:0] code = CMD_CHSELECT);
    super.new(code);
  endfunction

  static function ppr_pkt_chsel make(bit [15:0] group, bit [15:0] entries[$]);
    ppr_pkt_chsel pkt = new();
    pkt.group   = group;
    pkt.entries = entries;
    pkt.count   = entries.size();
    pkt.pack();
    return pkt;
  endfunction

  static function int unsigned cols_for(int unsigned count);
    return 2 + count / 2;
  endfunction

  virtual function void pack();
    bit [15:0] slots[$];
    cols.delete();
    cols.push_back(s_col(group[15:8], group[7:0]));
    slots.push_back(count);
    foreach (entries[i]) slots.push_back(entries[i]);
    if (slots.size() % 2 != 0) slots.push_back(16'h0000);
    for (int i = 0; i < slots.size(); i += 2)
    cols.push_back({swap16(slots[i+1]), swap16(slots[i])});
  endfunction

  virtual function void unpack();
    super.unpack();
    group = {get_byte(2), get_byte(3)};
    entries.delete();
    count = 0;
    if (cols.size() < 2) return;
    count = {get_byte(4), get_byte(5)};
    for (int i = 0; i < count && 6 + 2 * i + 1 < 4 * cols.size(); i++)
    entries.push_back({get_byte(6 + 2 * i), get_byte(7 + 2 * i)});
  endfunction

  virtual function bit format_ok(ppr_cfg_t cfg);
    if (count < 1 || cols.size() != cols_for(count)) return 1'b0;
    if (group >= 1 && group <= NUM_GROUPS) return group + count - 1 <= NUM_GROUPS;
    if (group == 16'h0000) return count == 1 && entries[0] <= 16'h0001;
    if (group == GROUP_BCAST) return count == 1 && cfg.has_compare;
    return 1'b0;
  endfunction

  virtual function string name();
    string text = $sformatf("CH-SELECT%s group %0d n %0d", is_response() ? "R" : "", group, count);
    foreach (entries[i]) if (i < 4) text = {text, $sformatf(" %04h", entries[i])};
    return text;
  endfunction
endclass

// -----------------------------------------------------------------------------
// SCAN and SCANR
// -----------------------------------------------------------------------------
class ppr_pkt_scan extends ppr_pkt;
  bit [ 7:0] id;
  bit [ 7:0] flags;
  bit [31:0] frames;
  bit [31:0] cycles;

  function new(bit [7:0] code = CMD_SCAN);
    super.new(code);
  endfunction

  // Payload of frames columns, random unless zero_fill is set
  static function ppr_pkt_scan make(bit [7:0] id, bit [3:0] icsu, bit [31:0] cycles,
                                    bit [31:0] frames, bit zero_fill = 1'b0);
    ppr_pkt_scan pkt = new();
    pkt.id     = id;
    pkt.flags  = {4'h0, icsu};
    pkt.cycles = cycles;
    pkt.frames = frames;
    pkt.pack();
    for (int i = 0; i < frames; i++) pkt.cols.push_back(zero_fill ? 32'h0 : $urandom());
    return pkt;
  endfunction

  function bit [3:0] icsu();
    return flags[3:0];
  endfunction

  function bit flag(int unsigned position);
    return flags[position];
  endfunction

  virtual function void pack();
    cols.delete();
    cols.push_back(s_col(id, flags));
    cols.push_back(swap32(frames));
    cols.push_back(swap32(cycles));
  endfunction

  virtual function void unpack();
    super.unpack();
    id    = get_byte(2);
    flags = get_byte(3);
    if (cols.size() > 1) frames = swap32(cols[1]);
    if (cols.size() > 2) cycles = swap32(cols[2]);
  endfunction

  function int unsigned payload_cols();
    return cols.size() > 3 ? cols.size() - 3 : 0;
  endfunction

  function bit get_bit(int unsigned position);
    int unsigned col = 3 + position / 32;
    if (col >= cols.size()) return 1'b0;
    return cols[col][position%32];
  endfunction

  function void set_bit(int unsigned position, bit value);
    cols[3+position/32][position%32] = value;
  endfunction

  virtual function bit format_ok(ppr_cfg_t cfg);
    bit id_ok = (id <= NUM_GROUPS) || id == SCAN_ID_ALL || (id == SCAN_ID_BCAST && cfg.has_compare);
    if (!id_ok || flags[7:4] != 4'h0 || cols.size() < 3) return 1'b0;
    if (frames > MAX_PAYLOAD_FRAMES || cols.size() != 3 + frames) return 1'b0;
    if (flags[ICSU_S]) return cycles >= 1;
    return cycles == 0 && frames == 0;
  endfunction

  virtual function string name();
    return $sformatf(
        "SCAN%s id %02h icsu %04b frames %0d cycles %0d",
        is_response() ? "R" : "",
        id,
        flags[3:0],
        frames,
        cycles
    );
  endfunction
endclass

// -----------------------------------------------------------------------------
// BOND and BONDR
// -----------------------------------------------------------------------------
class ppr_pkt_bond extends ppr_pkt;
  bit [7:0] lane;

  function new(bit [7:0] code = CMD_BOND, bit [7:0] lane = 8'h00);
    super.new(code);
    this.lane = lane;
    pack();
  endfunction

  virtual function void pack();
    cols.delete();
    cols.push_back(s_col(8'h00, lane));
  endfunction

  virtual function void unpack();
    super.unpack();
    lane = get_byte(3);
  endfunction

  virtual function bit format_ok(ppr_cfg_t cfg);
    return cols.size() == 1;
  endfunction

  virtual function string name();
    return $sformatf("BOND%s lane %0d", is_response() ? "R" : "", lane);
  endfunction
endclass
