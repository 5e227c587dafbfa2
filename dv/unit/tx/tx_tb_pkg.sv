// =============================================================================
// tx_tb_pkg.sv : response source, lane receiver and stream checker
// =============================================================================
package tx_tb_pkg;
  import ppr_pkg::*;
  import fwd_stream_pkg::*;

  import "DPI-C" function int unsigned ppr_crc32_col(
    input int unsigned crc,
    input int unsigned col,
    input int          n
  );

  // ---------------------------------------------------------------------------
  // Counters shared by every checker
  // ---------------------------------------------------------------------------
  class tb_log;
    static int unsigned errors = 0;
    static longint      checks = 0;
    static longint      cycle  = 0;

    static function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        $error("cycle %0d: %s", cycle, what);
      end
    endfunction
  endclass

  typedef col_t cols_t[$];

  function automatic string cols_text(cols_t c, int unsigned limit = 12);
    string s = "";
    foreach (c[i]) begin
      if (i >= limit) begin
        s = {s, $sformatf("... (%0d columns)", c.size())};
        break;
      end
      case (c[i].kind)
        COL_D:   s = {s, $sformatf("D%08h ", c[i].data)};
        COL_S:   s = {s, $sformatf("S%08h ", c[i].data)};
        COL_T:   s = {s, "T "};
        COL_P:   s = {s, "P "};
        default: s = {s, "E "};
      endcase
    end
    return s;
  endfunction

  function automatic bit same_cols(cols_t a, cols_t b);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) begin
      if (a[i].kind != b[i].kind) return 0;
      if (a[i].kind == COL_S && a[i].data[31:8] != b[i].data[31:8]) return 0;
      if (a[i].kind == COL_D && a[i].data != b[i].data) return 0;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Own responses
  // ---------------------------------------------------------------------------
  class own_resp;
    int unsigned        id;
    logic        [31:0] header                                                    [$];
    logic        [31:0] payload                                                   [$];
    cols_t              packet;  // as it must appear on the link
    longint             complete_at;  // cycle the payload was complete, -1 before
    bit                 scanr;

    // The packet: S and header columns, payload, CRC over SOP to the last
    // payload byte, least significant byte first, then T
    function void build();
      int unsigned crc = 0;
      packet.delete();
      foreach (header[i]) begin
        logic [31:0] d = header[i];
        if (i == 0) d[7:0] = CHAR_SOP;
        packet.push_back(make_col(i == 0 ? COL_S : COL_D, d));
        crc = ppr_crc32_col(crc, d, 4);
      end
      foreach (payload[i]) begin
        packet.push_back(make_col(COL_D, payload[i]));
        crc = ppr_crc32_col(crc, payload[i], 4);
      end
      packet.push_back(make_col(COL_D, crc));
      packet.push_back(make_col(COL_T, COL_DATA_T));
    endfunction
  endclass

  // Executor header stream and the response buffer behind the collector
  class resp_source;
    int unsigned long_permille = 30;
    int unsigned scanr_permille = 600;
    int unsigned valid_permille = 800;
    int unsigned write_permille = 700;
    int unsigned max_frames = 64;
    int unsigned next_id = 0;

    own_resp queued[$];  // headers still to be issued
    own_resp expected[$];  // issued, not yet seen on the link
    own_resp writing[$];  // payloads still to be written
    int unsigned hdr_index = 0;
    int unsigned write_index = 0;

    // Response buffer: beats written and not yet read, per payload
    colword_t beats[$];
    int unsigned complete_count = 0;
    int unsigned buffered = 0;  // payloads started in the buffer, not yet read
    bit read_last_q = 0;

    function own_resp make(int unsigned frames = 0, bit force_scanr = 0);
      own_resp r = new();
      int unsigned kind = $urandom_range(999);
      r.id          = next_id++;
      r.complete_at = -1;
      if (force_scanr || kind < scanr_permille) begin
        int unsigned n = frames;
        if (n == 0 && !force_scanr) begin
          if ($urandom_range(999) < long_permille) n = 1024;
          else n = $urandom_range(max_frames);
        end
        r.scanr = 1;
        r.header.push_back({8'h05, 8'(r.id), RSP_SCANR, 8'($urandom)});
        r.header.push_back(32'(n));
        r.header.push_back($urandom);
        for (int unsigned i = 0; i < n; i++) r.payload.push_back($urandom);
      end else begin
        // CONFIGR and the like, RAWR, or a CH-SELECTR with its entries
        int unsigned cols = $urandom_range(2) == 0 ? 1 : $urandom_range(18, 2);
        r.header.push_back({8'(r.id >> 8), 8'(r.id), RSP_CHSELECTR, 8'($urandom)});
        for (int unsigned i = 1; i < cols; i++) r.header.push_back($urandom);
      end
      r.build();
      return r;
    endfunction

    function void add(own_resp r);
      queued.push_back(r);
      if (r.payload.size() != 0) writing.push_back(r);
      else r.complete_at = 0;
    endfunction

    function bit idle();
      return queued.size() == 0 && writing.size() == 0 && beats.size() == 0;
    endfunction

    // Header columns, one per transfer
    function void drive_header(output logic valid, output resp_col_t col);
      valid = 0;
      col   = '0;
      if (queued.size() == 0 || $urandom_range(999) >= valid_permille) return;
      valid            = 1;
      col.data         = queued[0].header[hdr_index];
      col.last         = hdr_index == queued[0].header.size() - 1;
      col.payload_cols = hdr_index == 0 ? FRAMES_BITS'(queued[0].payload.size()) : '0;
    endfunction

    function void header_taken();
      if (hdr_index == queued[0].header.size() - 1) begin
        expected.push_back(queued[0]);
        void'(queued.pop_front());
        hdr_index = 0;
      end else begin
        hdr_index++;
      end
    endfunction

    // Collector side: one beat per write, at most two payloads in the buffer
    function void write_cycle();
      own_resp     r;
      colword_t    b;
      int unsigned left;
      if (writing.size() == 0 || $urandom_range(999) >= write_permille) return;
      if (write_index == 0 && buffered >= 2) return;
      r    = writing[0];
      left = r.payload.size() - write_index;
      b    = '0;
      b.first = write_index == 0;
      for (int unsigned c = 0; c < WORD_COLS && c < left; c++) begin
        b.col_valid[c] = 1'b1;
        b.data[c*COL_BITS+:COL_BITS] = r.payload[write_index+c];
      end
      b.last = left <= WORD_COLS;
      if (write_index == 0) buffered++;
      beats.push_back(b);
      if (b.last) begin
        r.complete_at = tb_log::cycle;
        complete_count++;
        void'(writing.pop_front());
        write_index = 0;
      end else begin
        write_index += WORD_COLS;
      end
    endfunction

    function void drive_payload(output logic valid, output colword_t beat);
      valid = beats.size() != 0;
      beat  = valid ? beats[0] : '0;
    endfunction

    // The count drops the cycle after the last beat is read
    function logic [1:0] completes();
      return 2'(complete_count);
    endfunction

    function void payload_taken();
      colword_t b = beats.pop_front();
      if (b.last) begin
        complete_count--;
        buffered--;
      end
    endfunction

    function void reset();
      queued.delete();
      expected.delete();
      writing.delete();
      beats.delete();
      hdr_index      = 0;
      write_index    = 0;
      complete_count = 0;
      buffered       = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // What the receiver reports, in link order
  // ---------------------------------------------------------------------------
  typedef enum {
    TOK_PACKET,
    TOK_CUT,
    TOK_CLEAR,
    TOK_BOND,
    TOK_FLOW,
    TOK_ERROR
  } tok_kind_e;

  typedef struct {
    tok_kind_e kind;
    cols_t     cols;
    bit        xoff;
    longint    start;        // cycle of the first block
    longint    stop;
    int        start_col;
    bit        tail_fill;    // only P after the T in its last word
    bit        at_boundary;  // no packet was open when its first word began
  } token_t;

  // Forwarded stream as the link must carry it, built from the forwarder's
  // expected items: packets complete at their T, packets that an accepted S or
  // a CLEAR set ends without a T, events in their place, and a marker where a
  // received XOFF or XON gives its slot to the flow word.
  typedef enum {
    FWD_PACKET,
    FWD_CUT,
    FWD_CLEAR,
    FWD_BOND,
    FWD_FLOW
  } fwd_kind_e;

  typedef struct {
    fwd_kind_e kind;
    cols_t     cols;
    bit        xoff;
    longint    in_cycle;
  } fwd_token_t;

  typedef struct {
    word_t  word;
    longint in_cycle;
  } fwd_word_exp_t;

  // ---------------------------------------------------------------------------
  // Lane receiver
  // ---------------------------------------------------------------------------
  // Descrambles each lane bit by bit, decodes every block by the block table
  // with the transmitter's fill rules, assembles words by the lane mode and
  // parses packets.
  class lane_receiver;
    int unsigned        lanes                         = 1;
    int unsigned        switch_left                   = 0;
    logic        [57:0] history          [NUM_LANES];
    bit                 synced                        = 0;

    // Word assembly
    col_t               part             [        $];
    longint             part_start;
    int unsigned        bond_pending                  = 0;

    // Packet parse
    bit                 in_packet                     = 0;
    cols_t              packet;
    longint             packet_start;
    int                 packet_col;
    bit                 packet_free;

    // Results
    token_t             tokens           [        $];
    word_t              words            [        $];
    longint             word_cycle       [        $];
    int unsigned        blocks_since_idle[NUM_LANES];
    int unsigned        idle_gap_max                  = 0;
    int unsigned        link_words                    = 0;
    int unsigned        idle_sets                     = 0;
    int unsigned        idle_in_packet                = 0;
    int unsigned        links_in_packet               = 0;
    int unsigned        column_words                  = 0;
    longint             last_sop_col                  = -8;
    int unsigned        spacing_checks                = 0;

    // A sender that breaks the spacing rule, whose close S inside a packet is
    // rejected and kept as one of its columns
    bit                 rejected_ok                   = 0;
    int unsigned        rejected_seen                 = 0;

    function new();
      foreach (history[l]) history[l] = '0;
      foreach (blocks_since_idle[l]) blocks_since_idle[l] = 0;
    endfunction

    function void fail(string what);
      tb_log::check(0, $sformatf("receiver: %s", what));
    endfunction

    // Self-synchronous descrambler, one bit at a time in transmission order
    function logic [63:0] descramble(int l, logic [65:0] blk);
      logic [63:0] out;
      for (int i = 0; i < 64; i++) begin
        logic r = blk[2+i];
        out[i]     = r ^ history[l][38] ^ history[l][57];
        history[l] = {history[l][56:0], r};
      end
      return out;
    endfunction

    static function bit char_kind(logic [7:0] c, output col_kind_e k);
      case (c)
        CHAR_EOP:   k = COL_T;
        CHAR_IDLE:  k = COL_P;
        CHAR_ERROR: k = COL_E;
        default: begin
          k = COL_E;
          return 0;
        end
      endcase
      return 1;
    endfunction

    // Decode of one block: 0 columns, 1 link word, 2 bad
    function int decode(int l, logic [65:0] blk, output col_t c0, output col_t c1,
                        output logic [7:0] link, output logic [7:0] b[8]);
      logic [63:0] d = descramble(l, blk);
      col_kind_e k0;
      col_kind_e k1;
      for (int k = 0; k < 8; k++) b[k] = d[8*k+:8];
      link = 8'h00;
      c0   = make_col(COL_E, COL_DATA_E);
      c1   = make_col(COL_E, COL_DATA_E);
      // Sync 01 in transmission order is a data block
      if (blk[0] == 1'b0 && blk[1] == 1'b1) begin
        c0 = make_col(COL_D, {b[3], b[2], b[1], b[0]});
        c1 = make_col(COL_D, {b[7], b[6], b[5], b[4]});
        return 0;
      end
      if (!(blk[0] == 1'b1 && blk[1] == 1'b0)) begin
        fail($sformatf("lane %0d: sync header %b%b", l, blk[0], blk[1]));
        return 2;
      end
      case (b[0])
        8'hFB: begin
          c0 = make_col(COL_S, {b[3], b[2], b[1], 8'hFB});
          c1 = make_col(COL_D, {b[7], b[6], b[5], b[4]});
        end
        8'h33: begin
          if (!char_kind(b[1], k0) || b[2] != b[1] || b[3] != b[1] || b[4] != 8'hFB) begin
            fail($sformatf("lane %0d: 0x33 block %p", l, b));
            return 2;
          end
          c0 = make_col(k0, {4{b[1]}});
          c1 = make_col(COL_S, {b[7], b[6], b[5], 8'hFB});
        end
        8'hCC: begin
          if (!char_kind(b[5], k1) || b[6] != b[5] || b[7] != b[5]) begin
            fail($sformatf("lane %0d: 0xCC block %p", l, b));
            return 2;
          end
          c0 = make_col(COL_D, {b[4], b[3], b[2], b[1]});
          c1 = make_col(k1, {4{b[5]}});
        end
        8'h1E: begin
          if (!char_kind(
                  b[1], k0
              ) || !char_kind(
                  b[5], k1
              ) || b[2] != b[1] || b[3] != b[1] || b[4] != b[5] || b[6] != b[5] ||
                  b[7] != b[5]) begin
            fail($sformatf("lane %0d: 0x1E block %p", l, b));
            return 2;
          end
          c0 = make_col(k0, {4{b[1]}});
          c1 = make_col(k1, {4{b[5]}});
        end
        8'hBC, 8'h7C, 8'h1C, 8'h5C: begin
          for (int k = 1; k < 8; k++) begin
            if (b[k] != b[0]) begin
              fail($sformatf("lane %0d: link block %p", l, b));
              return 2;
            end
          end
          link = b[0];
          return 1;
        end
        default: begin
          fail($sformatf("lane %0d: block type %02h", l, b[0]));
          return 2;
        end
      endcase
      return 0;
    endfunction

    // Bond set packet of one lane: FB 07 00 LANE and its CRC
    static function bit bond_start(logic [65:0] blk, logic [7:0] b[8]);
      return blk[1:0] == 2'b01 && b[0] == 8'hFB && b[1] == CMD_BOND && b[2] == 8'h00;
    endfunction

    function void push_token(tok_kind_e kind, bit xoff, longint start);
      token_t t;
      t.kind        = kind;
      t.xoff        = xoff;
      t.start       = start;
      t.stop        = tb_log::cycle;
      t.start_col   = 0;
      t.tail_fill   = 1;
      t.at_boundary = 1;
      tokens.push_back(t);
    endfunction

    // Packet that an accepted S or a CLEAR set ends without its T
    function void push_cut();
      token_t t;
      t.kind        = TOK_CUT;
      t.cols        = packet;
      t.start       = packet_start;
      t.stop        = tb_log::cycle;
      t.start_col   = packet_col;
      t.at_boundary = packet_free;
      t.tail_fill   = 1;
      tokens.push_back(t);
      in_packet = 0;
    endfunction

    // Packet parse over one assembled word
    function void parse_word(word_t w, longint start);
      bit open_at_start = in_packet;
      words.push_back(w);
      word_cycle.push_back(start);
      column_words++;
      if (!in_packet && w[0].kind == COL_E) begin
        for (int c = 0; c < WORD_COLS; c++) begin
          if (w[c].kind != COL_E) fail("ERROR word with other columns");
        end
        push_token(TOK_ERROR, 0, start);
        return;
      end
      for (int c = 0; c < WORD_COLS; c++) begin
        case (w[c].kind)
          COL_S: begin
            // Packet starts at least eight columns apart. An S that far from
            // the last one is accepted and ends an open packet there.
            longint at = longint'(column_words - 1) * WORD_COLS + c;
            bit     accepted = at - last_sop_col >= 8;
            spacing_checks++;
            if (!accepted && in_packet && rejected_ok) begin
              packet.push_back(w[c]);
              rejected_seen++;
              continue;
            end
            if (!accepted)
              fail($sformatf("S %0d columns after the previous one", at - last_sop_col));
            last_sop_col = at;
            if (in_packet && !accepted) fail($sformatf("S inside a packet: %s", cols_text(packet)));
            else if (in_packet) push_cut();
            in_packet    = 1;
            packet       = {w[c]};
            packet_start = start;
            packet_col   = c;
            packet_free  = !open_at_start;
          end
          COL_D, COL_E: begin
            if (!in_packet) fail($sformatf("%s column outside a packet", w[c].kind.name()));
            else packet.push_back(w[c]);
          end
          COL_T: begin
            if (!in_packet) fail("T outside a packet");
            else begin
              token_t t;
              packet.push_back(w[c]);
              t.kind        = TOK_PACKET;
              t.cols        = packet;
              t.start       = packet_start;
              t.stop        = tb_log::cycle;
              t.start_col   = packet_col;
              t.at_boundary = packet_free;
              t.tail_fill   = 1;
              for (int k = c + 1; k < WORD_COLS; k++) begin
                if (w[k].kind != COL_P) t.tail_fill = 0;
              end
              tokens.push_back(t);
              in_packet = 0;
            end
          end
          default: begin
            if (in_packet) fail("P inside a packet");
          end
        endcase
      end
    endfunction

    // One cycle of all lanes
    function void cycle_in(logic [NUM_LANES-1:0][BLOCK_BITS-1:0] tx, bit in_reset);
      col_t       c0        [NUM_LANES];
      col_t       c1        [NUM_LANES];
      logic [7:0] link      [NUM_LANES];
      logic [7:0] b         [NUM_LANES] [8];
      int         kind      [NUM_LANES];
      bit         switching;

      for (int l = 0; l < NUM_LANES; l++) begin
        logic [7:0] bytes[8];
        if (in_reset) begin
          if (tx[l] != '0) fail($sformatf("lane %0d not quiet in reset", l));
          void'(descramble(l, tx[l]));
          continue;
        end
        kind[l] = decode(l, tx[l], c0[l], c1[l], link[l], bytes);
        b[l]    = bytes;
        if (kind[l] == 1 && link[l] == CHAR_IDLE) begin
          if (blocks_since_idle[l] > idle_gap_max && l < lanes) idle_gap_max = blocks_since_idle[l];
          blocks_since_idle[l] = 0;
        end else begin
          blocks_since_idle[l]++;
        end
      end
      if (in_reset) begin
        part.delete();
        in_packet    = 0;
        last_sop_col = longint'(column_words) * WORD_COLS - 8;
        bond_pending = 0;
        foreach (blocks_since_idle[l]) blocks_since_idle[l] = 0;
        return;
      end
      switching = switch_left != 0;
      if (switching) switch_left--;

      // Lanes outside the mode send IDLE
      for (int l = lanes; l < NUM_LANES; l++) begin
        if (!switching && !(kind[l] == 1 && link[l] == CHAR_IDLE)) begin
          fail($sformatf("inactive lane %0d not IDLE in x%0d", l, lanes));
        end
      end

      // Second block of a BOND set: T then P on every lane
      if (bond_pending != 0) begin
        for (int l = 0; l < lanes; l++) begin
          if (!(kind[l] == 0 && c0[l].kind == COL_T && c1[l].kind == COL_P)) begin
            fail($sformatf("lane %0d: BOND packet without its T P block", l));
          end
        end
        bond_pending = 0;
        return;
      end

      // Link words, BOND sets and column blocks at word boundaries
      if (part.size() == 0 && kind[0] == 1) begin
        for (int l = 1; l < lanes; l++) begin
          if (switching) continue;
          if (!(kind[l] == 1 && link[l] == link[0]))
            fail($sformatf("split link set on lane %0d", l));
        end
        link_words++;
        if (in_packet) links_in_packet++;
        case (link[0])
          CHAR_IDLE: begin
            idle_sets++;
            if (in_packet) idle_in_packet++;
          end
          CHAR_XOFF: push_token(TOK_FLOW, 1, tb_log::cycle);
          CHAR_XON:  push_token(TOK_FLOW, 0, tb_log::cycle);
          default: begin
            if (in_packet) push_cut();
            push_token(TOK_CLEAR, 0, tb_log::cycle);
          end
        endcase
        return;
      end
      if (switching) fail("traffic while the lane mode changes");
      if (part.size() == 0 && kind[0] == 0 && bond_start(tx[0], b[0])) begin
        for (int l = 0; l < lanes; l++) begin
          int unsigned crc = ppr_crc32_col(0, {8'(l), 8'h00, CMD_BOND, CHAR_SOP}, 4);
          if (!(kind[l] == 0 && bond_start(
                  tx[l], b[l]
              ) && b[l][3] == 8'(l) && {b[l][7], b[l][6], b[l][5], b[l][4]} == crc)) begin
            fail($sformatf("lane %0d: BOND packet %p, CRC %08h", l, b[l], crc));
          end
        end
        push_token(TOK_BOND, 0, tb_log::cycle);
        bond_pending = 1;
        return;
      end
      if (part.size() == 0) part_start = tb_log::cycle;
      for (int l = 0; l < lanes; l++) begin
        if (kind[l] != 0) begin
          fail($sformatf("lane %0d: link block inside a word", l));
          part.delete();
          return;
        end
      end

      // Block k of a word sits on lane k mod n in cycle k / n
      begin
        col_t order[$];
        for (int l = 0; l < lanes; l++) begin
          order.push_back(c0[l]);
          order.push_back(c1[l]);
        end
        part = {part, order};
      end
      if (part.size() == WORD_COLS) begin
        word_t w;
        for (int c = 0; c < WORD_COLS; c++) w[c] = part[c];
        part.delete();
        parse_word(w, part_start);
      end
    endfunction

    function void set_lanes(int unsigned n);
      lanes       = n;
      switch_left = 16;
    endfunction

    function void reset();
      part.delete();
      in_packet    = 0;
      last_sop_col = longint'(column_words) * WORD_COLS - 8;
      bond_pending = 0;
    endfunction
  endclass

endpackage
