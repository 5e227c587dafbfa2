// =============================================================================
// cmd_tb_pkg.sv : command unit stimulus and reference model
// =============================================================================
package cmd_tb_pkg;
  import ppr_pkg::*;

  import "DPI-C" function int unsigned ppr_crc32_col(
    input int unsigned crc,
    input int unsigned col,
    input int          n
  );

  localparam int unsigned START_SPACING = 8;
  localparam int unsigned MAX_PACKET_COLS = 1032;

  function automatic logic [31:0] be32(logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // ---------------------------------------------------------------------------
  // Packets
  // ---------------------------------------------------------------------------
  class cmd_pkt;
    logic [31:0] cols    [$];  // S column through the last payload column
    bit          bad_crc;

    function logic [7:0] code();
      return cols[0][15:8];
    endfunction

    function logic [15:0] field();
      return {cols[0][23:16], cols[0][31:24]};
    endfunction

    function logic [31:0] crc();
      int unsigned value = 0;
      foreach (cols[i]) begin
        logic [31:0] data = cols[i];
        if (i == 0) data[7:0] = CHAR_SOP;
        value = ppr_crc32_col(value, data, 4);
      end
      return bad_crc ? value ^ 32'h0000_0100 : value;
    endfunction
  endclass

  function automatic cmd_pkt pkt_short(logic [7:0] code, logic [15:0] field);
    cmd_pkt p = new();
    p.cols.push_back({field[7:0], field[15:8], code, CHAR_SOP});
    return p;
  endfunction

  function automatic cmd_pkt pkt_chselect(logic [15:0] group, logic [15:0] entries[$]);
    cmd_pkt p = new();
    int unsigned n = entries.size();
    logic [7:0] bytes[$];
    p.cols.push_back({group[7:0], group[15:8], CMD_CHSELECT, CHAR_SOP});
    bytes.push_back(8'(n >> 8));
    bytes.push_back(8'(n));
    foreach (entries[i]) begin
      bytes.push_back(entries[i][15:8]);
      bytes.push_back(entries[i][7:0]);
    end
    if (n % 2 == 0) begin
      bytes.push_back(8'h00);
      bytes.push_back(8'h00);
    end
    for (int i = 0; i < bytes.size(); i += 4) begin
      p.cols.push_back({bytes[i+3], bytes[i+2], bytes[i+1], bytes[i]});
    end
    return p;
  endfunction

  function automatic cmd_pkt pkt_scan(logic [7:0] id, logic [3:0] icsu, int unsigned frames,
                                      int unsigned cycles);
    cmd_pkt p = new();
    p.cols.push_back({4'h0, icsu, id, CMD_SCAN, CHAR_SOP});
    p.cols.push_back(be32(frames));
    p.cols.push_back(be32(cycles));
    for (int unsigned i = 0; i < frames; i++) p.cols.push_back($urandom);
    return p;
  endfunction

  function automatic cmd_pkt pkt_raw_code(logic [7:0] code, int unsigned extra);
    cmd_pkt p = new();
    p.cols.push_back({8'($urandom), 8'($urandom), code, CHAR_SOP});
    for (int unsigned i = 0; i < extra; i++) p.cols.push_back($urandom);
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected outputs
  // ---------------------------------------------------------------------------
  // A response may start only after the engine has reported captures_before
  // captures, which counts every SCAN with C up to its own record.
  class exp_resp;
    logic        [31:0] cols            [$];
    int unsigned        payload_cols;
    int unsigned        captures_before;
    bit                 capture_scan;
  endclass

  class exp_record;
    rec_kind_e kind;
    logic [31:0] cols[$];
  endclass

  class exp_scan;
    scan_desc_t desc;
    logic [31:0] payload[$];
    logic [ROUND_BITS_W-1:0] round_bits;
    logic [1:0] ilv;
    bit abandon;
  endclass

  typedef struct packed {logic trst;} exp_tap_t;

  // One stimulus cycle at the framer output, with the expected forward marks
  typedef struct {
    frm_t                 frm;
    logic [1:0]           stray;
    logic                 loss;
    logic [WORD_COLS-1:0] fwd;
    bit                   clear;
    int                   mark;
  } frm_stim_t;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  class cmd_model;
    ppr_cfg_t           cfg;

    // Link and framer
    frm_stim_t          words          [ $];
    frm_stim_t          cur;
    int unsigned        cur_cols;
    longint             pos;
    longint             last_start;
    bit                 pending_clear;
    // The packet that closed last, whether its record was written and
    // committed, and whether it started and closed in the current word. A
    // failure of one column alone in the current word keeps the record of a
    // packet that starts behind it in the word out of the RX buffer.
    bit                 last_written;
    bit                 last_good;
    bit                 last_start_cur;
    bit                 last_end_cur;
    bit                 lone_cur;

    // Selection and ingress
    logic        [15:0] target_id;
    bit                 match;
    bit                 ingress_hold;

    // Executor
    bit                 hold;
    logic        [15:0] table_entry    [33];
    logic        [15:0] bcast_entry;
    bit                 bridge_entry;
    regs_t              regs;
    // The next SCAN with C is abandoned by the engine
    bit                 abandon_next;
    int unsigned        captures;

    // Expected outputs
    exp_record          recs           [ $];
    bit                 fail_marked;
    exp_resp            resps          [ $];
    exp_scan            scans          [ $];
    exp_scan            bridge_scans   [ $];
    int unsigned        abandons;
    chsel_wr_t          chsels         [ $];
    exp_tap_t           taps           [ $];
    int unsigned        format_errors;
    int unsigned        layout_errors;
    int unsigned        error_words;
    int unsigned        records;
    int unsigned        forwarded;
    int unsigned        quiet_records;
    // Failures outside a record and at breaks
    int unsigned        strays;
    int unsigned        desel_strays;
    int unsigned        stray_fails;
    int unsigned        appended_fails;
    int unsigned        lone_fails;
    int unsigned        suppressed;
    int unsigned        cut_fails;
    int unsigned        cut_drops;
    int unsigned        loss_fails;

    function new(ppr_cfg_t cfg_value);
      cfg           = cfg_value;
      pos           = 0;
      last_start    = -1000;
      pending_clear = 0;
      target_id     = 16'h0000;
      match         = 0;
      ingress_hold  = 0;
      hold          = 0;
      foreach (table_entry[i]) table_entry[i] = '0;
      bcast_entry    = '0;
      bridge_entry   = 0;
      abandon_next   = 0;
      abandons       = 0;
      captures       = 0;
      regs           = REGS_RESET;
      format_errors  = 0;
      layout_errors  = 0;
      error_words    = 0;
      records        = 0;
      forwarded      = 0;
      quiet_records  = 0;
      fail_marked    = 0;
      strays         = 0;
      desel_strays   = 0;
      stray_fails    = 0;
      appended_fails = 0;
      lone_fails     = 0;
      suppressed     = 0;
      cut_fails      = 0;
      cut_drops      = 0;
      loss_fails     = 0;
      last_written   = 0;
      last_good      = 0;
      clear_word();
    endfunction

    function bit selected();
      return target_id == 16'h0000 || match;
    endfunction

    // -------------------------------------------------------------------------
    // Column placement
    // -------------------------------------------------------------------------
    function void clear_word();
      cur            = '{frm: '0, stray: '0, loss: 1'b0, fwd: '0, clear: 1'b0, mark: 0};
      cur.frm        = '0;
      cur.mark       = -1;
      cur_cols       = 0;
      last_start_cur = 0;
      last_end_cur   = 0;
      lone_cur       = 0;
    endfunction

    function void flush_word();
      cur.frm.valid = 1'b1;
      if (pending_clear) begin
        cur.frm.evt   = LINK_CLEAR;
        cur.clear     = 1;
        pending_clear = 0;
      end
      words.push_back(cur);
      clear_word();
    endfunction

    function void put_col(col_kind_e kind, logic [31:0] data, bit in_pkt, bit body, bit fwd);
      int unsigned c = cur_cols;
      cur.frm.word[c].kind = kind;
      cur.frm.word[c].data = data;
      cur.frm.pkt[c]       = in_pkt;
      cur.frm.body[c]      = body;
      cur.fwd[c]           = in_pkt && fwd;
      cur_cols++;
      pos++;
      if (cur_cols == WORD_COLS) flush_word();
    endfunction

    function void put_fill(int unsigned count);
      for (int unsigned i = 0; i < count; i++) put_col(COL_P, COL_DATA_P, 0, 0, 0);
    endfunction

    function void space_start(int unsigned gap);
      if (pos - last_start < START_SPACING) put_fill(int'(START_SPACING - (pos - last_start)));
      put_fill(gap);
    endfunction

    // Place the next S at a given column of a word
    function void align_start(int unsigned col);
      space_start(0);
      while (cur_cols != col) put_fill(1);
    endfunction

    function void finish();
      if (cur_cols != 0 || pending_clear) put_fill(WORD_COLS - cur_cols);
    endfunction

    // -------------------------------------------------------------------------
    // Field checks of an acted-on packet
    // -------------------------------------------------------------------------
    function bit fields_ok(logic [31:0] cols[$]);
      logic        [ 7:0] code = cols[0][15:8];
      logic        [15:0] field = {cols[0][23:16], cols[0][31:24]};
      int unsigned        len = cols.size();
      int unsigned        entries;
      int unsigned        frames;
      int unsigned        cycles;
      logic        [ 7:0] icsu;
      case (code)
        CMD_CONFIG: return len == 1 && field != 0;
        CMD_TARGET: return len == 1;
        CMD_RESET: return len == 1 && field <= 1;
        CMD_RAW: return len == 2 && cfg.has_raw;
        CMD_CHSELECT: begin
          if (len < 2) return 0;
          entries = {cols[1][7:0], cols[1][15:8]};
          if (entries == 0 || len != 2 + entries / 2) return 0;
          if (field >= 1 && field <= 32) return field + entries - 1 <= 32;
          if (field == 0) return entries == 1 && {cols[1][23:16], cols[1][31:24]} <= 1;
          if (field == 16'h00FE) return entries == 1 && cfg.has_compare;
          return 0;
        end
        CMD_SCAN: begin
          if (len < 3) return 0;
          frames = be32(cols[1]);
          cycles = be32(cols[2]);
          icsu   = cols[0][31:24];
          if (!(cols[0][23:16] <= 32 || cols[0][23:16] == 8'hFF || (cols[0][23:16] == 8'hFE && cfg.has_compare)))
            return 0;
          if (icsu[7:4] != 0 || frames > 1024 || len != 3 + frames) return 0;
          return (icsu[ICSU_S] && cycles >= 1) || (!icsu[ICSU_S] && cycles == 0 && frames == 0);
        end
        default: return 0;
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Layout in force
    // -------------------------------------------------------------------------
    function int unsigned channels(logic [7:0] id);
      int unsigned n = 0;
      if (id >= 1 && id <= 32) return $countones(table_entry[id]);
      if (id == 8'hFE) return $countones(bcast_entry);
      if (id == 8'h00) return bridge_entry;
      if (id == 8'hFF) begin
        for (int g = 1; g <= 32; g++) n += $countones(table_entry[g]);
      end
      return n;
    endfunction

    // Frames a SCAN must carry, or -1 when the layout is invalid
    function longint layout_frames(logic [7:0] id, int unsigned cycles, output longint back);
      longint n = channels(id);
      longint i = 1 << regs.ilv;
      longint r = (regs.round_bits == 0) ? n * i : regs.round_bits;
      longint rounds = (longint'(cycles) + i - 1) / i;
      longint mult = (cfg.has_compare && id == 8'hFE && regs.compare_mode == 2) ? 3 : 1;
      back = (rounds * r + 31) / 32;
      if (n == 0 || r < n * i || r > 4096) return -1;
      if (id == 8'hFE && regs.group_set == 0) return -1;
      return (rounds * r * mult + 31) / 32;
    endfunction

    // -------------------------------------------------------------------------
    // Executor model
    // -------------------------------------------------------------------------
    function void resp_short(logic [31:0] s_col, logic [7:0] code);
      exp_resp r = new();
      r.cols.push_back({s_col[31:16], code, CHAR_SOP});
      r.payload_cols = 0;
      resps.push_back(r);
    endfunction

    function void execute(logic [31:0] cols[$], bit respond);
      int unsigned first = resps.size();
      int unsigned taken = captures;
      execute_record(cols, respond);
      for (int unsigned i = first; i < resps.size(); i++) begin
        resps[i].captures_before = captures;
        resps[i].capture_scan    = captures != taken;
      end
    endfunction

    function void execute_record(logic [31:0] cols[$], bit respond);
      logic [ 7:0] code = cols[0][15:8];
      logic [15:0] field = {cols[0][23:16], cols[0][31:24]};
      if (hold) return;
      case (code)
        CMD_CONFIG: resp_short(cols[0], RSP_CONFIGR);
        CMD_TARGET: if (respond) resp_short(cols[0], RSP_TARGETR);
        CMD_RESET: begin
          taps.push_back('{trst: field == RESET_TYPE_TRST});
          resp_short(cols[0], RSP_RESETR);
        end
        CMD_RAW: begin
          exp_resp r = new();
          r.cols.push_back({cols[0][31:16], RSP_RAWR, CHAR_SOP});
          r.cols.push_back(cols[1]);
          r.payload_cols = 0;
          resps.push_back(r);
        end
        CMD_CHSELECT: begin
          int unsigned entries = {cols[1][7:0], cols[1][15:8]};
          exp_resp r = new();
          logic [7:0] bytes[$];
          foreach (cols[i]) for (int b = 0; b < 4; b++) bytes.push_back(cols[i][8*b+:8]);
          for (int unsigned k = 0; k < entries; k++) begin
            chsel_wr_t w;
            w.entry = {bytes[6+2*k], bytes[7+2*k]};
            w.group = (field == 0 || field == 16'h00FE) ? field[7:0] : 8'(field + k);
            chsels.push_back(w);
            if (w.group >= 1 && w.group <= 32) table_entry[w.group] = w.entry;
            if (w.group == 8'hFE) bcast_entry = w.entry;
            if (w.group == 8'h00) bridge_entry = w.entry[0];
          end
          foreach (cols[i])
          r.cols.push_back(i == 0 ? {cols[0][31:16], RSP_CHSELECTR, CHAR_SOP} : cols[i]);
          r.payload_cols = 0;
          resps.push_back(r);
        end
        CMD_SCAN: begin
          logic [7:0] id = cols[0][23:16];
          int unsigned frames = be32(cols[1]);
          int unsigned cycles = be32(cols[2]);
          longint back;
          longint need = layout_frames(id, cycles, back);
          if (need != longint'(frames)) begin
            hold = 1;
            layout_errors++;
            format_errors++;
            exec_error();
          end else begin
            exp_scan s = new();
            exp_resp r = new();
            s.desc.id     = id;
            s.desc.icsu   = cols[0][27:24];
            s.desc.frames = FRAMES_BITS'(frames);
            s.desc.cycles = cycles;
            s.ilv         = regs.ilv;
            s.round_bits  = (regs.round_bits == 0) ? 13'(1) << regs.ilv : regs.round_bits;
            for (int unsigned i = 3; i < cols.size(); i++) s.payload.push_back(cols[i]);
            if (id == SCAN_ID_BRIDGE) begin
              bridge_scans.push_back(s);
            end else begin
              scans.push_back(s);
            end
            // An abandoned SCAN reaches the engine but returns no SCANR
            if (id != SCAN_ID_BRIDGE && s.desc.icsu[ICSU_C] && cfg.has_capture) captures++;
            if (id != SCAN_ID_BRIDGE && abandon_next && s.desc.icsu[ICSU_C] && cfg.has_capture) begin
              s.abandon    = 1;
              abandon_next = 0;
              abandons++;
              hold = 1;
              exec_error();
              return;
            end
            r.cols.push_back({cols[0][31:16], RSP_SCANR, CHAR_SOP});
            r.cols.push_back(be32(32'(back)));
            r.cols.push_back(cols[2]);
            r.payload_cols = int'(back);
            resps.push_back(r);
          end
        end
        default:    ;
      endcase
    endfunction

    // Records as the RX buffer should deliver them; a FAIL marker is left
    // out while the last marker is a FAIL
    function void push_record(rec_kind_e kind, logic [31:0] cols[$]);
      exp_record r;
      if (kind == REC_FAIL && fail_marked) return;
      r      = new();
      r.kind = kind;
      r.cols = cols;
      recs.push_back(r);
      if (kind != REC_PACKET) fail_marked = kind == REC_FAIL;
    endfunction

    // An error found by the executor counts as an entry into error hold once
    // per CLEAR interval, as an ingress failure does
    function void exec_error();
      if (!ingress_hold) error_words++;
      ingress_hold = 1;
    endfunction

    function void record_fail();
      logic [31:0] none[$];
      push_record(REC_FAIL, none);
      hold = 1;
      if (!ingress_hold) error_words++;
      ingress_hold = 1;
    endfunction

    // A FAIL marker that the ingress appends to a committed record. The RX
    // buffer writes it as a column of that record, so it neither leaves out
    // a FAIL marker nor is left out behind one.
    function void append_fail();
      exp_record r = new();
      r.kind = REC_FAIL;
      recs.push_back(r);
      hold = 1;
      if (!ingress_hold) error_words++;
      ingress_hold = 1;
      appended_fails++;
    endfunction

    // A failure of the selected device outside a record, at the current
    // column: behind a record committed in this word it is appended to that
    // record, otherwise it is a failed record of one column, and a record
    // that starts behind it in the word is not written.
    function void fail_outside();
      if (!selected() || ingress_hold) return;
      if (last_end_cur && last_written && last_good) begin
        append_fail();
      end else begin
        record_fail();
        lone_fails++;
        lone_cur = 1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Packets
    // -------------------------------------------------------------------------
    // Decision at the S column, with the state after every earlier packet
    function void decide(cmd_pkt p, output bit act, output bit fwd, output bit respond);
      logic [ 7:0] code = p.code();
      logic [15:0] id = p.field();
      act     = 0;
      fwd     = 0;
      respond = 0;
      if (code == CMD_TARGET) begin
        fwd     = 1;
        act     = selected() || id == target_id;
        respond = id == target_id;
      end else if (code == CMD_CONFIG) begin
        act = target_id == 0;
        fwd = target_id != 0;
      end else if (code >= RSP_CONFIGR && code <= RSP_BONDR) begin
        fwd = 1;
      end else begin
        act = selected();
        fwd = !selected();
      end
    endfunction

    function void add_packet(cmd_pkt p, int unsigned gap = 0);
      bit act;
      bit fwd;
      bit respond;
      bit good;
      bit write_off;
      bit start_in_cur;
      int unsigned crc_word;
      space_start(gap);
      last_start = pos;
      decide(p, act, fwd, respond);
      if (fwd) forwarded++;
      write_off       = lone_cur;
      start_in_cur    = 1;

      // S column and the word flags
      cur.frm.sop     = 1'b1;
      cur.frm.sop_col = COL_IDX_BITS'(cur_cols);
      begin
        int unsigned words_before = words.size();
        foreach (p.cols[i]) put_col(i == 0 ? COL_S : COL_D, p.cols[i], 1, 1, fwd);
        put_col(COL_D, p.crc(), 1, cur_cols == WORD_COLS - 1, fwd);
        start_in_cur = words.size() == words_before;
      end

      // CRC column, marked as body when its T falls in the next word
      if (cur.frm.eop[0]) begin
        cur.frm.eop[1]      = 1'b1;
        cur.frm.eop_col[1]  = COL_IDX_BITS'(cur_cols);
        cur.frm.eop_good[1] = !p.bad_crc;
      end else begin
        cur.frm.eop[0]      = 1'b1;
        cur.frm.eop_col[0]  = COL_IDX_BITS'(cur_cols);
        cur.frm.eop_good[0] = !p.bad_crc;
      end
      put_col(COL_T, COL_DATA_T, 1, 0, fwd);

      // End of packet at ingress; a deselected device never enters error hold.
      // A record behind a failure of one column alone in its word is not
      // written, which the executor in error hold could not tell.
      good = !p.bad_crc && fields_ok(p.cols);
      last_written = act && !write_off;
      last_good = good;
      last_start_cur = cur_cols != 0 && start_in_cur;
      last_end_cur = cur_cols != 0;
      if (act && write_off) suppressed++;
      if (act) begin
        records++;
        if (p.code() == CMD_TARGET && !respond) quiet_records++;
        if (!p.bad_crc && !good) format_errors++;
        if (good && !write_off) begin
          logic [31:0] stored[$] = p.cols;
          if (!respond && p.code() == CMD_TARGET) stored[0][7:0] = 8'h00;
          push_record(REC_PACKET, stored);
          execute(p.cols, respond);
        end else if (!good && selected()) begin
          record_fail();
        end
      end
      if (good) begin
        if (p.code() == CMD_TARGET) begin
          match = p.field() == target_id;
        end else if (p.code() == CMD_CONFIG && act) begin
          target_id = p.field();
          match     = 0;
        end
      end
    endfunction

    // A packet over the length limit as the framer passes it on, with its
    // 1,033rd column marked and a failed end at its T. A forwarded packet
    // passes whole, and the record of an acted-on one fails at the mark.
    // With tag set, the word of the 1,033rd column is tagged with it and the
    // word of the T with tag + 1.
    function void add_long_packet(cmd_pkt p, int unsigned gap = 0, int tag = -1);
      bit          act;
      bit          fwd;
      bit          respond;
      int unsigned len = p.cols.size() + 2;
      space_start(gap);
      last_start = pos;
      decide(p, act, fwd, respond);
      if (fwd) forwarded++;

      cur.frm.sop     = 1'b1;
      cur.frm.sop_col = COL_IDX_BITS'(cur_cols);
      for (int unsigned i = 0; i < len; i++) begin
        if (i == MAX_PACKET_COLS) begin
          cur.frm.over     = 1'b1;
          cur.frm.over_col = COL_IDX_BITS'(cur_cols);
          if (tag >= 0) mark_next(tag);
        end
        if (i + 1 == len && tag >= 0) mark_next(tag + 1);
        if (i + 2 < len) begin
          put_col(i == 0 ? COL_S : COL_D, p.cols[i], 1, 1, fwd);
        end else if (i + 1 < len) begin
          put_col(COL_D, p.crc(), 1, cur_cols == WORD_COLS - 1, fwd);
        end else begin
          if (cur.frm.eop[0]) begin
            cur.frm.eop[1]     = 1'b1;
            cur.frm.eop_col[1] = COL_IDX_BITS'(cur_cols);
          end else begin
            cur.frm.eop[0]     = 1'b1;
            cur.frm.eop_col[0] = COL_IDX_BITS'(cur_cols);
          end
          put_col(COL_T, COL_DATA_T, 1, 0, fwd);
        end
      end

      last_written = 0;
      if (act) begin
        records++;
        if (selected()) record_fail();
      end
    endfunction

    // CLEAR between words; a packet in progress is cut and dropped
    function void add_clear(cmd_pkt cut, bit with_word);
      if (cut != null) begin
        bit act;
        bit fwd;
        bit respond;
        space_start(0);
        last_start = pos;
        decide(cut, act, fwd, respond);
        cur.frm.sop     = 1'b1;
        cur.frm.sop_col = COL_IDX_BITS'(cur_cols);
        put_col(COL_S, cut.cols[0], 1, 1, fwd);
        for (int i = 1; cur_cols != 0; i++) put_col(COL_D, $urandom, 1, 1, fwd);
      end else begin
        finish();
      end
      if (with_word) begin
        pending_clear = 1;
        cur.frm.abort = cut != null;
      end else begin
        frm_stim_t w = '{frm: '0, stray: '0, loss: 1'b0, fwd: '0, clear: 1'b0, mark: 0};
        w.frm       = '0;
        w.frm.evt   = LINK_CLEAR;
        w.frm.abort = cut != null;
        w.clear     = 1;
        w.mark      = -1;
        words.push_back(w);
      end
      ingress_hold = 0;
      hold         = 0;
      begin
        logic [31:0] none[$];
        push_record(REC_CLEAR, none);
      end
    endfunction

    // A D or T column outside a packet, which the framer reports as a framing
    // error behind the packet that started in the word or else ahead of the
    // next one. A run of D columns up to its T is one error.
    function void add_stray(int unsigned run = 0);
      if (cur.frm.sop) cur.stray[1] = 1'b1;
      else cur.stray[0] = 1'b1;
      strays++;
      if (!selected()) desel_strays++;
      if (selected() && !ingress_hold) stray_fails++;
      fail_outside();
      for (int unsigned i = 0; i < run; i++) put_col(COL_D, $urandom, 0, 0, 0);
      put_col(run == 0 ? COL_T : COL_D, run == 0 ? COL_DATA_T : $urandom, 0, 0, 0);
      if (run != 0) put_col(COL_T, COL_DATA_T, 0, 0, 0);
    endfunction

    // A break of the stream between words, a loss of alignment when loss is
    // set. With cut, the packet's S lands in column cut_col and the break
    // cuts it at the end of that word. Its columns up to its T follow when
    // rest is set, dropped by the framer. A CLEAR never comes this way.
    function void add_break(bit loss, cmd_pkt cut = null, int unsigned cut_col = 0, bit rest = 0);
      frm_stim_t w = '{frm: '0, stray: '0, loss: loss, fwd: '0, clear: 1'b0, mark: -1};
      bit act;
      bit fwd;
      bit respond;
      int unsigned next_col = 1;
      logic [31:0] all_cols[$];
      w.frm = '0;
      if (cut != null) begin
        align_start(cut_col);
        last_start = pos;
        decide(cut, act, fwd, respond);
        if (fwd) forwarded++;
        foreach (cut.cols[i]) all_cols.push_back(cut.cols[i]);
        all_cols.push_back(cut.crc());
        cur.frm.sop     = 1'b1;
        cur.frm.sop_col = COL_IDX_BITS'(cur_cols);
        put_col(COL_S, all_cols[0], 1, 1, fwd);
        while (cur_cols != 0) begin
          put_col(COL_D, next_col < all_cols.size() ? all_cols[next_col] : $urandom, 1, 1, fwd);
          next_col++;
        end
        w.frm.abort = 1'b1;
        if (act) begin
          records++;
          if (!selected()) begin
            cut_drops++;
          end else begin
            if (!ingress_hold) cut_fails++;
            record_fail();
          end
        end
      end else begin
        finish();
      end
      words.push_back(w);
      last_written = 0;
      if (loss && selected() && !ingress_hold) begin
        loss_fails++;
        record_fail();
      end
      if (cut != null && rest) begin
        while (next_col < all_cols.size()) begin
          put_col(COL_D, all_cols[next_col], 0, 0, 0);
          next_col++;
        end
        put_col(COL_T, COL_DATA_T, 0, 0, 0);
      end
    endfunction

    // Tag the word that holds the next column, for timing checks
    function void mark_next(int value);
      cur.mark = value;
    endfunction
  endclass

endpackage
