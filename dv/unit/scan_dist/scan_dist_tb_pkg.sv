// =============================================================================
// scan_dist_tb_pkg.sv : SCAN transactions and layout model
// =============================================================================
package scan_dist_tb_pkg;
  import ppr_pkg::*;

  // Chain events, one per chan_clk edge or update pulse
  localparam byte TOKEN_ZERO = 0;
  localparam byte TOKEN_ONE = 1;
  localparam byte TOKEN_CAPTURE = 2;
  localparam byte TOKEN_UPDATE = 3;

  localparam int unsigned MAX_SHIFTS = MAX_PAYLOAD_FRAMES * COL_BITS;

  typedef logic [NUM_GROUPS-1:0][GROUP_CHANS-1:0] entries_t;

  // ---------------------------------------------------------------------------
  // Layout model
  // ---------------------------------------------------------------------------
  // Selected channels of a SCAN ID in slot order. For the broadcast ID a slot
  // stands for one channel of every tile in the GROUP register.
  function automatic void slot_channels(input entries_t entry, input logic [GROUP_CHANS-1:0] bcast,
                                        input logic [7:0] id, output int slots[$]);
    slots.delete();
    if (id == SCAN_ID_BCAST) begin
      for (int chan = 0; chan < GROUP_CHANS; chan++) begin
        if (bcast[chan]) slots.push_back(chan);
      end
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (id == SCAN_ID_ALL || id == 8'(group + 1)) begin
          for (int chan = 0; chan < GROUP_CHANS; chan++) begin
            if (entry[group][chan]) slots.push_back(group * GROUP_CHANS + chan);
          end
        end
      end
    end
  endfunction

  function automatic logic [NUM_CHANS-1:0] id_selection(
      input entries_t entry, input logic [GROUP_CHANS-1:0] bcast,
      input logic [NUM_GROUPS-1:0] group_set, input logic [7:0] id);
    logic [NUM_CHANS-1:0] sel;
    int slots[$];
    sel = '0;
    slot_channels(entry, bcast, id, slots);
    foreach (slots[j]) begin
      if (id == SCAN_ID_BCAST) begin
        for (int group = 0; group < NUM_GROUPS; group++) begin
          if (group_set[group]) sel[group*GROUP_CHANS+slots[j]] = 1'b1;
        end
      end else begin
        sel[slots[j]] = 1'b1;
      end
    end
    return sel;
  endfunction

  function automatic int slot_count(input entries_t entry, input logic [GROUP_CHANS-1:0] bcast,
                                    input logic [7:0] id);
    int slots[$];
    slot_channels(entry, bcast, id, slots);
    return slots.size();
  endfunction

  // ---------------------------------------------------------------------------
  // SCAN transaction
  // ---------------------------------------------------------------------------
  class scan_txn;
    scan_desc_t                  desc;
    int unsigned                 ilv_code;
    int unsigned                 round_bits;
    int unsigned                 rounds;
    int unsigned                 start_col;
    logic        [         31:0] cols       [$];
    logic        [NUM_CHANS-1:0] sel;
    int                          slots      [$];

    // Payload bit i, least significant bit of the first byte first
    function automatic logic payload_bit(int unsigned index);
      return cols[index/COL_BITS][index%COL_BITS];
    endfunction

    // Channel stream bit of slot j at shift k
    function automatic logic shift_bit(int unsigned slot, int unsigned shift);
      int unsigned interleave;
      interleave = 1 << ilv_code;
      return payload_bit(
          (shift / interleave) * round_bits + slot * interleave + shift % interleave
      );
    endfunction

    function automatic colword_t beat(int unsigned index, output logic done);
      colword_t    word;
      int unsigned col_base;
      int unsigned first_col;
      word      = '0;
      first_col = (index == 0) ? start_col : 0;
      col_base  = (index == 0) ? 0 : (WORD_COLS - start_col) + (index - 1) * WORD_COLS;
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
      word.first = index == 0;
      word.last  = done;
      return word;
    endfunction
  endclass

endpackage
