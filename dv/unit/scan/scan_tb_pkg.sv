// =============================================================================
// scan_tb_pkg.sv : scan chains, SCAN layout and SCANR payload model
// =============================================================================
package scan_tb_pkg;
  import ppr_pkg::*;

  typedef logic [NUM_GROUPS-1:0][GROUP_CHANS-1:0] entries_t;

  // Chain events, one per chan_clk edge or update pulse
  localparam int EVENT_ZERO = 0;
  localparam int EVENT_ONE = 1;
  localparam int EVENT_CAPTURE = 2;
  localparam int EVENT_UPDATE = 3;

  // ---------------------------------------------------------------------------
  // Scan chain
  // ---------------------------------------------------------------------------
  // bits[0] is the flop at scan-out, the last entry the one behind scan-in.
  class scan_chain;
    bit bits[$];

    function new(int unsigned length);
      for (int unsigned index = 0; index < length; index++) bits.push_back(1'($urandom));
    endfunction

    function bit head();
      return bits[0];
    endfunction

    function bit shift(bit data_in);
      bit data_out;
      data_out = bits.pop_front();
      bits.push_back(data_in);
      return data_out;
    endfunction

    function void invert();
      foreach (bits[index]) bits[index] = !bits[index];
    endfunction

    function scan_chain clone();
      scan_chain copy;
      copy = new(0);
      copy.bits = bits;
      return copy;
    endfunction

    function bit same(scan_chain other);
      if (other.bits.size() != bits.size()) return 1'b0;
      foreach (bits[index]) if (bits[index] != other.bits[index]) return 1'b0;
      return 1'b1;
    endfunction

    function string image();
      string text;
      text = "";
      foreach (bits[index]) text = {(bits[index] ? "1" : "0"), text};
      return text;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SCAN transaction
  // ---------------------------------------------------------------------------
  class scan_txn;
    int unsigned                  index;
    scan_desc_t                   desc;
    int unsigned                  interleave;
    int unsigned                  round_bits;
    int unsigned                  rounds;
    int unsigned                  start_col;
    logic        [  COL_BITS-1:0] cols        [$];
    logic        [  COL_BITS-1:0] resp_cols   [$];

    // Slot order: channel numbers, or for broadcast the channels of the
    // reference tile. Every selected channel in chans, with its slot.
    int unsigned                  slots       [$];
    int unsigned                  chans       [$];
    int unsigned                  chan_slot   [$];
    logic        [NUM_GROUPS-1:0] tiles;
    int                           reference;

    // Broadcast compare: the mode the SCAN runs in, and for expected and
    // mask the shifts whose expected bit is inverted or whose mask bit is 0,
    // keyed by shift * GROUP_CHANS + slot, besides a random share of each
    int unsigned                  compare;
    bit                           split;
    bit                           flip[int];
    bit                           unmask[int];
    int unsigned                  flip_pct;
    int unsigned                  unmask_pct;

    // Selection -------------------------------------------------------------
    function void select(entries_t entry, logic [GROUP_CHANS-1:0] bcast,
                         logic [NUM_GROUPS-1:0] group_set, logic [7:0] id);
      slots.delete();
      chans.delete();
      chan_slot.delete();
      tiles     = '0;
      reference = -1;
      if (id == SCAN_ID_BCAST) begin
        for (int group = NUM_GROUPS - 1; group >= 0; group--)
        if (group_set[group]) reference = group;
        for (int chan = 0; chan < GROUP_CHANS; chan++) begin
          if (bcast[chan]) slots.push_back(reference * GROUP_CHANS + chan);
        end
        for (int group = 0; group < NUM_GROUPS; group++) begin
          if (!group_set[group] || bcast == '0) continue;
          tiles[group] = 1'b1;
          foreach (slots[slot]) begin
            chans.push_back(group * GROUP_CHANS + slots[slot] % GROUP_CHANS);
            chan_slot.push_back(slot);
          end
        end
      end else begin
        for (int group = 0; group < NUM_GROUPS; group++) begin
          if (id != SCAN_ID_ALL && id != 8'(group + 1)) continue;
          for (int chan = 0; chan < GROUP_CHANS; chan++) begin
            if (entry[group][chan]) begin
              chan_slot.push_back(slots.size());
              slots.push_back(group * GROUP_CHANS + chan);
              chans.push_back(group * GROUP_CHANS + chan);
              tiles[group] = 1'b1;
            end
          end
        end
      end
    endfunction

    // Layout ------------------------------------------------------------------
    // Padding is zero when asked, random otherwise, since the device ignores it.
    // In expected-and-mask compare a round carries three sub-rounds of R
    // bits, and the SCANR keeps the size of the stimulus alone.
    function void build(logic [7:0] id, logic [3:0] icsu, int unsigned shifts, int unsigned ilv,
                        int unsigned round_reg, int unsigned first_col, bit zero_pad,
                        int unsigned mode = 0);
      int unsigned used_bits;
      int unsigned frames;
      int unsigned subs;
      if (!icsu[ICSU_S]) shifts = 0;
      compare    = id == SCAN_ID_BCAST && (mode == 1 || mode == 2) ? mode : 0;
      split      = compare == 2;
      subs       = split ? 3 : 1;
      interleave = 1 << ilv;
      round_bits = round_reg != 0 ? round_reg : slots.size() * interleave;
      rounds     = (shifts + interleave - 1) / interleave;
      used_bits  = rounds * round_bits * subs;
      frames     = (used_bits + COL_BITS - 1) / COL_BITS;
      start_col  = first_col;
      cols.delete();
      for (int unsigned col = 0; col < frames; col++) cols.push_back($urandom());
      if (zero_pad) begin
        for (int unsigned round = 0; round < rounds * subs; round++) begin
          for (int unsigned bit_index = 0; bit_index < round_bits; bit_index++) begin
            int unsigned slot;
            int unsigned shift;
            slot  = bit_index / interleave;
            shift = (round / subs) * interleave + bit_index % interleave;
            if (slot >= slots.size() || shift >= shifts)
              set_payload_bit(round * round_bits + bit_index, 1'b0);
          end
        end
        for (int unsigned bit_index = used_bits; bit_index < frames * COL_BITS; bit_index++) begin
          set_payload_bit(bit_index, 1'b0);
        end
      end
      desc.id     = id;
      desc.icsu   = icsu;
      desc.frames = FRAMES_BITS'(frames);
      desc.cycles = shifts;
      resp_cols.delete();
      frames = (rounds * round_bits + COL_BITS - 1) / COL_BITS;
      for (int unsigned col = 0; col < frames; col++) resp_cols.push_back('0);
    endfunction

    // Payload bit of a slot and shift in sub-round sub (0 stimulus,
    // 1 expected, 2 mask)
    function int unsigned payload_index(int unsigned slot, int unsigned shift, int unsigned sub);
      int unsigned subs;
      subs = split ? 3 : 1;
      return ((shift / interleave) * subs + sub) * round_bits + slot * interleave + shift % interleave;
    endfunction

    function void set_payload_bit(int unsigned bit_index, bit value);
      cols[bit_index/COL_BITS][bit_index%COL_BITS] = value;
    endfunction

    // Payload bit, least significant bit of the first byte first
    function bit payload_bit(int unsigned bit_index);
      return cols[bit_index/COL_BITS][bit_index%COL_BITS];
    endfunction

    function int unsigned layout_index(int unsigned slot, int unsigned shift);
      return (shift / interleave) * round_bits + slot * interleave + shift % interleave;
    endfunction

    function bit shift_bit(int unsigned slot, int unsigned shift);
      return payload_bit(payload_index(slot, shift, 0));
    endfunction

    function void set_response_bit(int unsigned slot, int unsigned shift, bit value);
      int unsigned bit_index;
      bit_index = layout_index(slot, shift);
      resp_cols[bit_index/COL_BITS][bit_index%COL_BITS] = value;
    endfunction

    function bit response_bit(int unsigned bit_index);
      return resp_cols[bit_index/COL_BITS][bit_index%COL_BITS];
    endfunction

    // Beats ---------------------------------------------------------------------
    // The executor starts the payload in the column after CYCLES.
    function colword_t payload_beat(int unsigned beat_index, output bit done);
      colword_t    word;
      int unsigned col_base;
      int unsigned first_col;
      word      = '0;
      first_col = beat_index == 0 ? start_col : 0;
      col_base  = beat_index == 0 ? 0 : (WORD_COLS - start_col) + (beat_index - 1) * WORD_COLS;
      done      = 1'b0;
      for (int unsigned col = first_col; col < WORD_COLS; col++) begin
        int unsigned payload_col;
        payload_col = col_base + col - first_col;
        if (payload_col < cols.size()) begin
          word.col_valid[col]               = 1'b1;
          word.data[col*COL_BITS+:COL_BITS] = cols[payload_col];
          if (payload_col == cols.size() - 1) done = 1'b1;
        end
      end
      word.first = beat_index == 0;
      word.last  = done;
      return word;
    endfunction

    function int unsigned response_beats();
      return (resp_cols.size() + WORD_COLS - 1) / WORD_COLS;
    endfunction

    // The response buffer returns the payload from column 0.
    function colword_t response_beat(int unsigned beat_index);
      colword_t word;
      word       = '0;
      word.first = beat_index == 0;
      word.last  = beat_index == response_beats() - 1;
      for (int unsigned col = 0; col < WORD_COLS; col++) begin
        if (beat_index * WORD_COLS + col < resp_cols.size()) begin
          word.col_valid[col]               = 1'b1;
          word.data[col*COL_BITS+:COL_BITS] = resp_cols[beat_index*WORD_COLS+col];
        end
      end
      return word;
    endfunction

    function string describe();
      return $sformatf(
          "SCAN %0d (id %02h icsu %04b, compare %0d, N %0d, I %0d, R %0d, cycles %0d, frames %0d)",
          index,
          desc.id,
          desc.icsu,
          compare,
          slots.size(),
          interleave,
          round_bits,
          desc.cycles,
          desc.frames
      );
    endfunction
  endclass

endpackage
