// =============================================================================
// ppr_tb_lane.svh : serial lane with skew, bit slip and bit errors
// =============================================================================

class ppr_lane;
  localparam int unsigned HISTORY = 256;

  string                  name;
  int unsigned            skew_blocks;
  int unsigned            offset_bits;
  real                    error_rate;
  bit                     garbage;
  int unsigned            errors_injected;
  longint unsigned        ticks;
  bit              [65:0] history         [HISTORY];
  int                     flips           [      $];

  // Retimer in front of the delay line
  bit                     retiming;
  int unsigned            retime_target;
  int unsigned            idles_repeated;
  int unsigned            idles_dropped;
  bit              [65:0] retime_q        [      $];
  ppr_scrambler           descrambler;
  ppr_scrambler           rescrambler;

  function new(string name);
    this.name   = name;
    descrambler = new();
    rescrambler = new();
    foreach (history[i]) history[i] = '0;
  endfunction

  function int unsigned line_delay_bits();
    return skew_blocks * BLOCK_BITS + offset_bits;
  endfunction

  function int unsigned delay_bits();
    return line_delay_bits() + retime_q.size() * BLOCK_BITS;
  endfunction

  // Ticks from a block entering until its last bit is sampled by the receiver
  function int unsigned latency_ticks();
    return ceil_div(delay_bits(), BLOCK_BITS) + 1;
  endfunction

  function void slip(int delta);
    int delay = int'(line_delay_bits()) + delta;
    if (delay < 0) delay = 0;
    if (delay >= (HISTORY - 2) * BLOCK_BITS) delay = (HISTORY - 2) * BLOCK_BITS;
    skew_blocks = delay / BLOCK_BITS;
    offset_bits = delay % BLOCK_BITS;
  endfunction

  // Run-time change of delay in whole blocks, as a retimer makes it. IDLE
  // blocks are repeated or dropped on the descrambled stream, which is then
  // scrambled again, so block lock holds and no block is damaged. Repeating
  // or dropping line blocks instead would upset the self-synchronous
  // descrambler for one block and could repeat or lose data.
  function void retime(int unsigned extra_blocks);
    if (!retiming) rescrambler.history = descrambler.history;
    retiming      = 1'b1;
    retime_target = extra_blocks;
  endfunction

  function bit [65:0] retime_tick(bit [65:0] line_in);
    bit [65:0] plain = descrambler.descramble(line_in);
    if (!retiming) return line_in;
    retime_q.push_back(plain);
    if (retime_q.size() - 1 < retime_target && block_decode(retime_q[0]).link == LINK_IDLE) begin
      idles_repeated++;
      return rescrambler.scramble(retime_q[0]);
    end
    if (retime_q.size() - 1 > retime_target && block_decode(retime_q[0]).link == LINK_IDLE) begin
      void'(retime_q.pop_front());
      idles_dropped++;
    end
    return rescrambler.scramble(retime_q.pop_front());
  endfunction

  function void flip_bit(int unsigned position);
    flips.push_back(position % BLOCK_BITS);
  endfunction

  function bit [65:0] tick(bit [65:0] word_in);
    bit [131:0] pair;
    bit [65:0] word_out;
    int unsigned delay = line_delay_bits();
    int unsigned blocks = delay / BLOCK_BITS;
    int unsigned offset = delay % BLOCK_BITS;
    bit [65:0] newer;
    bit [65:0] older;

    history[ticks%HISTORY] = retime_tick(word_in);
    newer = (ticks >= blocks) ? history[(ticks-blocks)%HISTORY] : '0;
    older = (ticks >= blocks + 1) ? history[(ticks-blocks-1)%HISTORY] : '0;
    if (offset == 0) begin
      word_out = newer;
    end else begin
      pair     = {newer, older} >> (BLOCK_BITS - offset);
      word_out = pair[65:0];
    end

    // Bit errors, or noise in place of the signal
    if (garbage) word_out = {$urandom(), $urandom(), 2'($urandom())};
    while (flips.size() > 0) begin
      word_out[flips.pop_front()] ^= 1'b1;
      errors_injected++;
    end
    if (error_rate > 0.0) begin
      real draw = real'($urandom()) / 4294967296.0;
      if (draw < error_rate * BLOCK_BITS) begin
        word_out[$urandom_range(BLOCK_BITS-1)] ^= 1'b1;
        errors_injected++;
      end
    end

    ticks++;
    return word_out;
  endfunction
endclass
