// =============================================================================
// ppr_tb_scoreboard.svh : expected shift, capture and update activity
// =============================================================================

typedef enum bit [1:0] {
  OP_SHIFT,
  OP_CAPTURE
} scan_op_e;

typedef struct packed {
  scan_op_e    kind;
  bit          value;
  int unsigned seq;
  int unsigned index;
} scan_op_t;

class ppr_update_exp;
  int unsigned seq;
  int unsigned group;
  int unsigned divider = 2;
  int unsigned chans   [$];
  ppr_chain    contents[$];
endclass

class ppr_scan_sb;
  int              device;
  scan_op_t        ops                 [ NUM_CHANS][$];
  ppr_update_exp   updates             [NUM_GROUPS][$];
  longint unsigned pending;
  bit              enabled                              = 1'b1;
  bit              log_shifts;
  bit              shift_log           [ NUM_CHANS][$];

  // Scan clock divider of the SCAN whose update each tile saw last
  int unsigned     update_divider      [NUM_GROUPS]     = '{default: 2};

  // Property counters
  longint unsigned shifts_checked;
  longint unsigned captures_checked;
  longint unsigned updates_checked;
  longint unsigned shift_events;
  longint unsigned unexpected_shifts;
  longint unsigned unexpected_captures;
  longint unsigned unexpected_updates;

  function new(int device);
    this.device = device;
  endfunction

  function void expect_op(int unsigned chan, scan_op_e kind, bit value, int unsigned seq,
                          int unsigned index);
    scan_op_t op;
    op.kind  = kind;
    op.value = value;
    op.seq   = seq;
    op.index = index;
    ops[chan].push_back(op);
    pending++;
  endfunction

  function void expect_update(ppr_update_exp exp);
    updates[exp.group].push_back(exp);
    pending++;
  endfunction

  function bit quiet();
    return pending == 0;
  endfunction

  function void flush();
    foreach (ops[c]) ops[c].delete();
    foreach (updates[g]) updates[g].delete();
    pending = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Events from the chains
  // ---------------------------------------------------------------------------
  function void on_shift(int unsigned chan, bit value);
    scan_op_t op;
    shift_events++;
    if (log_shifts) shift_log[chan].push_back(value);
    if (!enabled) return;
    shifts_checked++;
    ppr_log::checks++;
    if (ops[chan].size() == 0 || ops[chan][0].kind != OP_SHIFT) begin
      unexpected_shifts++;
      ppr_log::error($sformatf(
                     "D%0d channel %0d: shift with no shift expected%s",
                     device,
                     chan,
                     ops[chan].size() > 0 ? " (capture expected)" : ""
                     ));
      return;
    end
    op = ops[chan].pop_front();
    pending--;
    if (op.value != value)
      ppr_log::error($sformatf(
                     "D%0d channel %0d: SCAN %0d shift %0d got %0b, expected %0b",
                     device,
                     chan,
                     op.seq,
                     op.index,
                     value,
                     op.value
                     ));
  endfunction

  function void on_capture(int unsigned chan);
    if (!enabled) return;
    captures_checked++;
    ppr_log::checks++;
    if (ops[chan].size() == 0 || ops[chan][0].kind != OP_CAPTURE) begin
      unexpected_captures++;
      ppr_log::error($sformatf("D%0d channel %0d: capture with no capture expected", device, chan));
      return;
    end
    void'(ops[chan].pop_front());
    pending--;
  endfunction

  function void on_update(int unsigned group, ppr_chain_bank bank);
    ppr_update_exp exp;
    if (!enabled) return;
    updates_checked++;
    ppr_log::checks++;
    if (updates[group].size() == 0) begin
      unexpected_updates++;
      ppr_log::error($sformatf("D%0d tile %0d: update with no update expected", device, group + 1));
      return;
    end
    exp = updates[group].pop_front();
    pending--;
    update_divider[group] = exp.divider;
    foreach (exp.chans[i]) begin
      int unsigned chan = exp.chans[i];
      if (ops[chan].size() > 0 && ops[chan][0].seq <= exp.seq)
        ppr_log::error($sformatf(
                       "D%0d tile %0d: update of SCAN %0d before channel %0d finished",
                       device,
                       group + 1,
                       exp.seq,
                       chan
                       ));
      ppr_log::check(bank.shadow[chan].same(exp.contents[i]), $sformatf(
                     "D%0d channel %0d: update of SCAN %0d latched %s, expected %s",
                     device,
                     chan,
                     exp.seq,
                     bank.shadow[chan].sprint(),
                     exp.contents[i].sprint()
                     ));
    end
  endfunction

  function void final_check();
    int unsigned reported;
    foreach (ops[c]) begin
      if (ops[c].size() > 0 && reported < 8) begin
        ppr_log::error($sformatf(
                       "D%0d channel %0d: %0d shift or capture events missing, first of SCAN %0d",
                       device,
                       c,
                       ops[c].size(),
                       ops[c][0].seq
                       ));
        reported++;
      end
    end
    foreach (updates[g]) begin
      if (updates[g].size() > 0)
        ppr_log::error($sformatf(
                       "D%0d tile %0d: %0d updates missing", device, g + 1, updates[g].size()));
    end
  endfunction
endclass
