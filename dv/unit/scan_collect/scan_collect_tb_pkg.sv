// =============================================================================
// scan_collect_tb_pkg.sv : SCAN jobs, chain patterns and payload model
// =============================================================================
package scan_collect_tb_pkg;
  import ppr_pkg::*;

  // ---------------------------------------------------------------------------
  // Counters shared by every checker
  // ---------------------------------------------------------------------------
  class tb_stats;
    static int unsigned errors = 0;
    static longint unsigned checks = 0;

    static function void fail(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    static function void check(bit ok, string msg);
      checks++;
      if (!ok) fail(msg);
    endfunction
  endclass

  typedef enum {
    TARGET_GROUP,
    TARGET_ALL,
    TARGET_BCAST
  } target_e;

  // ---------------------------------------------------------------------------
  // One SCAN as the collector sees it
  // ---------------------------------------------------------------------------
  // The scan-out of the selected channels is a random pattern per channel
  // and shift. The expected payload is built from the layout rules alone:
  // bit t of slot j in round k is the j-th channel's sample at shift kI+t.
  class scan_item;
    string              name;
    target_e            target;
    scan_job_t          job;
    bit                 shifts;
    int unsigned        group;
    logic        [15:0] entry;
    logic        [31:0] tiles;
    int unsigned        chans      [ $];
    int unsigned        count;
    int unsigned        interleave;
    int unsigned        round_bits;
    int unsigned        cycles;
    int unsigned        rounds;
    int unsigned        frames;
    bit                 pattern    [];
    logic        [31:0] cols       [];

    // Payload bits stated by the draft examples: the slot and shift each one
    // comes from, a slot of -1 standing for padding
    int unsigned        spec_bit   [ $];
    int                 spec_slot  [ $];
    int unsigned        spec_shift [ $];

    // Sampling schedule, set by the test
    int unsigned        period           = 2;
    int unsigned        start_delay      = 0;
    int unsigned        pause            = 0;

    function new(string name);
      this.name = name;
      job = '0;
    endfunction

    // Selection ---------------------------------------------------------------
    function void select_group(int unsigned g, logic [15:0] e);
      target = TARGET_GROUP;
      group = g;
      job.desc.id = 8'(g);
      job.sel = '0;
      job.sel[(g-1)*GROUP_CHANS+:GROUP_CHANS] = e;
      chans.delete();
      for (int c = 0; c < GROUP_CHANS; c++) if (e[c]) chans.push_back((g - 1) * GROUP_CHANS + c);
    endfunction

    function void select_all(logic [NUM_CHANS-1:0] sel);
      target = TARGET_ALL;
      job.desc.id = SCAN_ID_ALL;
      job.sel = sel;
      chans.delete();
      for (int c = 0; c < NUM_CHANS; c++) if (sel[c]) chans.push_back(c);
    endfunction

    // The reference is the lowest tile of the GROUP register.
    function void select_bcast(logic [31:0] t, logic [15:0] e);
      int unsigned reference;
      target = TARGET_BCAST;
      tiles = t;
      entry = e;
      job.desc.id = SCAN_ID_BCAST;
      job.sel = '0;
      reference = NUM_GROUPS;
      for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
        if (t[g]) begin
          job.sel[g*GROUP_CHANS+:GROUP_CHANS] = e;
          reference = g;
        end
      end
      chans.delete();
      for (int c = 0; c < GROUP_CHANS; c++) if (e[c]) chans.push_back(reference * GROUP_CHANS + c);
    endfunction

    // Layout ------------------------------------------------------------------
    // A round size of 0 stands for N x I, as in the SCAN register.
    function void set_layout(int unsigned ilv, int unsigned round, int unsigned shift_count,
                             bit [2:0] cui = 3'b000);
      count                 = chans.size();
      interleave            = 1 << ilv;
      round_bits            = (round == 0) ? count * interleave : round;
      cycles                = shift_count;
      shifts                = 1'b1;
      rounds                = (cycles + interleave - 1) / interleave;
      frames                = (rounds * round_bits + 31) / 32;
      job.ilv               = 2'(ilv);
      job.round_bits        = ROUND_BITS_W'(round_bits);
      job.desc.icsu         = {1'b0, cui[1], 1'b1, cui[0]};
      job.desc.icsu[ICSU_I] = cui[2];
      job.desc.frames       = FRAMES_BITS'(frames);
      job.desc.cycles       = 32'(cycles);
    endfunction

    // A SCAN with C or U only shifts nothing and returns no payload.
    function void set_no_shift(bit [1:0] cu);
      shifts = 1'b0;
      count = chans.size();
      cycles = 0;
      rounds = 0;
      frames = 0;
      job.desc.icsu = {1'b0, cu[1], 1'b0, cu[0]};
      job.desc.frames = '0;
      job.desc.cycles = '0;
    endfunction

    function void fill_random();
      pattern = new[cycles * count];
      foreach (pattern[i]) pattern[i] = 1'($urandom);
    endfunction

    // The scan-out vector at one shift. Channels outside the reference get
    // fresh random values, which the collector must ignore.
    function logic [NUM_CHANS-1:0] scan_out(int unsigned shift);
      logic [NUM_CHANS-1:0] v;
      for (int w = 0; w < NUM_CHANS / 32; w++) v[32*w+:32] = $urandom;
      foreach (chans[j]) v[chans[j]] = pattern[shift*count+j];
      return v;
    endfunction

    // Model -------------------------------------------------------------------
    function void build_expected();
      int unsigned total;
      bit          bits  [];
      total = rounds * round_bits;
      bits  = new[total];
      foreach (bits[i]) bits[i] = 1'b0;
      for (int unsigned k = 0; k < rounds; k++) begin
        for (int unsigned j = 0; j < count; j++) begin
          for (int unsigned t = 0; t < interleave; t++) begin
            int unsigned shift;
            shift = k * interleave + t;
            if (shift < cycles) bits[k*round_bits+j*interleave+t] = pattern[shift*count+j];
          end
        end
      end
      cols = new[frames];
      foreach (cols[c]) begin
        cols[c] = '0;
        for (int b = 0; b < 32; b++) if (32 * c + b < total) cols[c][b] = bits[32*c+b];
      end
    endfunction

    function int unsigned beats();
      return (frames + WORD_COLS - 1) / WORD_COLS;
    endfunction

    // Expected beat, with columns past FRAMES left as zero
    function colword_t beat(int unsigned index);
      colword_t w;
      w = '0;
      w.first = index == 0;
      w.last = index == beats() - 1;
      for (int c = 0; c < WORD_COLS; c++) begin
        if (index * WORD_COLS + c < frames) begin
          w.col_valid[c]   = 1'b1;
          w.data[32*c+:32] = cols[index*WORD_COLS+c];
        end
      end
      return w;
    endfunction

    function string describe();
      return $sformatf(
          "%s (id %0d, N %0d, I %0d, R %0d, cycles %0d, frames %0d)",
          name,
          job.desc.id,
          count,
          interleave,
          round_bits,
          cycles,
          frames
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Random SCANs
  // ---------------------------------------------------------------------------
  class scan_source;
    int unsigned made             = 0;
    bit          allow_bcast      = 1'b1;
    int unsigned no_shift_percent = 5;
    int unsigned cycle_cap        = 4096;
    int unsigned padded_percent   = 40;
    int unsigned chunk_budget     = 0;
    bit          tiny             = 1'b0;

    static function logic [15:0] random_entry();
      logic [15:0] e;
      unique case ($urandom_range(
          4
      ))
        0: e = 16'(1) << $urandom_range(15);
        1: e = 16'hFFFF;
        default: e = 16'($urandom);
      endcase
      if (e == '0) e = 16'h0001;
      return e;
    endfunction

    function scan_item next();
      scan_item s;
      int unsigned kind;
      int unsigned ilv;
      int unsigned max_rounds;
      int unsigned max_cycles;
      int unsigned round;
      s = new($sformatf("random scan %0d", made++));

      kind = $urandom_range(99);
      if (kind < 40) begin
        s.select_group($urandom_range(NUM_GROUPS, 1), random_entry());
      end else if (kind < 75 || !allow_bcast) begin
        logic [NUM_CHANS-1:0] sel;
        unique case ($urandom_range(
            5
        ))
          0: sel = '1;
          1: begin
            sel = '0;
            sel[$urandom_range(NUM_CHANS-1)] = 1'b1;
          end
          default: begin
            sel = '0;
            for (int g = 0; g < NUM_GROUPS; g++)
            if ($urandom_range(2) != 0) sel[g*GROUP_CHANS+:GROUP_CHANS] = random_entry();
          end
        endcase
        if (sel == '0) sel[0] = 1'b1;
        s.select_all(sel);
      end else begin
        logic [31:0] t;
        t = (32'($urandom) & 32'($urandom)) | (32'(1) << $urandom_range(31));
        s.select_bcast(t, random_entry());
      end

      if ($urandom_range(99) < no_shift_percent) begin
        s.set_no_shift(2'($urandom_range(3)));
        return s;
      end

      ilv   = $urandom_range(3);
      round = 0;
      if ($urandom_range(99) < padded_percent) begin
        round = $urandom_range(MAX_ROUND_BITS, s.chans.size() << ilv);
        if ($urandom_range(1) == 0)
          round = $urandom_range((s.chans.size() << ilv) + 40, s.chans.size() << ilv);
        if (round > MAX_ROUND_BITS) round = MAX_ROUND_BITS;
      end
      max_rounds = (MAX_PAYLOAD_FRAMES * 32) / ((round == 0) ? (s.chans.size() << ilv) : round);
      if (chunk_budget != 0) begin
        int unsigned chunks;
        chunks = (((round == 0) ? (s.chans.size() << ilv) : round) + 255) / 256;
        if (max_rounds > chunk_budget / chunks) max_rounds = chunk_budget / chunks;
        if (max_rounds == 0) max_rounds = 1;
      end
      max_cycles = max_rounds << ilv;
      if (max_cycles > cycle_cap) max_cycles = cycle_cap;
      if (tiny && max_cycles > 4) max_cycles = 4;
      unique case ($urandom_range(
          3
      ))
        0: max_cycles = (max_cycles < 9) ? max_cycles : 9;
        1: max_cycles = (max_cycles < 70) ? max_cycles : 70;
        default: ;
      endcase
      s.set_layout(ilv, round, $urandom_range(max_cycles, 1), 3'($urandom));
      s.fill_random();
      s.build_expected();
      return s;
    endfunction
  endclass

endpackage
