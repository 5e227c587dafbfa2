// =============================================================================
// framer_tb_pkg.sv : framer stimulus and reference model
// =============================================================================
package framer_tb_pkg;
  import ppr_pkg::*;

  import "DPI-C" function int unsigned ppr_crc32_col(
    input int unsigned crc,
    input int unsigned col,
    input int          n
  );

  localparam int unsigned MAX_PACKET_COLS = 1032;
  localparam int unsigned START_SPACING = 8;
  localparam int unsigned RESET_DRAIN = 300;

  // One cycle at the framer input
  typedef struct packed {
    logic  rst;
    logic  valid;
    word_t word;
    link_e evt;
    logic  brk;
    logic  loss;
  } in_beat_t;

  // One cycle at the framer output that carries anything
  typedef struct packed {
    logic                         valid;
    word_t                        word;
    link_e                        evt;
    logic                         abort;
    logic [WORD_COLS-1:0]         pkt;
    logic [WORD_COLS-1:0]         body;
    logic                         sop;
    logic [COL_IDX_BITS-1:0]      sop_col;
    logic                         over;
    logic [COL_IDX_BITS-1:0]      over_col;
    logic [1:0]                   eop;
    logic [1:0][COL_IDX_BITS-1:0] eop_col;
    logic [1:0]                   eop_good;
    logic [1:0]                   stray;
    logic                         loss;
  } out_beat_t;

  // One accepted packet, positions in stream columns
  typedef struct packed {
    longint      start;
    longint      stop;
    logic        closed_by_end;
    logic        good;
    int unsigned cols;
  } packet_t;

  function automatic col_t make_col(col_kind_e kind, logic [31:0] data);
    col_t col;
    col.kind = kind;
    col.data = data;
    return col;
  endfunction

  function automatic col_t fill_col();
    return make_col(COL_P, COL_DATA_P);
  endfunction

  // CRC from the SOP byte through the given columns
  function automatic logic [31:0] packet_crc(col_t cols[$], int unsigned count);
    int unsigned crc = 0;
    for (int unsigned i = 0; i < count; i++) begin
      logic [31:0] data = cols[i].data;
      if (i == 0) data[7:0] = CHAR_SOP;
      crc = ppr_crc32_col(crc, data, 4);
    end
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  class framer_stim;
    col_t        cols                 [$];
    in_beat_t    beats                [$];
    longint      last_start                = -1000;
    int unsigned injected_last_payload     = 0;
    int unsigned event_with_word           = 0;
    int unsigned lost_starts               = 0;

    // Fill until a start at the next column keeps the spacing
    function void space_for_start(int unsigned extra);
      while (longint'(cols.size()) - last_start < START_SPACING) cols.push_back(fill_col());
      repeat (extra) cols.push_back(fill_col());
    endfunction

    function void pad_to_word();
      while (cols.size() % WORD_COLS != 0) cols.push_back(fill_col());
    endfunction

    // A packet of len columns from S to T
    function void add_packet(int unsigned len, bit crc_last = 0, bit keep_end = 1);
      col_t        packet                                                            [$];
      logic [31:0] head = {8'($urandom()), 8'($urandom()), 8'($urandom()), CHAR_SOP};
      packet.push_back(make_col(COL_S, head));
      for (int unsigned i = 0; i + 3 < len; i++) packet.push_back(make_col(COL_D, $urandom()));
      packet.push_back(make_col(COL_D, packet_crc(packet, packet.size())));
      if (crc_last && len > 3) begin
        int unsigned bit_index = $urandom_range(31);
        packet[len-3].data[bit_index] ^= 1'b1;
        injected_last_payload++;
      end
      packet.push_back(make_col(COL_T, COL_DATA_T));
      last_start = cols.size();
      foreach (packet[i]) begin
        if (keep_end || i + 2 < packet.size()) cols.push_back(packet[i]);
      end
    endfunction

    function int unsigned random_length();
      int unsigned pick = $urandom_range(99);
      if (pick < 35) return $urandom_range(8, 3);
      if (pick < 70) return $urandom_range(64, 9);
      if (pick < 95) return $urandom_range(400, 65);
      if (pick < 98) return $urandom_range(MAX_PACKET_COLS, 1000);
      return MAX_PACKET_COLS;
    endfunction

    // Random packet with its own faults
    function void add_random_packet();
      int unsigned pick = $urandom_range(199);
      int unsigned len = random_length();
      int unsigned first;
      space_for_start($urandom_range(3) == 0 ? $urandom_range(20) : 0);
      first = cols.size();
      if (pick < 8) begin
        add_packet(len, 1);
      end else if (pick < 12) begin
        add_packet(len);
        cols[first+$urandom_range(len-2, 1)] = make_col(COL_E, COL_DATA_E);
      end else if (pick < 14) begin
        add_packet(len);
        cols[first+$urandom_range(len-2, 1)] = fill_col();
      end else if (pick < 18) begin
        // No CRC and T, so the next start lands inside this packet
        add_packet(len < 10 ? 10 : len, 0, 0);
        last_start = longint'(cols.size()) - START_SPACING;
      end else if (pick < 22 && len > START_SPACING) begin
        add_packet(len);
        cols[first+$urandom_range(START_SPACING-1, 1)] = make_col(COL_S, $urandom());
      end else if (pick < 25) begin
        add_packet($urandom_range(MAX_PACKET_COLS + 8, MAX_PACKET_COLS + 1));
      end else if (pick < 26) begin
        add_packet($urandom_range(2 * MAX_PACKET_COLS, MAX_PACKET_COLS + 9), $urandom_range(1));
      end else if (pick < 29) begin
        // Second start less than eight columns after the first
        add_packet($urandom_range(5, 3));
        repeat ($urandom_range(2)) cols.push_back(fill_col());
        add_packet($urandom_range(12, 3));
        last_start = first;
      end else if (pick < 32) begin
        add_packet(len);
        cols.push_back(make_col(COL_T, COL_DATA_T));
      end else if (pick < 38) begin
        add_lost_start(len);
      end else if (pick < 40) begin
        // A run of D columns outside a packet up to a T, right behind a packet
        add_packet(len);
        repeat ($urandom_range(3, 1)) cols.push_back(make_col(COL_D, $urandom()));
        cols.push_back(make_col(COL_T, COL_DATA_T));
      end else begin
        add_packet(len);
      end
    endfunction

    // A packet whose S column a line error has destroyed, with the other column
    // of its block when that is the D behind it
    function void add_lost_start(int unsigned len);
      int unsigned first = cols.size();
      add_packet(len);
      cols[first] = make_col(COL_E, COL_DATA_E);
      if (first % 2 == 0 && len > 3) cols[first+1] = make_col(COL_E, COL_DATA_E);
      lost_starts++;
    endfunction

    // Directed cases, each on a fresh word
    function void add_directed();
      // Good packets of several lengths and start columns
      for (int unsigned len = 3; len <= 12; len++) begin
        for (int unsigned first = 0; first < WORD_COLS; first += 3) begin
          space_for_start(0);
          pad_to_word();
          repeat (first) cols.push_back(fill_col());
          add_packet(len);
        end
      end
      space_for_start(0);
      pad_to_word();
      add_packet(MAX_PACKET_COLS);
      // CRC error in the last payload column
      space_for_start(0);
      add_packet(20, 1);
      // E column
      space_for_start(0);
      add_packet(20);
      cols[cols.size()-5] = make_col(COL_E, COL_DATA_E);
      // Start inside a packet
      space_for_start(0);
      add_packet(30, 0, 0);
      last_start = longint'(cols.size()) - START_SPACING;
      space_for_start(0);
      add_packet(12);
      // End outside a packet
      cols.push_back(make_col(COL_T, COL_DATA_T));
      // Two starts in one word
      space_for_start(0);
      pad_to_word();
      add_packet(3);
      add_packet(4);
      last_start -= 3;
      // Starts seven columns apart, in one word and across words
      space_for_start(0);
      pad_to_word();
      add_packet(3);
      repeat (4) cols.push_back(fill_col());
      add_packet(6);
      last_start -= 7;
      space_for_start(0);
      pad_to_word();
      repeat (5) cols.push_back(fill_col());
      add_packet(3);
      repeat (4) cols.push_back(fill_col());
      add_packet(5);
      last_start -= 7;
      // Oversize, with the T in the 1,033rd column and far beyond it
      space_for_start(0);
      add_packet(MAX_PACKET_COLS + 1);
      space_for_start(0);
      add_packet(3 * MAX_PACKET_COLS + 5);
      // Oversize packet ended by an S, which counts no second error
      space_for_start(0);
      add_packet(MAX_PACKET_COLS + 40, 0, 0);
      last_start = longint'(cols.size()) - START_SPACING;
      space_for_start(0);
      add_packet(12);
      // Two ends in one word
      space_for_start(0);
      pad_to_word();
      repeat (2) cols.push_back(fill_col());
      add_packet(8);
      add_packet(3);
      space_for_start(0);
      pad_to_word();
      // Lost starts: in column 0 with its D, in column 1 of a word and across
      // words, a lone T, and a run that an accepted S follows in its word
      add_lost_start(12);
      space_for_start(0);
      pad_to_word();
      cols.push_back(fill_col());
      add_lost_start(30);
      space_for_start(0);
      pad_to_word();
      repeat (6) cols.push_back(fill_col());
      add_lost_start(5);
      space_for_start(0);
      pad_to_word();
      cols.push_back(make_col(COL_T, COL_DATA_T));
      cols.push_back(make_col(COL_D, $urandom()));
      cols.push_back(make_col(COL_T, COL_DATA_T));
      space_for_start(0);
      add_packet(6);
      // Behind a packet in its word, a lost start and a T, and a run of D
      space_for_start(0);
      pad_to_word();
      add_packet(3);
      add_lost_start(4);
      space_for_start(0);
      pad_to_word();
      add_packet(4);
      cols.push_back(make_col(COL_D, $urandom()));
      cols.push_back(make_col(COL_D, $urandom()));
      cols.push_back(make_col(COL_T, COL_DATA_T));
      for (int unsigned first = 0; first < 5; first++) begin
        space_for_start(0);
        pad_to_word();
        repeat (first) cols.push_back(fill_col());
        add_packet(3);
        cols.push_back(make_col(first % 2 ? COL_T : COL_D, first % 2 ? COL_DATA_T : $urandom()));
        if (first % 2 == 0) cols.push_back(make_col(COL_T, COL_DATA_T));
      end
      space_for_start(0);
      pad_to_word();
    endfunction

    // Directed link event or break between two words of a long packet, whose
    // rest arrives behind it
    function void add_cut(link_e evt, bit brk, bit loss = 0);
      in_beat_t beat = '0;
      space_for_start(0);
      pad_to_word();
      add_packet(40);
      make_beats(0, 0, 0, 0);
      beat.evt  = evt;
      beat.brk  = brk;
      beat.loss = loss;
      beats.push_back(beat);
    endfunction

    // Break or loss of alignment between packets
    function void add_gap_break(bit loss);
      in_beat_t beat = '0;
      space_for_start(0);
      pad_to_word();
      make_beats(0, 0, 0, 0);
      beat.brk  = 1'b1;
      beat.loss = loss;
      beats.push_back(beat);
    endfunction

    // An S in column 7 whose word a break follows, then the rest of its packet
    function void add_cut_at_seven(bit loss);
      in_beat_t beat = '0;
      space_for_start(0);
      pad_to_word();
      repeat (7) cols.push_back(fill_col());
      add_packet(20);
      make_beats(0, 0, 0, 0);
      beat.brk  = 1'b1;
      beat.loss = loss;
      beats.push_back(beat);
    endfunction

    // Core reset inside a packet, once the framer has drained, with a new
    // packet in the first cycle after it
    function void add_reset();
      in_beat_t beat = '0;
      space_for_start(0);
      pad_to_word();
      add_packet(60, 0, 0);
      pad_to_word();
      make_beats(0, 0, 0, 0);
      repeat (RESET_DRAIN) beats.push_back('0);
      beat.rst = 1'b1;
      beats.push_back(beat);
      last_start = -1000;
      add_packet(12);
      pad_to_word();
      make_beats(0, 0, 0, 0);
    endfunction

    // Whole words to beats, with link events, breaks and idle cycles between
    // words. A partial word stays for the next call.
    function void make_beats(int unsigned event_pct, int unsigned clear_permille,
                             int unsigned break_permille, int unsigned idle_pct);
      int unsigned words = cols.size() / WORD_COLS;
      for (int unsigned w = 0; w < words; w++) begin
        in_beat_t beat = '0;
        if ($urandom_range(999) < break_permille) begin
          beat.brk  = 1'b1;
          beat.loss = $urandom_range(1);
          if ($urandom_range(1)) begin
            beats.push_back(beat);
            beat = '0;
          end
        end
        if ($urandom_range(999) < clear_permille) begin
          beat.evt = LINK_CLEAR;
        end else if ($urandom_range(99) < event_pct) begin
          case ($urandom_range(
              2
          ))
            0: beat.evt = LINK_XOFF;
            1: beat.evt = LINK_XON;
            default: beat.evt = LINK_BOND;
          endcase
        end
        if (beat.evt != LINK_NONE && $urandom_range(1)) begin
          beats.push_back(beat);
          beat = '0;
        end
        beat.valid = 1'b1;
        for (int unsigned c = 0; c < WORD_COLS; c++) beat.word[c] = cols[w*WORD_COLS+c];
        if (beat.evt != LINK_NONE) event_with_word++;
        beats.push_back(beat);
        while ($urandom_range(99) < idle_pct) beats.push_back('0);
      end
      repeat (words * WORD_COLS) void'(cols.pop_front());
      last_start -= longint'(words * WORD_COLS);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Walks the stream one column at a time by the framing rules of the
  // specification. Each output beat carries the results of its own word.
  class framer_model;
    out_beat_t   beats                [$];
    int unsigned beat_of              [$];
    packet_t     packets              [$];
    int unsigned frame_errors              = 0;
    int unsigned crc_errors                = 0;

    // Coverage
    int unsigned good_packets              = 0;
    int unsigned crc_failed                = 0;
    int unsigned data_failed               = 0;
    int unsigned start_inside              = 0;
    int unsigned rejected_inside           = 0;
    int unsigned rejected_outside          = 0;
    int unsigned rejected_same_word        = 0;
    int unsigned rejected_at_seven         = 0;
    int unsigned end_outside               = 0;
    int unsigned data_outside              = 0;
    int unsigned stray_before              = 0;
    int unsigned stray_behind              = 0;
    int unsigned rest_dropped              = 0;
    int unsigned losses                    = 0;
    int unsigned losses_outside            = 0;
    int unsigned oversize                  = 0;
    int unsigned oversize_good_crc         = 0;
    int unsigned oversize_start_inside     = 0;
    int unsigned longest_oversize          = 0;
    int unsigned clear_aborts              = 0;
    int unsigned break_aborts              = 0;
    int unsigned two_ends                  = 0;
    int unsigned longest_good              = 0;
    int unsigned end_at_first_col          = 0;
    int unsigned resets                    = 0;

    bit          in_packet                 = 0;
    bit          dropping                  = 0;
    bit          fail_frame                = 0;
    bit          over                      = 0;
    bit          fail_data                 = 0;
    longint      last_accept               = -1000;
    longint      words                     = 0;
    col_t        packet_cols          [$];
    packet_t     current;

    function void close(longint stop, bit by_end, bit good);
      current.stop          = stop;
      current.closed_by_end = by_end;
      current.good          = good;
      current.cols          = packet_cols.size();
      packets.push_back(current);
      in_packet = 0;
      packet_cols.delete();
    endfunction

    // A break or CLEAR ends an open packet and drops the rest of it up to its
    // T. A run that is dropped already stays dropped.
    function void restart(ref out_beat_t beat, input bit by_break);
      if (in_packet) begin
        beat.abort = 1'b1;
        if (by_break) break_aborts++;
        else clear_aborts++;
        close(words * WORD_COLS, 0, 0);
        dropping = 1;
      end
      last_accept = -1000;
    endfunction

    // A D or T column outside a packet and outside a dropped run is a framing
    // error, which drops the run up to its T. It lies behind the packet that
    // started in the word when there is one.
    function void stray(int unsigned c, ref out_beat_t beat);
      frame_errors++;
      if (beat.sop && c > beat.sop_col) begin
        beat.stray[1] = 1'b1;
        stray_behind++;
      end else begin
        beat.stray[0] = 1'b1;
        stray_before++;
      end
    endfunction

    function void open(longint pos);
      current       = '0;
      current.start = pos;
      in_packet     = 1;
      dropping      = 0;
      fail_frame    = 0;
      over          = 0;
      fail_data     = 0;
      last_accept   = pos;
    endfunction

    function void column(int unsigned c, col_t col, ref out_beat_t beat, ref int unsigned ends,
                         ref int unsigned starts);
      longint pos = words * WORD_COLS + c;
      bit     accept = col.kind == COL_S && pos - last_accept >= START_SPACING;

      if (col.kind == COL_S) starts++;

      // The 1,033rd column fails the packet, which runs on to its T
      if (in_packet && packet_cols.size() == MAX_PACKET_COLS && !accept) begin
        beat.over     = 1'b1;
        beat.over_col = COL_IDX_BITS'(c);
        frame_errors++;
        oversize++;
        fail_frame = 1;
        over       = 1;
      end

      case (col.kind)
        COL_S: begin
          if (accept) begin
            if (in_packet) begin
              beat.abort = 1'b1;
              if (over) oversize_start_inside++;
              else frame_errors++;
              start_inside++;
              close(pos, 0, 0);
            end
            open(pos);
            packet_cols.push_back(col);
            beat.sop     = 1'b1;
            beat.sop_col = COL_IDX_BITS'(c);
            beat.pkt[c]  = 1'b1;
            beat.body[c] = 1'b1;
          end else begin
            frame_errors++;
            if (starts > 1) rejected_same_word++;
            if (pos - last_accept == START_SPACING - 1) rejected_at_seven++;
            if (in_packet) begin
              rejected_inside++;
              fail_frame = 1;
              packet_cols.push_back(col);
              beat.pkt[c]  = 1'b1;
              beat.body[c] = 1'b1;
            end else begin
              // A framing error outside a packet, counted above
              rejected_outside++;
              dropping = 1;
              if (beat.sop && c > beat.sop_col) beat.stray[1] = 1'b1;
              else beat.stray[0] = 1'b1;
            end
          end
        end
        COL_T: begin
          if (in_packet) begin
            bit crc_ok;
            bit good;
            crc_ok = packet_cols.size() >= 2 && packet_crc(packet_cols, packet_cols.size() - 1) ==
                packet_cols[packet_cols.size()-1].data;
            good = crc_ok && !fail_frame && !fail_data;
            if (over) begin
              if (crc_ok) oversize_good_crc++;
              if (packet_cols.size() + 1 > longest_oversize)
                longest_oversize = packet_cols.size() + 1;
            end
            beat.pkt[c] = 1'b1;
            // The CRC column is not body, except in column 7 of the word before
            if (c > 0) beat.body[c-1] = 1'b0;
            else end_at_first_col++;
            beat.eop[ends]      = 1'b1;
            beat.eop_col[ends]  = COL_IDX_BITS'(c);
            beat.eop_good[ends] = good;
            ends++;
            packet_cols.push_back(col);
            if (good) begin
              good_packets++;
              if (packet_cols.size() > longest_good) longest_good = packet_cols.size();
            end else if (!fail_frame) begin
              crc_errors++;
              if (fail_data) data_failed++;
              else crc_failed++;
            end
            close(pos, 1, good);
          end else if (dropping) begin
            dropping = 0;
          end else begin
            end_outside++;
            stray(c, beat);
          end
        end
        default: begin
          if (in_packet) begin
            packet_cols.push_back(col);
            beat.pkt[c]  = 1'b1;
            beat.body[c] = 1'b1;
            if (col.kind != COL_D) fail_data = 1;
          end else if (col.kind == COL_D && dropping) begin
            rest_dropped++;
          end else if (col.kind == COL_D) begin
            data_outside++;
            dropping = 1;
            stray(c, beat);
          end
        end
      endcase
    endfunction

    function void step(in_beat_t in, int unsigned index);
      out_beat_t   beat = '0;
      int unsigned ends = 0;
      int unsigned starts = 0;
      if (in.rst) begin
        in_packet   = 0;
        dropping    = 0;
        last_accept = -1000;
        packet_cols.delete();
        resets++;
        return;
      end
      beat.valid = in.valid;
      beat.evt   = in.evt;
      beat.loss  = in.loss;
      if (in.loss) begin
        losses++;
        if (!in_packet) losses_outside++;
      end
      if (in.brk) restart(beat, 1);
      if (in.evt == LINK_CLEAR) restart(beat, 0);
      if (in.valid) begin
        beat.word = in.word;
        for (int unsigned c = 0; c < WORD_COLS; c++) column(c, in.word[c], beat, ends, starts);
        words++;
      end
      if (ends == 2) two_ends++;
      if (beat.valid || beat.evt != LINK_NONE || beat.abort || beat.loss) begin
        beats.push_back(beat);
        beat_of.push_back(index);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Packets seen at the framer output
  // ---------------------------------------------------------------------------
  class packet_monitor;
    packet_t packets [$];
    bit      open         = 0;
    packet_t current;
    longint  words        = 0;

    function void step(out_beat_t beat);
      int unsigned old_cols = 0;
      int unsigned new_cols = 0;
      int unsigned old_last = WORD_COLS;
      if (beat.valid) begin
        for (int unsigned c = 0; c < WORD_COLS; c++) begin
          if (beat.pkt[c]) begin
            if (beat.sop && c >= beat.sop_col) new_cols++;
            else old_cols++;
          end
        end
      end
      if (open) current.cols += old_cols;
      if (beat.eop[0] && !(beat.sop && beat.eop_col[0] >= beat.sop_col)) begin
        old_last = beat.eop_col[0];
        current.stop = words * WORD_COLS + old_last;
        current.closed_by_end = 1'b1;
        current.good = beat.eop_good[0];
        packets.push_back(current);
        open = 0;
      end
      if (beat.abort) begin
        current.stop = words * WORD_COLS + old_cols;
        current.closed_by_end = 1'b0;
        current.good = 1'b0;
        packets.push_back(current);
        open = 0;
      end
      if (beat.sop) begin
        current = '0;
        current.start = words * WORD_COLS + beat.sop_col;
        current.cols = new_cols;
        open = 1;
        for (int unsigned e = 0; e < 2; e++) begin
          if (beat.eop[e] && beat.eop_col[e] >= beat.sop_col) begin
            current.stop = words * WORD_COLS + beat.eop_col[e];
            current.closed_by_end = 1'b1;
            current.good = beat.eop_good[e];
            packets.push_back(current);
            open = 0;
          end
        end
      end
      if (beat.valid) words++;
    endfunction
  endclass

endpackage
