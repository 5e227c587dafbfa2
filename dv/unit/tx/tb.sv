// =============================================================================
// tb.sv : forwarder and TX builder against the lane receiver model
// =============================================================================
`timescale 1ns / 1ps

module tb;
  import ppr_pkg::*;
  import fwd_stream_pkg::*;
  import tx_tb_pkg::*;

  // Forwarder one cycle, TX slot one cycle, encode register one cycle
  localparam int unsigned LATENCY = 4;
  // The build without forwarding runs the same checks where they apply
  localparam ppr_cfg_t CFG = CFG_BUILD;
  localparam bit LEAN = !CFG.has_forward;
  localparam int unsigned FIFO_WORDS = CFG.fwd_fifo_words;
  localparam int unsigned IDLE_LIMIT = 4096;
  localparam int unsigned ATE_IDLE_LIMIT = 512;
  localparam int unsigned RESEND_SLACK = 1500;
  localparam int unsigned FLOW_SETTLE = 3000;
  localparam int unsigned ATE_REACTION = 40;
  localparam int unsigned FLOW_IN_RESPONSE = 12;
  localparam longint MIN_CHECKS = 100000;

  // RX buffer of a selected device, from the flow control levels
  localparam int unsigned RX_WORDS = 1024;
  localparam int unsigned XOFF_FREE = 842;
  localparam int unsigned XON_FREE = 874;
  // Responses the executor may have issued and not yet sent
  localparam int unsigned RESP_SLOTS = 6;
  // An ATE that finds no forwarded packet to stop in stops after this
  localparam int unsigned ATE_GRACE = 200;
  localparam int unsigned HANG_LIMIT = 40000;
  // The merged state leaves at the first gap after RAW mode, which with
  // nothing else to send is the first word slot after the loop
  localparam int unsigned RAW_FLOW_LIMIT = 32;
  localparam longint MAX_CYCLES = 3_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  logic                                      clk = 1'b0;
  logic                                      rst_n = 1'b1;
  logic                                      rst_sampled = 1'b0;
  lanes_e                                    lanes = LANES_X4;
  fwd_word_t                                 fwd_in = '0;
  logic                                      fwd_valid;
  fwd_out_t                                  fwd;
  logic                                      fwd_ready;
  logic      [          8:0]                 fwd_fifo_free;
  logic                                      discard;
  logic                                      resp_valid = 1'b0;
  resp_col_t                                 resp = '0;
  logic                                      resp_ready;
  logic                                      pay_valid = 1'b0;
  colword_t                                  pay = '0;
  logic                                      pay_ready;
  logic      [          1:0]                 pay_complete = '0;
  logic                                      own_xoff = 1'b0;
  logic                                      selected = 1'b0;
  logic                                      desel_pending = 1'b0;
  logic                                      error_word = 1'b0;
  logic                                      align_lost = 1'b0;
  logic      [NUM_LANES-1:0][BLOCK_BITS-1:0] tx_data;
  logic                                      flow_xoff;
  logic      [NUM_LANES-1:0]                 loop_valid = '0;
  link_e     [NUM_LANES-1:0]                 loop_link = {NUM_LANES{LINK_NONE}};
  logic      [NUM_LANES-1:0][BLOCK_BITS-1:0] loop_plain = '0;
  logic                                      raw_active;

  always #1.28 clk = ~clk;
  initial #0.5 rst_n = 1'b0;

  ppr_forward #(
      .CFG(CFG)
  ) u_forward (
      .core_clk  (clk),
      .core_rst_n(rst_n),
      .fwd_in    (fwd_in),
      .out_valid (fwd_valid),
      .out       (fwd),
      .out_ready (fwd_ready),
      .fifo_free (fwd_fifo_free),
      .discard   (discard)
  );

  ppr_tx #(
      .CFG(CFG)
  ) dut (
      .core_clk     (clk),
      .core_rst_n   (rst_n),
      .lanes        (lanes),
      .fwd_valid    (fwd_valid),
      .fwd          (fwd),
      .fwd_ready    (fwd_ready),
      .fwd_fifo_free(fwd_fifo_free),
      .fwd_in_evt   (fwd_in.frm.evt),
      .resp_valid   (resp_valid),
      .resp         (resp),
      .resp_ready   (resp_ready),
      .pay_valid    (pay_valid),
      .pay          (pay),
      .pay_ready    (pay_ready),
      .pay_complete (pay_complete),
      .own_xoff     (own_xoff),
      .selected     (selected),
      .desel_pending(desel_pending),
      .error_word   (error_word),
      .align_lost   (align_lost),
      .rx_valid     (loop_valid),
      .rx_link      (loop_link),
      .rx_plain     (loop_plain),
      .tap_reset    (1'b0),
      .raw_active   (raw_active),
      .tx_data      (tx_data),
      .flow_xoff    (flow_xoff)
  );

  // ---------------------------------------------------------------------------
  // Models and state
  // ---------------------------------------------------------------------------
  fwd_source     fsrc;
  int unsigned   fwd_taken = 0;
  bit            head_absorbed = 0;
  resp_source    rsrc;
  lane_receiver  rx;
  fwd_token_t    fwd_exp                     [$];
  fwd_word_exp_t fwd_words                   [$];
  cols_t         acc;
  bit            acc_open = 0;

  longint        cycle = 0;
  bit            latency_mode = 0;
  bit            flow_value_check = 0;
  bit            flow_track_check = 0;
  bit            resp_taken = 0;
  longint        last_error_at = 0;
  longint        second_error_at = -1;
  int unsigned   error_pairs = 0;
  longint        last_align_at = 0;
  int unsigned   align_requests = 0;
  int unsigned   double_requests = 0;
  bit            paused = 0;
  bit            ate_xoff = 0;
  bit            ate_follows_flow = 0;
  int unsigned   latency_min = '1;
  int unsigned   latency_max = 0;
  longint        latency_words = 0;
  int unsigned   min_free = FIFO_WORDS;
  int unsigned   own_seen = 0;
  int unsigned   fwd_packets_seen = 0;
  int unsigned   fwd_cuts_seen = 0;
  int unsigned   clears_seen = 0;
  int unsigned   bonds_seen = 0;
  int unsigned   flows_seen = 0;
  int unsigned   flow_markers = 0;
  int unsigned   error_words_sent = 0;
  int unsigned   error_words_seen = 0;
  int unsigned   own_stable = 0;
  bit            last_flow = 0;
  bit            flow_known = 0;
  longint        flows_since                 [$];
  bit            flow_vals_since             [$];
  longint        items_at_flow = 0;
  int unsigned   resend_max = 0;
  longint        own_starts                  [$];
  longint        xoff_windows_start          [$];
  longint        xoff_windows_stop           [$];
  longint        xoff_open_at = -1;
  int unsigned   releases = 0;
  bit            release_seen = 0;
  bit            expect_own_next = 0;
  int unsigned   own_first_after_release = 0;
  int unsigned   desel_xoff_words = 0;
  longint        ate_flow_at                 [$];
  bit            ate_flow_val                [$];

  // RX buffer and executor model of a selected device
  bit            model_on = 0;
  int unsigned   own_xoff_recent = 0;
  int unsigned   resp_frames_max = 24;
  int unsigned   rx_cols = 0;
  int unsigned   rx_cols_max = 0;
  int unsigned   rec_cols = 0;
  bit            rec_open = 0;
  int unsigned   records                     [$];
  int unsigned   records_done = 0;
  bit            ate_stops_anywhere = 0;
  longint        ate_xoff_since = -1;
  longint        exp_open_at = -100;
  int unsigned   own_releases = 0;
  int unsigned   stops_in_open = 0;
  longint        flow_seen_at = -1;

  // Received state where it enters the forwarder, and directed streams
  bit            arrived_xoff = 0;
  int unsigned   arrival_starts = 0;
  bit            close_at_split = 0;
  int unsigned   split_closes = 0;
  bit            abort_next = 0;
  int unsigned   split_fronts = 0;
  int unsigned   tail_ends_taken = 0;
  int            directed_pkt = -1;
  int unsigned   directed_pos = 0;
  int            exp_start_col = -1;

  function automatic void check(bit ok, string what);
    tb_log::check(ok, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Expected forwarded stream
  // ---------------------------------------------------------------------------
  // Packet ended by an accepted S or a CLEAR set
  function automatic void expect_cut(longint in_cycle);
    fwd_token_t p;
    p.kind     = FWD_CUT;
    p.cols     = acc;
    p.in_cycle = in_cycle;
    fwd_exp.push_back(p);
    acc_open = 0;
  endfunction

  // Items are taken from the model once the forwarder has handed them on,
  // because a close can still go into the tail of a word it holds. The lean
  // forwarder hands on events only, and no close.
  //
  // A head item that has waited takes no close any more, so it is taken at
  // once. The first part of a split word leaves while the forwarder still
  // holds the item, and its columns can reach the link long before the rest.
  function automatic void absorb_items();
    while (fsrc.expected.size() != 0
           && (LEAN || fwd_taken != 0 || !head_absorbed && fsrc.expected[0].waited)) begin
      exp_item_t  it = fsrc.expected.pop_front();
      fwd_token_t t;
      if (!LEAN && fwd_taken != 0) fwd_taken--;
      else if (!LEAN) head_absorbed = 1;
      t.in_cycle = it.in_cycle;
      if (it.evt inside {LINK_XOFF, LINK_XON}) begin
        t.kind = FWD_FLOW;
        t.xoff = it.evt == LINK_XOFF;
        fwd_exp.push_back(t);
        flow_markers++;
      end else if (it.evt == LINK_CLEAR) begin
        // The CLEAR set ends an open packet downstream
        if (acc_open) expect_cut(it.in_cycle);
        t.kind = FWD_CLEAR;
        fwd_exp.push_back(t);
      end else if (it.evt == LINK_BOND) begin
        t.kind = FWD_BOND;
        fwd_exp.push_back(t);
      end
      if (it.valid && !LEAN) begin
        fwd_word_exp_t w;
        int            last_start = exp_start_col;
        w.word        = it.word;
        w.in_cycle    = it.in_cycle;
        exp_start_col = -1;
        fwd_words.push_back(w);
        for (int c = 0; c < WORD_COLS; c++) begin
          case (it.word[c].kind)
            COL_S: begin
              // An S less than eight columns after the last accepted one is
              // a column of the open packet. Every item word stands for one
              // input word, a close or fill word for a break.
              if (exp_start_col >= 0 || c < last_start) begin
                if (acc_open) acc.push_back(it.word[c]);
                continue;
              end
              exp_start_col = c;
              // A split word closes the packet that its S cuts with E and T
              if (acc_open && close_at_split) begin
                fwd_token_t p;
                acc.push_back(make_col(COL_E, COL_DATA_E));
                acc.push_back(make_col(COL_T, COL_DATA_T));
                p.kind         = FWD_PACKET;
                p.cols         = acc;
                p.in_cycle     = it.in_cycle;
                close_at_split = 0;
                split_closes++;
                fwd_exp.push_back(p);
              end else if (acc_open) begin
                expect_cut(it.in_cycle);
              end
              acc      = {it.word[c]};
              acc_open = 1;
            end
            COL_D, COL_E: if (acc_open) acc.push_back(it.word[c]);
            COL_T: begin
              if (acc_open) begin
                fwd_token_t p;
                acc.push_back(it.word[c]);
                p.kind     = FWD_PACKET;
                p.cols     = acc;
                p.in_cycle = it.in_cycle;
                fwd_exp.push_back(p);
                acc_open = 0;
              end
            end
            default:      ;
          endcase
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Token checks
  // ---------------------------------------------------------------------------
  // A received XOFF or XON must leave a flow word between the forwarded
  // tokens around it, carrying the merged state.
  function automatic void take_flow_markers();
    while (fwd_exp.size() != 0 && fwd_exp[0].kind == FWD_FLOW) begin
      fwd_token_t m = fwd_exp.pop_front();
      check(flows_since.size() != 0, "no flow word in the slot of a received XOFF or XON");
      if (flows_since.size() != 0) begin
        if (flow_value_check) begin
          bit merged = m.xoff || own_xoff || desel_pending;
          check(flow_vals_since[$] == merged, $sformatf(
                "flow word %b in the slot of a received %s, merged state %b",
                flow_vals_since[$],
                m.xoff ? "XOFF" : "XON",
                merged
                ));
        end
        // The window is kept inside the true one: the last flow word of the
        // XOFF's interval to the first of the XON's
        if (m.xoff && xoff_open_at < 0) begin
          xoff_open_at = flows_since[$];
        end else if (!m.xoff && xoff_open_at >= 0) begin
          xoff_windows_start.push_back(xoff_open_at);
          xoff_windows_stop.push_back(flows_since[0]);
          xoff_open_at = -1;
        end
      end
    end
  endfunction

  function automatic void forwarded_token(fwd_kind_e kind, token_t t);
    bit cols_match;
    take_flow_markers();
    flows_since.delete();
    flow_vals_since.delete();
    if (fwd_exp.size() == 0) begin
      check(0, $sformatf("unexpected forwarded %s: %s", kind.name(), cols_text(t.cols)));
      return;
    end
    cols_match = !(kind inside {FWD_PACKET, FWD_CUT}) || same_cols(fwd_exp[0].cols, t.cols);
    check(fwd_exp[0].kind == kind && cols_match, $sformatf(
          "forwarded token %s %s, expected %s %s",
          kind.name(),
          cols_text(
              t.cols
          ),
          fwd_exp[0].kind.name(),
          cols_text(
              fwd_exp[0].cols
          )
          ));
    void'(fwd_exp.pop_front());
  endfunction

  function automatic void take_token(token_t t);
    case (t.kind)
      TOK_PACKET: begin
        if (rsrc.expected.size() != 0 && same_cols(rsrc.expected[0].packet, t.cols)) begin
          own_resp r = rsrc.expected.pop_front();
          own_seen++;
          own_starts.push_back(t.start);
          check(t.start_col == 0 && t.tail_fill, $sformatf(
                "own response %0d starts in column %0d, fill after T %b",
                r.id,
                t.start_col,
                t.tail_fill
                ));
          check(r.complete_at >= 0 && r.complete_at + 2 < t.start, $sformatf(
                "own response %0d started at %0d, payload complete at %0d",
                r.id,
                t.start,
                r.complete_at
                ));
          if (expect_own_next) own_first_after_release++;
          expect_own_next = 0;
        end else begin
          // After a released packet ends, the response takes the first word
          // that starts with no packet open
          check(!(expect_own_next && t.at_boundary),
                "a forwarded packet went ahead of the pending response");
          forwarded_token(FWD_PACKET, t);
          fwd_packets_seen++;
          if (release_seen) begin
            release_seen    = 0;
            expect_own_next = rsrc.expected.size() != 0;
          end
        end
      end
      TOK_CUT: begin
        forwarded_token(FWD_CUT, t);
        fwd_cuts_seen++;
      end
      TOK_CLEAR: begin
        forwarded_token(FWD_CLEAR, t);
        clears_seen++;
      end
      TOK_BOND: begin
        forwarded_token(FWD_BOND, t);
        bonds_seen++;
      end
      TOK_FLOW: begin
        flows_seen++;
        flows_since.push_back(t.start);
        flow_vals_since.push_back(t.xoff);
        last_flow  = t.xoff;
        flow_known = 1;
        begin
          longint items = rx.column_words + rx.link_words;
          if (items - items_at_flow > resend_max) resend_max = items - items_at_flow;
          items_at_flow = items;
        end
        ate_flow_at.push_back(cycle);
        ate_flow_val.push_back(t.xoff);
        flow_seen_at = cycle;
        // The RX buffer's XOFF gives way only to let the ATE finish a
        // forwarded packet it stopped in. The state is taken over the
        // cycles the word took to reach the receiver.
        if (model_on && !t.xoff && own_xoff_recent == 'hFF) begin
          check(paused && fsrc.exp_open,
                "RX buffer XOFF released without a forwarded packet open and the ATE stopped");
          own_releases++;
        end
        if (desel_pending) begin
          if (t.xoff) begin
            desel_xoff_words++;
          end else if (!own_xoff) begin
            check(paused && fsrc.exp_open,
                  "XOFF hold released without a forwarded packet open and the stream stopped");
            releases++;
            release_seen = 1;
          end
        end
      end
      TOK_ERROR: error_words_seen++;
      default:   ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  // tx_data is quiet from the reset edge through the first edge after it
  always @(posedge clk) begin
    if (rst_n && fwd_valid && fwd_ready) begin
      if (head_absorbed) head_absorbed = 0;
      else fwd_taken++;
    end else if (rst_n && fwd_valid && !head_absorbed && fsrc.expected.size() != 0
                 && !fsrc.expected[0].close) begin
      fsrc.expected[0].waited = 1;
    end
    rx.cycle_in(tx_data, !(rst_n && rst_sampled));
    rst_sampled = rst_n;
    while (rx.tokens.size() != 0) take_token(rx.tokens.pop_front());

    // Every column word against the forwarded word expected next
    while (rx.words.size() != 0) begin
      automatic word_t  w = rx.words.pop_front();
      automatic longint at = rx.word_cycle.pop_front();
      if (latency_mode) begin
        if (fwd_words.size() == 0) begin
          check(0, $sformatf("column word without a forwarded word: %s", word_text(w)));
        end else begin
          automatic fwd_word_exp_t e = fwd_words.pop_front();
          automatic int unsigned   latency = int'(at - e.in_cycle);
          check(w == e.word, $sformatf(
                "forwarded word\n  got      %s\n  expected %s", word_text(w), word_text(e.word)));
          check(latency == LATENCY, $sformatf("forwarding latency %0d", latency));
          latency_words++;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
      end
    end

    resp_taken = resp_valid && resp_ready && rst_n;
    if (rst_n) begin
      if (resp_valid && resp_ready) rsrc.header_taken();
      if (pay_valid && pay_ready) rsrc.payload_taken();
      if (fwd_fifo_free < min_free) min_free = fwd_fifo_free;
      check(fwd_fifo_free != 0, "forward FIFO full");
      if (latency_mode) check(fwd_fifo_free == FIFO_WORDS, "forward backlog in pass-through");
      if (fsrc.exp_open) exp_open_at = cycle;
      own_xoff_recent = (own_xoff_recent << 1 | int'(own_xoff)) & 'hFF;
      check(!own_xoff || flow_xoff || model_on && cycle - exp_open_at < 16,
            "flow status off without own XOFF");

      // The merged state follows own_xoff once it has been stable
      own_stable++;
      if (flow_track_check && own_stable > FLOW_SETTLE && flow_known) begin
        check(last_flow == (own_xoff || desel_pending), $sformatf(
              "last flow word %b, merged state %b", last_flow, own_xoff));
      end
    end
  end

  // Own starts against the received state at the forwarder input, which every
  // XOFF or XON given to the forwarder sets in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      arrived_xoff = 0;
    end else begin
      if (dut.u_arb.frame_start) begin
        arrival_starts++;
        check(!arrived_xoff, "own response started after a received XOFF reached the forwarder");
      end
      if (dut.u_arb.front_take) split_fronts++;
      if (fwd_valid && fwd_ready && fwd.valid && fwd.word[WORD_COLS-1].kind == COL_T) begin
        tail_ends_taken++;
      end
      if (fwd_in.frm.evt == LINK_XOFF) arrived_xoff = 1;
      else if (fwd_in.frm.evt == LINK_XON) arrived_xoff = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // RX buffer model
  // ---------------------------------------------------------------------------
  // Columns of packets the device keeps fill the buffer, the executor frees a
  // record when it can issue its response, and the levels give own_xoff.
  function automatic void model_cycle();
    int unsigned free;
    if (fwd_in.frm.valid) begin
      for (int c = 0; c < WORD_COLS; c++) begin
        if (!fwd_in.frm.pkt[c] || fwd_in.fwd[c]) continue;
        case (fwd_in.frm.word[c].kind)
          COL_S: begin
            rec_open = 1;
            rec_cols = 1;
            rx_cols++;
          end
          COL_D: begin
            if (rec_open) begin
              rec_cols++;
              rx_cols++;
            end
          end
          COL_T: begin
            if (rec_open) records.push_back(rec_cols);
            rec_open = 0;
          end
          default: ;
        endcase
      end
    end
    if (rx_cols > rx_cols_max) rx_cols_max = rx_cols;
    check(rx_cols <= RX_WORDS * WORD_COLS, $sformatf(
          "RX buffer model overflow, %0d columns", rx_cols));

    if (records.size() != 0 && rsrc.queued.size() + rsrc.expected.size() < RESP_SLOTS) begin
      rx_cols -= records.pop_front();
      records_done++;
      rsrc.add(rsrc.make($urandom_range(resp_frames_max, 1), 1));
    end

    free = RX_WORDS - (rx_cols + WORD_COLS - 1) / WORD_COLS;
    if (free < XOFF_FREE) own_xoff = 1'b1;
    else if (free >= XON_FREE) own_xoff = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic drive_cycle();
    @(posedge clk);
    #0.1;
    cycle++;
    tb_log::cycle = cycle;

    // The ATE stops and restarts on the flow words it receives
    if (ate_follows_flow) begin
      while (ate_flow_at.size() != 0 && ate_flow_at[0] + ATE_REACTION <= cycle) begin
        void'(ate_flow_at.pop_front());
        ate_xoff = ate_flow_val.pop_front();
      end
      // This ATE breaks the TARGET rule and stops only inside a packet, or
      // after a grace time when none comes
      if (!ate_xoff) begin
        paused         = 0;
        ate_xoff_since = -1;
      end else begin
        if (ate_xoff_since < 0) ate_xoff_since = cycle;
        if (fsrc.exp_open || ate_stops_anywhere && cycle - ate_xoff_since >= ATE_GRACE) begin
          if (!paused && fsrc.exp_open) stops_in_open++;
          paused = 1;
        end
      end
    end else begin
      ate_flow_at.delete();
      ate_flow_val.delete();
    end

    absorb_items();
    if (paused && fsrc.busy == 0) begin
      fwd_in = '0;
      fsrc.cycle++;
    end else begin
      fwd_in = fsrc.next_cycle();
      if (abort_next && fwd_in.frm.valid) begin
        fwd_in.frm.abort = 1'b1;
        abort_next       = 0;
      end
    end
    absorb_items();
    if (model_on) model_cycle();

    rsrc.write_cycle();
    if (!resp_valid || resp_taken) rsrc.drive_header(resp_valid, resp);
    rsrc.drive_payload(pay_valid, pay);
    pay_complete = rsrc.completes();
    error_word   = 1'b0;
    align_lost   = 1'b0;
  endtask

  task automatic run(int unsigned cycles, int unsigned own_toggle_permille = 0,
                     int unsigned resp_permille = 0, int unsigned error_permille = 0);
    repeat (cycles) begin
      drive_cycle();
      if ($urandom_range(99_999) < own_toggle_permille) begin
        own_xoff   = !own_xoff;
        own_stable = 0;
      end
      if ($urandom_range(99_999) < resp_permille && rsrc.queued.size() < 4) begin
        rsrc.add(rsrc.make());
      end
      // One ERROR word per entry into error hold. Some entries come in pairs
      // a few cycles apart, as a CLEAR between two errors gives, and each of
      // them needs its own word.
      if (cycle == second_error_at) begin
        error_word = 1'b1;
        error_words_sent++;
        error_pairs++;
      end else if ($urandom_range(99_999) < error_permille && cycle > last_error_at + 2000) begin
        error_word    = 1'b1;
        last_error_at = cycle;
        error_words_sent++;
        if ($urandom_range(2) == 0) second_error_at = cycle + $urandom_range(12, 2);
      end
      // A loss of alignment asks for its own ERROR word, sometimes in the
      // same cycle as an entry into error hold
      if ($urandom_range(99_999) < error_permille && cycle > last_align_at + 3000) begin
        align_lost    = 1'b1;
        last_align_at = cycle;
        error_words_sent++;
        align_requests++;
        if (!error_word && $urandom_range(1)) begin
          error_word = 1'b1;
          error_words_sent++;
        end
        if (error_word) double_requests++;
      end
    end
  endtask

  // Stops all sources at a packet boundary and waits for the link to go quiet
  task automatic drain();
    int unsigned guard = 0;
    bit          events = fsrc.events_on;
    int unsigned gaps = fsrc.gap_permille;
    fsrc.events_on    = 0;
    fsrc.gap_permille = 0;
    paused            = 0;
    // Upstream ends in XON, or no response could start
    if (fsrc.flow_state) begin
      fsrc.inject.push_back(LINK_XON);
      fsrc.flow_state = 0;
    end
    while (!fsrc.at_boundary() || fsrc.inject.size() != 0) drive_cycle();
    fsrc.events_on    = events;
    fsrc.gap_permille = gaps;
    paused            = 1;
    while ((fwd_exp.size() != 0 || !rsrc.idle() || rsrc.expected.size() != 0) && guard < 20000) begin
      drive_cycle();
      guard++;
    end
    repeat (40) drive_cycle();
    take_flow_markers();
    check(fwd_exp.size() == 0, $sformatf("%0d forwarded tokens never arrived", fwd_exp.size()));
    check(rsrc.expected.size() == 0 && rsrc.queued.size() == 0, $sformatf(
          "%0d own responses never arrived", rsrc.expected.size() + rsrc.queued.size()));
    fwd_words.delete();
    fwd_exp.delete();
    paused = 0;
  endtask

  task automatic set_mode(lanes_e mode);
    drain();
    lanes = mode;
    rx.set_lanes(mode == LANES_X4 ? 4 : mode == LANES_X2 ? 2 : 1);
    fsrc.cycles_per_word = mode == LANES_X4 ? 1 : mode == LANES_X2 ? 2 : 4;
    paused = 1;
    repeat (20) drive_cycle();
    paused = 0;
  endtask

  // Reset in mid-traffic, then a forwarded packet and a response in the first cycle
  task automatic reset_in_traffic();
    @(posedge clk);
    #0.1;
    cycle++;
    tb_log::cycle = cycle;
    rst_n         = 1'b0;
    fwd_in        = '0;
    resp_valid    = 1'b0;
    pay_valid     = 1'b0;
    fsrc.reset();
    fwd_taken     = 0;
    head_absorbed = 0;
    rsrc.reset();
    fwd_exp.delete();
    fwd_words.delete();
    acc_open      = 0;
    exp_start_col = -1;
    flows_since.delete();
    flow_vals_since.delete();
    xoff_open_at = -1;
    repeat (4) begin
      @(posedge clk);
      #0.1;
      cycle++;
      tb_log::cycle = cycle;
      fsrc.cycle++;
    end
    rst_n = 1'b1;
    begin
      int unsigned share = fsrc.fwd_permille;
      int unsigned gaps = fsrc.gap_permille;
      bit          events = fsrc.events_on;
      fsrc.fwd_permille = 1000;
      fsrc.gap_permille = 0;
      fsrc.events_on    = 0;
      rsrc.valid_permille = 1000;
      rsrc.add(rsrc.make(3, 1));
      fwd_in = fsrc.next_cycle();
      absorb_items();
      rsrc.write_cycle();
      rsrc.drive_header(resp_valid, resp);
      check(resp_valid && fwd_in.frm.valid, "no access in the first cycle after reset");
      fsrc.fwd_permille   = share;
      fsrc.gap_permille   = gaps;
      fsrc.events_on      = events;
      rsrc.valid_permille = 800;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Forwarding at line rate with own flow words only in the gaps (DR-6)
  task automatic soak(lanes_e mode, int unsigned cycles);
    $display("phase: soak %s", mode.name());
    set_mode(mode);
    fsrc.fwd_permille   = 1000;
    fsrc.gap_permille   = mode == LANES_X4 ? 1 : 2;
    fsrc.flow_permille  = 0;
    fsrc.clear_permille = 0;
    fsrc.break_permille = 0;
    fsrc.cut_permille   = 0;
    fsrc.bond_permille  = 1;
    fsrc.fill_max       = 4;
    flow_value_check    = 1;
    flow_track_check    = 1;
    latency_mode        = 1;
    resend_max          = 0;
    rx.idle_gap_max     = 0;
    run(cycles, 40);
    latency_mode = 0;
    drain();
    $display(
        "  latency %0d..%0d over %0d words, IDLE spacing up to %0d blocks, flow re-send after %0d",
        latency_min, latency_max, latency_words, rx.idle_gap_max, resend_max);
    check(rx.idle_gap_max <= IDLE_LIMIT, $sformatf("IDLE spacing %0d blocks", rx.idle_gap_max));
    check(resend_max <= 4096 + RESEND_SLACK, $sformatf("flow word spacing %0d", resend_max));
    flow_value_check = 0;
    flow_track_check = 0;
  endtask

  // Responses, forwarded packets and every kind of event together
  task automatic mixed(lanes_e mode, int unsigned cycles, bit with_reset);
    $display("phase: mixed %s", mode.name());
    set_mode(mode);
    fsrc.fwd_permille   = 600;
    fsrc.gap_permille   = 100;
    fsrc.flow_permille  = 6;
    fsrc.clear_permille = 3;
    fsrc.break_permille = 2;
    fsrc.bond_permille  = 2;
    fsrc.cut_permille   = 60;
    fsrc.fill_max       = 12;
    rx.idle_gap_max     = 0;
    if (with_reset) begin
      run(cycles / 2, 30, 300, 20);
      reset_in_traffic();
      run(cycles / 2, 30, 300, 20);
    end else begin
      run(cycles, 30, 300, 20);
    end
    drain();
    check(rx.idle_gap_max <= IDLE_LIMIT, $sformatf("IDLE spacing %0d blocks", rx.idle_gap_max));
  endtask

  // XOFF received in the middle of an own SCANR (DR-7)
  task automatic xoff_in_response();
    own_resp first;
    own_resp second;
    int unsigned guard = 0;
    $display("phase: XOFF during an own response");
    set_mode(LANES_X4);
    own_xoff            = 1'b0;
    fsrc.fwd_permille   = 1000;
    fsrc.gap_permille   = 0;
    fsrc.flow_permille  = 0;
    fsrc.clear_permille = 0;
    fsrc.break_permille = 0;
    fsrc.bond_permille  = 0;
    fsrc.cut_permille   = 0;
    fsrc.fill_max       = 2;
    rsrc.write_permille = 1000;
    flow_value_check    = 1;
    min_free            = FIFO_WORDS;

    // The response waits for a gap at a packet boundary
    first               = rsrc.make(1024, 1);
    rsrc.add(first);
    while (!(rx.in_packet && rx.packet_col == 0 && rx.packet[0].data[31:8] == first.packet[0].data[31:8])
           && guard < 20000) begin
      run(1);
      if (fsrc.at_boundary() && first.complete_at >= 0) paused = 1;
      guard++;
    end
    check(guard < 20000, "own SCANR never started");
    paused = 0;

    // Forwarded words at line rate and an XOFF while it runs
    run(40);
    fsrc.inject.push_back(LINK_XOFF);
    run(20);
    second = rsrc.make(40, 1);
    rsrc.add(second);
    run(3000);
    check(rsrc.expected.size() + rsrc.queued.size() != 0, "second response went out under XOFF");
    fsrc.inject.push_back(LINK_XON);
    fsrc.gap_permille = 50;
    run(3000);
    drain();
    $display("  lowest forward FIFO free %0d of %0d", min_free, FIFO_WORDS);
    check(min_free < FIFO_WORDS - 100, $sformatf(
          "forward FIFO never absorbed, lowest free %0d", min_free));
    flow_value_check = 0;
  endtask

  // Long responses back to back in x1 leave no gap, so IDLE goes inside them
  task automatic responses_back_to_back();
    int unsigned idle_before = rx.idle_in_packet;
    $display("phase: responses back to back");
    set_mode(LANES_X1);
    paused              = 1;
    rsrc.write_permille = 1000;
    rsrc.valid_permille = 1000;
    rx.idle_gap_max     = 0;
    for (int i = 0; i < 12; i++) rsrc.add(rsrc.make(1024, 1));

    // Own flow changes go out between response words, not after the response
    for (int i = 0; i < 6; i++) begin
      longint changed;
      repeat ($urandom_range(700, 300)) drive_cycle();
      own_xoff   = !own_xoff;
      own_stable = 0;
      changed    = cycle;
      while (!(flow_known && last_flow == own_xoff) && cycle < changed + 200) drive_cycle();
      check(cycle <= changed + FLOW_IN_RESPONSE, $sformatf(
            "flow word %0d cycles after the change inside a response", cycle - changed));
    end
    own_xoff = 1'b0;
    while (rsrc.expected.size() + rsrc.queued.size() != 0) drive_cycle();
    drain();
    $display("  IDLE spacing up to %0d blocks, %0d IDLE sets inside responses", rx.idle_gap_max,
             rx.idle_in_packet - idle_before);
    check(rx.idle_gap_max < ATE_IDLE_LIMIT, $sformatf(
          "IDLE spacing %0d blocks inside own responses, above the ATE rate", rx.idle_gap_max));
    check(rx.idle_in_packet - idle_before >= 1, "no IDLE set inside own responses");
    rsrc.valid_permille = 800;
  endtask

  // Deselected with responses pending while the ATE breaks the TARGET rule (DR-5)
  task automatic deselected_pending();
    $display("phase: deselected with responses pending");
    set_mode(LANES_X4);
    own_xoff            = 1'b0;
    fsrc.fwd_permille   = 1000;
    fsrc.gap_permille   = 5;
    fsrc.flow_permille  = 0;
    fsrc.clear_permille = 0;
    fsrc.break_permille = 0;
    fsrc.bond_permille  = 0;
    fsrc.cut_permille   = 0;
    fsrc.long_permille  = 300;
    fsrc.fill_max       = 2;
    rsrc.write_permille = 1000;

    // An ATE that keeps the rule sends nothing until the responses are in
    paused              = 1;
    desel_pending       = 1'b1;
    for (int i = 0; i < 3; i++) rsrc.add(rsrc.make($urandom_range(200, 20), 1));
    while (rsrc.expected.size() + rsrc.queued.size() != 0) drive_cycle();
    desel_pending = 1'b0;
    repeat (200) drive_cycle();
    check(last_flow == 1'b0, "XON not sent after the last pending response");

    // One that breaks it keeps forwarding; each response goes out at the end
    // of the packet the hold release lets the ATE finish
    for (int i = 0; i < 8; i++) rsrc.add(rsrc.make($urandom_range(300, 20), 1));
    desel_pending    = 1'b1;
    paused           = 0;
    ate_xoff         = 0;
    ate_follows_flow = 1;
    repeat (60000) begin
      drive_cycle();
      if (rsrc.expected.size() + rsrc.queued.size() == 0) break;
    end
    check(rsrc.expected.size() + rsrc.queued.size() == 0, "pending responses never went out");
    desel_pending = 1'b0;
    repeat (300) drive_cycle();
    ate_follows_flow = 0;
    drain();
    $display("  %0d hold releases, %0d responses first after a release, %0d XOFF words held",
             releases, own_first_after_release, desel_xoff_words);
    check(releases >= 5 && own_first_after_release >= 5, "too few hold releases");
    check(last_flow == 1'b0, "XON not sent once the responses were out");
  endtask

  // Selected device whose RX buffer reaches XOFF while the ATE stops inside
  // forwarded packets, with the RX buffer and executor modelled
  task automatic selected_xoff(lanes_e mode, int unsigned cycles, int unsigned frames_max);
    int unsigned guard = 0;
    int unsigned stops_before = stops_in_open;
    int unsigned releases_before = own_releases;
    int unsigned done_before = records_done;
    int unsigned episodes = 0;
    bit          was_xoff = 0;
    $display("phase: selected with the RX buffer at XOFF, %s", mode.name());
    set_mode(mode);
    own_xoff            = 1'b0;
    selected            = 1'b1;
    fsrc.fwd_permille   = 250;
    fsrc.gap_permille   = 20;
    fsrc.flow_permille  = 0;
    fsrc.clear_permille = 0;
    fsrc.break_permille = 0;
    fsrc.bond_permille  = 0;
    fsrc.cut_permille   = 0;
    fsrc.long_permille  = 150;
    fsrc.fill_max       = 4;
    rsrc.write_permille = 150;
    rsrc.valid_permille = 1000;
    min_free            = FIFO_WORDS;
    resp_frames_max     = frames_max;
    model_on            = 1;
    rx_cols             = 0;
    rx_cols_max         = 0;
    rec_open            = 0;
    records.delete();
    ate_xoff           = 0;
    ate_follows_flow   = 1;
    ate_stops_anywhere = 1;
    paused             = 0;
    repeat (cycles) begin
      drive_cycle();
      if (own_xoff && !was_xoff) episodes++;
      was_xoff = own_xoff;
    end

    // The ATE finishes the packet it is in under flow control, then stops
    while (!fsrc.at_boundary() && guard < HANG_LIMIT) begin
      drive_cycle();
      guard++;
    end
    check(guard < HANG_LIMIT, $sformatf(
          "ATE held inside a forwarded packet, own XOFF %b, %0d records and %0d responses waiting",
          own_xoff,
          records.size(),
          rsrc.queued.size() + rsrc.expected.size()
          ));
    ate_follows_flow   = 0;
    ate_stops_anywhere = 0;
    paused             = 1;
    guard              = 0;
    while ((records.size() != 0 || !rsrc.idle() || rsrc.expected.size() != 0 || own_xoff)
           && guard < HANG_LIMIT) begin
      drive_cycle();
      guard++;
    end
    check(guard < HANG_LIMIT, $sformatf(
          "RX buffer never drained, own XOFF %b, %0d records and %0d responses waiting",
          own_xoff,
          records.size(),
          rsrc.queued.size() + rsrc.expected.size()
          ));
    repeat (300) drive_cycle();
    check(last_flow == 1'b0, "XON not sent once the RX buffer drained");
    $display(
        "  %0d XOFF episodes, %0d stops inside forwarded packets, %0d releases, %0d records, peak %0d words, lowest FIFO free %0d",
        episodes, stops_in_open - stops_before, own_releases - releases_before,
        records_done - done_before, (rx_cols_max + WORD_COLS - 1) / WORD_COLS, min_free);
    check(episodes >= 5 && stops_in_open - stops_before >= 5,
          "too few XOFF episodes with the ATE stopped inside a forwarded packet");
    model_on = 0;
    selected = 1'b0;
    rsrc.valid_permille = 800;
    drain();
  endtask

  // The RX buffer's XOFF rises while a forwarded packet is already open on TX
  // and the responses that would drain the buffer wait behind it
  task automatic xoff_rises_open();
    int unsigned releases_before = own_releases;
    int unsigned rises = 0;
    $display("phase: RX buffer XOFF rising inside an open forwarded packet");
    set_mode(LANES_X1);
    own_xoff             = 1'b0;
    selected             = 1'b1;
    fsrc.fwd_permille    = 1000;
    fsrc.long_permille   = 1000;
    fsrc.gap_permille    = 100;
    fsrc.flow_permille   = 0;
    fsrc.clear_permille  = 0;
    fsrc.break_permille  = 0;
    fsrc.cut_permille    = 0;
    fsrc.fill_max        = 4;
    // BOND tokens, half of them in the cycle of a word
    fsrc.bond_permille   = 30;
    fsrc.attach_permille = 500;
    rsrc.write_permille  = 1000;
    rsrc.valid_permille  = 1000;
    model_on             = 1;
    rx_cols              = 0;
    rec_open             = 0;
    records.delete();
    resp_frames_max  = 24;
    ate_follows_flow = 0;
    paused           = 0;
    for (int i = 0; i < 12; i++) begin
      int unsigned guard = 0;
      longint      stopped_at;
      bit          stopped = 0;

      int unsigned starts;

      // A forwarded packet that has just started on the link and is still
      // arriving
      while (rx.in_packet && guard < 5000) begin
        drive_cycle();
        guard++;
      end
      while (!(rx.in_packet && fsrc.exp_open && rsrc.idle() && rsrc.expected.size() == 0
               && records.size() == 0 && !own_xoff) && guard < 5000) begin
        drive_cycle();
        guard++;
      end
      starts = fsrc.fwd_starts;

      // Full response slots, and records that take the buffer past the XOFF
      // level while the executor cannot issue them
      for (int r = 0; r < RESP_SLOTS; r++) rsrc.add(rsrc.make($urandom_range(24, 1), 1));
      repeat (24) begin
        records.push_back(8 * WORD_COLS);
        rx_cols += 8 * WORD_COLS;
      end
      stopped_at = cycle;

      // The ATE obeys the XOFF at once, inside the packet when it still is
      guard = 0;
      while (!(last_flow && flow_seen_at >= stopped_at) && guard < 2000) begin
        drive_cycle();
        guard++;
      end
      if (fsrc.exp_open) begin
        paused     = 1;
        stopped    = 1;
        stopped_at = cycle;
        if (fsrc.fwd_starts == starts) rises++;
      end

      // It goes on at the next XON and stops again at the end of its packet
      guard = 0;
      while ((records.size() != 0 || !rsrc.idle() || rsrc.expected.size() != 0 || own_xoff)
             && guard < HANG_LIMIT) begin
        drive_cycle();
        guard++;
        if (stopped && !last_flow && flow_seen_at > stopped_at) begin
          paused  = 0;
          stopped = 0;
        end
        if (!stopped && fsrc.at_boundary()) paused = 1;
      end
      check(guard < HANG_LIMIT, $sformatf(
            "RX buffer never drained after XOFF in an open packet, %0d records and %0d responses waiting",
            records.size(),
            rsrc.queued.size() + rsrc.expected.size()
            ));
      paused = 0;
      if (guard >= HANG_LIMIT) break;
    end
    $display("  %0d stops inside a packet open before the XOFF, %0d releases", rises,
             own_releases - releases_before);
    check(rises >= 3 && own_releases - releases_before >= rises, $sformatf(
          "%0d releases of the RX buffer's XOFF for %0d stops in a packet open before it",
          own_releases - releases_before,
          rises
          ));
    ate_follows_flow     = 0;
    ate_stops_anywhere   = 0;
    model_on             = 0;
    selected             = 1'b0;
    fsrc.attach_permille = 0;
    rsrc.valid_permille  = 800;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Directed streams
  // ---------------------------------------------------------------------------
  // One column of a directed stream: P fill outside packets, or a column of a
  // forwarded packet that an S starts. The expected column is the input one.
  function automatic void push_col(col_kind_e kind);
    stream_col_t sc;
    sc.cut = 0;
    if (kind == COL_P) begin
      sc.col     = fill_col();
      sc.fwd     = 0;
      sc.pkt     = -1;
      sc.pos     = 0;
      sc.fwd_pkt = 0;
    end else begin
      if (kind == COL_S) begin
        directed_pkt = fsrc.next_pkt++;
        directed_pos = 0;
        sc.col = make_col(COL_S, {8'($urandom), 8'($urandom), 8'h81, CHAR_SOP});
      end else if (kind == COL_T) begin
        sc.col = make_col(COL_T, COL_DATA_T);
      end else if (kind == COL_E) begin
        sc.col = make_col(COL_E, COL_DATA_E);
      end else begin
        sc.col = make_col(COL_D, $urandom);
      end
      sc.fwd     = 1;
      sc.pkt     = directed_pkt;
      sc.pos     = directed_pos++;
      sc.fwd_pkt = 1;
    end
    sc.exp = sc.col;
    fsrc.cols.push_back(sc);
  endfunction

  // An S that the framer rejects inside the open packet, one of its columns
  function automatic void push_rejected();
    stream_col_t sc;
    sc.cut     = 0;
    sc.col     = make_col(COL_S, {8'($urandom), 8'($urandom), 8'h81, CHAR_SOP});
    sc.exp     = sc.col;
    sc.fwd     = 1;
    sc.pkt     = directed_pkt;
    sc.pos     = directed_pos++;
    sc.fwd_pkt = 1;
    fsrc.cols.push_back(sc);
  endfunction

  function automatic void push_cols(string kinds);
    foreach (kinds[i]) begin
      unique case (kinds[i])
        "S": push_col(COL_S);
        "D": push_col(COL_D);
        "T": push_col(COL_T);
        "E": push_col(COL_E);
        "R": push_rejected();
        default: push_col(COL_P);
      endcase
    end
  endfunction

  // Quiet source at a packet boundary with only directed columns queued
  task automatic directed_start();
    fsrc.events_on      = 0;
    fsrc.gap_permille   = 0;
    fsrc.flow_permille  = 0;
    fsrc.clear_permille = 0;
    fsrc.break_permille = 0;
    fsrc.bond_permille  = 0;
    fsrc.cut_permille   = 0;
    paused              = 1;
    repeat (20) drive_cycle();
    check(fsrc.at_boundary() && fsrc.busy == 0, "directed stream not at a packet boundary");
    fsrc.cols.delete();
    fsrc.since_start = 8;
  endtask

  // One input cycle from the source, then the source pauses again
  task automatic step_source();
    paused = 0;
    drive_cycle();
    paused = 1;
  endtask

  task automatic receive_flow(bit xoff);
    fsrc.flow_state = xoff;
    fsrc.inject.push_back(xoff ? LINK_XOFF : LINK_XON);
    step_source();
  endtask

  // Words of the directed stream, each followed by three empty cycles. The
  // source may give a removed IDLE first.
  task automatic send_directed_words(int unsigned count);
    repeat (count) begin
      int unsigned guard = 0;
      check(fsrc.cols.size() >= WORD_COLS, "directed stream ran out of columns");
      do begin
        step_source();
        guard++;
      end while (!fwd_in.frm.valid && guard < 4);
      check(fwd_in.frm.valid, "directed word not sent");
      repeat (3) drive_cycle();
    end
  endtask

  // A received XOFF or XON decides own starts where it enters the forwarder,
  // ahead of a forwarded packet that waits in the forward FIFO under the RX
  // buffer's XOFF
  task automatic received_flow_at_arrival();
    int unsigned seen;
    int unsigned guard;
    $display("phase: received flow state at the forwarder input");
    set_mode(LANES_X4);
    own_xoff            = 1'b0;
    selected            = 1'b1;
    model_on            = 0;
    ate_follows_flow    = 0;
    rsrc.write_permille = 1000;
    rsrc.valid_permille = 1000;
    directed_start();

    // A received XOFF, then a TARGET that stays open after its first word
    // (P P P P P P S CRC) while the RX buffer asks for XOFF
    receive_flow(1);
    repeat (20) drive_cycle();
    own_xoff = 1'b1;
    repeat (20) drive_cycle();
    push_cols("PPPPPPSDTPPPPPPPPPPPPPPP");
    send_directed_words(1);
    rsrc.add(rsrc.make(3, 1));
    seen = own_seen;
    repeat (600) drive_cycle();
    check(own_seen == seen, "own response went out under a received XOFF");

    // The received XON lets the response go ahead of the packet, whose T the
    // ATE holds back
    receive_flow(0);
    guard = 0;
    while (own_seen == seen && guard < 3000) begin
      drive_cycle();
      guard++;
    end
    check(own_seen != seen, $sformatf(
          "own response held after the received XON, forwarded packet open on TX %b",
          dut.u_arb.fwd_open_q
          ));
    own_xoff = 1'b0;
    send_directed_words(2);
    drain();

    // A received XOFF that arrives behind the waiting packet stops the start
    // although its slot has not come
    directed_start();
    own_xoff = 1'b1;
    repeat (20) drive_cycle();
    push_cols("PPPPPPSDTPPPPPPPPPPPPPPP");
    send_directed_words(1);
    receive_flow(1);
    repeat (4) drive_cycle();
    rsrc.add(rsrc.make(3, 1));
    seen = own_seen;
    repeat (600) drive_cycle();
    check(own_seen == seen, "own response went out after a received XOFF behind a waiting packet");
    receive_flow(0);
    guard = 0;
    while (own_seen == seen && guard < 3000) begin
      drive_cycle();
      guard++;
    end
    check(own_seen != seen, "own response held after the received XON");
    own_xoff = 1'b0;
    send_directed_words(2);
    selected            = 1'b0;
    rsrc.valid_permille = 800;
    drain();
    $display("  %0d own starts checked against the received state at the forwarder input",
             arrival_starts);
  endtask

  // A word that the RX buffer's XOFF splits closes the packet its S cuts
  // with E and T after the columns ahead of the S. The S of an accepted cut
  // in column 0 or 1 reaches the split when the word ahead has left. In
  // columns 2 to 7 the forwarder closes the packet in place ahead of it, so
  // those are driven once as a cut the forwarder passes and once as the
  // framer gives them.
  task automatic split_word_close();
    int unsigned closes_before = split_closes;
    $display("phase: split word closing the packet its S cuts");
    set_mode(LANES_X4);
    own_xoff            = 1'b0;
    selected            = 1'b1;
    model_on            = 0;
    ate_follows_flow    = 0;
    rsrc.write_permille = 1000;
    rsrc.valid_permille = 1000;
    for (int k = 0; k < WORD_COLS; k++) begin
      for (int framed = 0; framed < 2; framed++) begin
        string ahead = "";
        bit    in_place = framed && k >= 2;
        if (!framed && k < 2) continue;
        directed_start();

        // Packet open on TX before the XOFF
        push_cols("SDDDDDDDDDDDDDDD");
        send_directed_words(2);
        own_xoff = 1'b1;
        repeat (4) drive_cycle();

        // The cut word, then the rest of the new packet
        repeat (k) ahead = {ahead, "D"};
        push_cols({ahead, "S"});
        repeat (WORD_COLS - 1 - k) push_col(COL_D);
        push_cols("DDDTPPPPPPPPPPPP");
        if (in_place) begin
          // The forwarder puts E and T in the two columns ahead of the S
          fsrc.cols[k-2].exp = make_col(COL_E, COL_DATA_E);
          fsrc.cols[k-1].exp = make_col(COL_T, COL_DATA_T);
        end else begin
          close_at_split = 1;
        end
        abort_next = framed;
        send_directed_words(1);
        repeat (40) drive_cycle();
        own_xoff = 1'b0;
        send_directed_words(2);
        drain();
        check(!close_at_split, $sformatf("cut in column %0d never closed", k));
        close_at_split = 0;
      end
    end
    $display("  %0d packets closed in a split word", split_closes - closes_before);
    check(split_closes - closes_before == 8, "too few split words closing a packet");

    // A packet closed in the tail of its last word while that word waited
    // behind another is not closed again when the next word splits at an S
    // in column 0
    begin
      int unsigned fronts_before;
      int unsigned ends_before;
      int unsigned guard = 0;
      directed_start();
      own_xoff = 1'b1;
      repeat (4) drive_cycle();
      push_cols("SDDDDDDDDDDDDDDD");
      send_directed_words(2);
      check(fsrc.place_in_tail(0, 1), "no word ahead to take the close");
      push_cols("SDDDDDDDDDDTPPPPPPPPPPPP");
      abort_next = 1;
      send_directed_words(1);
      repeat (10) drive_cycle();
      fronts_before = split_fronts;
      ends_before   = tail_ends_taken;

      // The first two words go, and the XOFF is back before the third
      own_xoff      = 1'b0;
      while (tail_ends_taken == ends_before && guard < 100) begin
        drive_cycle();
        guard++;
      end
      own_xoff = 1'b1;
      repeat (40) drive_cycle();
      check(split_fronts == fronts_before + 1, "word after a tail close not split");
      own_xoff = 1'b0;
      send_directed_words(2);
      drain();
    end

    // A CLEAR received behind the last word of a waiting packet carries the
    // close into that word's tail and passes as a link word alone. The next
    // packet then meets no packet open on TX, so its first word waits whole
    // behind the pending response and takes no second close.
    begin
      int unsigned fronts_before;
      int unsigned ends_before;
      int unsigned clears_before;
      int unsigned seen;
      int unsigned guard = 0;
      directed_start();
      own_xoff = 1'b1;
      repeat (4) drive_cycle();
      push_cols("SDDDDDDDDDDDDDDD");
      send_directed_words(2);
      clears_before = fsrc.clears_open;
      fsrc.inject.push_back(LINK_CLEAR);
      step_source();
      check(fsrc.clears_open == clears_before + 1 && fsrc.tail_closes != 0,
            "CLEAR did not close the packet in the tail of its last word");
      repeat (3) drive_cycle();
      push_cols("SDDDDDDDDDDTPPPPPPPPPPPP");
      send_directed_words(1);
      repeat (10) drive_cycle();
      fronts_before = split_fronts;
      ends_before   = tail_ends_taken;

      // The closed words go, then the XOFF is back with a response pending
      own_xoff      = 1'b0;
      while (tail_ends_taken == ends_before && guard < 100) begin
        drive_cycle();
        guard++;
      end
      own_xoff = 1'b1;
      seen     = own_seen;
      rsrc.add(rsrc.make(3, 1));
      repeat (120) drive_cycle();
      check(tail_ends_taken == ends_before + 1, "tail close not taken from the forwarder");
      check(split_fronts == fronts_before, "word after a CLEAR split");
      check(own_seen == seen + 1 && !rx.in_packet,
            "response not sent ahead of the packet that waits behind the CLEAR");
      own_xoff = 1'b0;
      send_directed_words(2);
      drain();
    end
    selected            = 1'b0;
    rsrc.valid_permille = 800;
  endtask

  // An S that a sender puts less than eight columns after the S of a packet
  // open on TX is rejected, so under the RX buffer's XOFF with a response
  // pending its word passes whole and the packet runs on to its T. Every pair
  // of columns with the rejected S ahead of the packet's S is driven.
  task automatic rejected_start_unsplit();
    int unsigned fronts_before;
    int unsigned rejected_before;
    int unsigned seen;
    $display("phase: rejected S inside an open forwarded packet");
    set_mode(LANES_X4);
    own_xoff            = 1'b0;
    selected            = 1'b1;
    model_on            = 0;
    ate_follows_flow    = 0;
    rsrc.write_permille = 1000;
    rsrc.valid_permille = 1000;
    rx.rejected_ok      = 1;
    for (int k = 0; k < WORD_COLS; k++) begin
      for (int c = k + 1; c < WORD_COLS; c++) begin
        string ahead = "";
        string behind = "";
        directed_start();

        // Packet open on TX from column c before the XOFF
        repeat (c) ahead = {ahead, "P"};
        repeat (WORD_COLS - 1 - c) behind = {behind, "D"};
        push_cols({ahead, "S", behind});
        send_directed_words(1);
        own_xoff = 1'b1;
        rsrc.add(rsrc.make(3, 1));
        repeat (4) drive_cycle();

        // The next word with a rejected S in column k. No block carries a D
        // ahead of an S, so an S in the second column of a block follows E.
        ahead  = "";
        behind = "";
        repeat (k) ahead = {ahead, "D"};
        if (k % 2 == 1) ahead[k-1] = "E";
        repeat (WORD_COLS - 1 - k) behind = {behind, "D"};
        push_cols({ahead, "R", behind});
        push_cols("DDTPPPPPPPPPPPPP");
        fronts_before   = split_fronts;
        rejected_before = rx.rejected_seen;
        seen            = own_seen;
        send_directed_words(1);
        repeat (6) drive_cycle();
        check(split_fronts == fronts_before, $sformatf(
              "word with a rejected S in column %0d after an S in column %0d split", k, c));
        send_directed_words(2);
        repeat (60) drive_cycle();
        check(own_seen == seen + 1, "own response not sent after the packet");
        check(rx.rejected_seen == rejected_before + 1, $sformatf(
              "rejected S in column %0d after an S in column %0d not passed in its packet", k, c));
        own_xoff = 1'b0;
        drain();
      end
    end
    $display("  %0d rejected S columns passed in their packets", rx.rejected_seen);
    check(rx.rejected_seen == WORD_COLS * (WORD_COLS - 1) / 2, "too few rejected S columns");
    rx.rejected_ok      = 0;
    selected            = 1'b0;
    rsrc.valid_permille = 800;
  endtask

  // After RAW mode the merged flow state goes out at the first gap
  task automatic raw_flow_resend();
    $display("phase: flow word after RAW mode");
    set_mode(LANES_X1);
    own_xoff = 1'b0;
    paused   = 1;
    for (int n = 0; n < 6; n++) begin
      own_resp     r = new();
      int unsigned count = $urandom_range(20, 4);
      int unsigned guard = 0;
      int unsigned looped = 0;
      longint      loop_end;
      r.id          = rsrc.next_id++;
      r.complete_at = 0;
      r.header.push_back({16'h0000, RSP_RAWR, 8'h00});
      r.header.push_back({count[7:0], count[15:8], count[23:16], count[31:24]});
      r.build();
      rsrc.add(r);
      while (!raw_active && guard < 2000) begin
        drive_cycle();
        guard++;
      end
      check(raw_active, "RAW loop never started");

      // Lane 0 loops COUNT blocks between IDLE blocks. The looped blocks
      // carry IDLE content, so that the receiver model sees IDLE only.
      loop_plain[0] = {{8{CHAR_IDLE}}, SYNC_CTRL};
      while (looped < count) begin
        loop_valid[0] = 1'b1;
        loop_link[0]  = $urandom_range(2) == 0 ? LINK_IDLE : LINK_NONE;
        if (loop_link[0] == LINK_NONE) looped++;
        drive_cycle();
      end
      loop_end     = cycle;
      loop_link[0] = LINK_IDLE;
      guard        = 0;
      while (raw_active && guard < 100) begin
        drive_cycle();
        guard++;
      end
      check(!raw_active, "RAW loop did not end after COUNT blocks");
      guard = 0;
      while (!(flow_seen_at > loop_end) && guard < 6000) begin
        drive_cycle();
        guard++;
      end
      loop_valid[0] = 1'b0;
      $display("  COUNT %0d, flow word %0d cycles after the last looped block", count,
               flow_seen_at - loop_end);
      check(flow_seen_at > loop_end && flow_seen_at - loop_end <= RAW_FLOW_LIMIT, $sformatf(
            "flow word %0d cycles after the last looped block", flow_seen_at - loop_end));
      check(last_flow == own_xoff, "flow word after RAW mode does not carry the merged state");
      repeat ($urandom_range(300, 100)) drive_cycle();
    end
    paused = 0;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    fsrc = new();
    rsrc = new();
    rx   = new();
    rx.set_lanes(4);
    repeat (6) begin
      @(posedge clk);
      #0.1;
      cycle++;
      tb_log::cycle = cycle;
    end
    rst_n = 1'b1;
    fsrc.attach_permille = 0;
    fsrc.gap_max = 1000;
    fsrc.cycle = cycle;

    if (LEAN) begin
      $display("build without forwarding");
      mixed(LANES_X4, 60000, 1);
      mixed(LANES_X2, 30000, 0);
      mixed(LANES_X1, 30000, 0);
      responses_back_to_back();
      selected_xoff(LANES_X4, 30000, 24);
    end else begin
      soak(LANES_X4, 120000);
      soak(LANES_X2, 50000);
      soak(LANES_X1, 50000);
      mixed(LANES_X4, 60000, 1);
      mixed(LANES_X2, 30000, 0);
      mixed(LANES_X1, 30000, 0);
      xoff_in_response();
      responses_back_to_back();
      deselected_pending();
      selected_xoff(LANES_X4, 40000, 24);
      selected_xoff(LANES_X1, 40000, 96);
      xoff_rises_open();
      received_flow_at_arrival();
      split_word_close();
      rejected_start_unsplit();
      raw_flow_resend();
    end

    $display("tx: %0d own starts checked against the received state at the forwarder input",
             arrival_starts);
    check(arrival_starts > 100, "too few own starts checked against the received state");

    $display(
        "tx: %0d own responses, %0d forwarded packets, %0d ended without a T, %0d CLEAR and %0d BOND sets",
        own_seen, fwd_packets_seen, fwd_cuts_seen, clears_seen, bonds_seen);
    $display(
        "tx: %0d flow words (%0d in received slots), %0d ERROR words of %0d, %0d XOFF windows",
        flows_seen, flow_markers, error_words_seen, error_words_sent, xoff_windows_start.size());
    if (latency_words != 0) begin
      $display("tx: forwarding latency %0d..%0d cycles over %0d words", latency_min, latency_max,
               latency_words);
    end
    $display("tx: %0d link words inside packets, %0d starts checked for spacing",
             rx.links_in_packet, rx.spacing_checks);
    check(rx.spacing_checks > (LEAN ? 100 : 1000), "too few packet starts checked for spacing");
    check(error_words_seen == error_words_sent && error_words_sent >= 5 && error_pairs >= 2,
          $sformatf(
          "%0d ERROR words seen, %0d sent, %0d close pairs",
          error_words_seen,
          error_words_sent,
          error_pairs
          ));
    check(own_seen > 100 && clears_seen > 10 && bonds_seen > 10, "too little traffic");
    $display("tx: %0d alignment losses, %0d in the cycle of an error hold entry", align_requests,
             double_requests);
    check(align_requests >= 5 && double_requests >= 2, "too few alignment losses");
    check(LEAN ? fwd_packets_seen == 0 : fwd_packets_seen > 5000, $sformatf(
          "%0d forwarded packets", fwd_packets_seen));
    check(LEAN ? fwd_cuts_seen == 0 : fwd_cuts_seen >= 10, $sformatf(
          "%0d forwarded packets ended without a T", fwd_cuts_seen));
    check(xoff_windows_start.size() > 10, "too few received XOFF windows");
    if (tb_log::errors == 0 && tb_log::checks > MIN_CHECKS) begin
      $display("TEST PASSED (%0d checks)", tb_log::checks);
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", tb_log::errors, tb_log::checks);
    end
    $finish;
  end

  initial begin
    #(MAX_CYCLES * 2.56);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

endmodule
