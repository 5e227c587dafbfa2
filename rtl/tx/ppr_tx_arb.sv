// =============================================================================
// ppr_tx_arb.sv : TX slot arbitration, flow merge and pacing
// =============================================================================
module ppr_tx_arb
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG   = CFG_BUILD,
    parameter type      fwd_t = fwd_out_t
) (
    input logic   core_clk,
    input logic   core_rst_n,
    input lanes_e lanes,

    // Forwarded stream
    input  logic       fwd_valid,
    input  fwd_t       fwd,
    output logic       fwd_ready,
    input  logic [8:0] fwd_fifo_free,
    input  logic [1:0] fwd_close = '0,
    output logic       fwd_close_ok,

    // Link event entering the forwarder
    input link_e fwd_in_evt,

    // Own responses
    input  logic        frame_ready,
    input  logic  [8:0] frame_words,
    output logic        frame_start,
    input  logic        frame_valid,
    input  word_t       frame_word,
    input  logic        frame_last,
    output logic        frame_pop,

    // Flow and error
    input  logic own_xoff,
    input  logic selected,
    input  logic desel_pending,
    input  logic error_word,
    input  logic align_lost,
    output logic flow_xoff,

    // RAW mode
    input  logic        raw_active,
    output logic        rawr_sent,
    output logic [31:0] rawr_count,

    // Slot to the encoder
    output word_t        slot_word,
    output link_e        slot_link,
    output logic   [1:0] slot_blk,
    output lanes_e       slot_lanes,

    // Lane plan of the slot, one-hot per lane
    output logic [NUM_LANES-1:0][WORD_COLS/2-1:0] slot_pick,
    output logic [NUM_LANES-1:0]                  slot_char,
    output logic [NUM_LANES-1:0]                  slot_bond_head,
    output logic [NUM_LANES-1:0]                  slot_bond_tail,
    output logic [NUM_LANES-1:0]                  slot_quiet
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_AW = $clog2(QUEUE_DEPTH);
  localparam int unsigned FIFO_WORDS = int'(CFG.fwd_fifo_words);

  // Room kept in the forward FIFO beyond the response length, for link events,
  // the fill word that can go ahead of the response and the IDLE and flow
  // slots placed inside it.
  localparam int unsigned FIFO_MARGIN = 8;

  // An IDLE set is due after this many blocks and then takes the next gap
  // ahead of a flow word. With the ATE's one IDLE in 512 blocks the next
  // gap comes in time for the device minimum of one in 4,096.
  localparam int unsigned IDLE_BLOCKS = 3000;
  localparam int unsigned IDLE_BITS = $clog2(IDLE_BLOCKS + 1);

  // Own responses carry IDLE at the ATE spacing, because every later hop
  // that deletes an IDLE joins two gaps and has no slot to restore it. The
  // set waits up to one word for its boundary, so the gap stays under 512.
  localparam int unsigned RESPONSE_IDLE_BLOCKS = 504;

  // The merged flow state is re-sent after this many items. After a flow word
  // sent in the slot of a received one the wait doubles, so the devices behind
  // the first of a chain pass its re-sends on and take no IDLE slot for their
  // own while those keep arriving.
  localparam int unsigned FLOW_WORDS = 4096;
  localparam int unsigned RELAY_WORDS = 2 * FLOW_WORDS;
  localparam int unsigned FLOW_BITS = $clog2(RELAY_WORDS + 1);

  // Cycles without a forwarded item after which the forward path counts as
  // drained for the release of the XOFF hold
  localparam int unsigned STALL_CYCLES = 16;
  localparam int unsigned STALL_BITS = $clog2(STALL_CYCLES + 1);

  // A forwarded packet held behind own responses goes anyway once the forward
  // FIFO is down to this many free words
  localparam int unsigned HOLD_FREE = 2 * FIFO_MARGIN;

  // Longest wait for a gap, from the IDLE spacing of a forwarded stream and
  // one response in x1
  localparam int unsigned RAW_FLOW_CYCLES = 4096;

  localparam col_t ERROR_COL = '{kind: COL_E, data: COL_DATA_E};
  localparam col_t FILL_COL = '{kind: COL_P, data: COL_DATA_P};
  localparam col_t END_COL = '{kind: COL_T, data: COL_DATA_T};

  typedef struct packed {
    link_e link;
    word_t word;
  } entry_t;

  typedef enum logic [2:0] {
    SRC_IDLE,
    SRC_FLOW,
    SRC_QUEUE,
    SRC_FWD,
    SRC_ERROR,
    SRC_FRAME,
    SRC_FILL
  } src_e;

  // ---------------------------------------------------------------------------
  // Slot pacing
  // ---------------------------------------------------------------------------
  // A word takes four cycles on lane 0 in x1 and two on lanes 0 and 1 in x2,
  // a link word one cycle and a BOND set two, so a new item is taken only in
  // the last cycle of the current one.
  //
  // The last cycle is kept in a register of its own, because the ready to the
  // forwarder and the close of its slot word start from it. The slot registers
  // load on the compare, which keeps that wide enable off the register.
  logic [1:0] slot_last_q;
  logic       slot_done_q;
  logic       slot_done;
  logic       slot_load;
  logic       alive_q;

  assign slot_done = slot_done_q;
  assign slot_load = slot_blk == slot_last_q;

  function automatic logic [1:0] item_blocks(link_e link, lanes_e mode);
    if (link == LINK_BOND) begin
      return 2'd1;
    end else if (link != LINK_NONE) begin
      return 2'd0;
    end
    unique case (mode)
      LANES_X4: return 2'd0;
      LANES_X2: return 2'd1;
      default:  return 2'd3;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Forwarded item queue
  // ---------------------------------------------------------------------------
  // A forwarded item (event, word or both) that meets a busy slot waits here,
  // so blocks keep a fixed latency in x1 and x2 when link events fall inside a
  // word time.
  entry_t [QUEUE_DEPTH-1:0] queue_q;
  logic   [   QUEUE_AW-1:0] queue_rd_q;
  logic   [   QUEUE_AW-1:0] queue_wr_q;
  logic   [     QUEUE_AW:0] queue_count_q;

  logic                     fwd_take;
  logic                     front_take;
  logic                     take;
  logic                     split_q;
  logic   [  WORD_COLS-1:0] from_start;
  logic                     fwd_starts;
  logic                     fwd_has_evt;
  entry_t                   fwd_first;
  entry_t                   fwd_second;
  logic                     fwd_two;
  logic                     queue_pop;
  logic                     direct;
  logic   [            1:0] queue_pushes;

  // A forwarded word in the slot takes the close of its packet (1 E and T in
  // columns 6 and 7, 2 E in column 7) until its last block goes out. The first
  // part of a split word takes none, because its packet goes on in the part
  // that waits.
  logic                     slot_fwd_q;

  assign fwd_close_ok = slot_fwd_q && !slot_done && queue_count_q == '0 && !split_q;

  // Cut of a split word
  logic [COL_IDX_BITS-1:0] cut_col;
  logic                    end_ahead;
  logic                    cut_open;
  logic                    split_end_q;
  logic                    fwd_ended_q;

  // Accepted starts
  // The S of the packet open on TX was the last one accepted, so an S of the
  // next word ahead of its column is rejected and passes as a packet column.
  // The columns that can still start are kept as the framer keeps them.
  logic [   WORD_COLS-1:0] start_ok_q;
  logic [   WORD_COLS-1:0] start_ok;

  // A word that ends one forwarded packet and starts the next can go out in
  // two parts, the columns ahead of the S first and the rest later, so that
  // the second packet can wait at the boundary between them. A link event
  // of the item goes with the first part.
  always_comb begin
    fwd_starts = 1'b0;
    end_ahead  = 1'b0;
    cut_col    = '0;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      end_ahead     = end_ahead || (!fwd_starts && fwd.word[c].kind == COL_T);
      cut_col       = cut_col + COL_IDX_BITS'(!fwd_starts && c != 0);
      fwd_starts    = fwd_starts || (fwd.valid && start_ok[c] && fwd.word[c].kind == COL_S);
      from_start[c] = fwd_starts;
    end
  end

  always_comb begin
    fwd_second.link = LINK_NONE;
    fwd_second.word = fwd.word;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      if (front_take ? from_start[c] : split_q && !from_start[c]) begin
        fwd_second.word[c] = FILL_COL;
      end
    end
    if (front_take && cut_open) begin
      fwd_second.word[cut_col] = ERROR_COL;
      if (cut_col != COL_IDX_BITS'(WORD_COLS - 1)) begin
        fwd_second.word[cut_col+1'b1] = END_COL;
      end
    end
    if (split_q && split_end_q) begin
      fwd_second.word[0] = END_COL;
    end
  end

  assign fwd_has_evt    = fwd.evt != LINK_NONE && !split_q;
  assign fwd_first.link = fwd.evt;
  assign fwd_first.word = fwd.word;
  assign fwd_two        = fwd_has_evt && fwd.valid;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                  own_active_q;
  logic                  fwd_open_q;
  logic                  rx_xoff_q;
  logic                  arrived_xoff_q;
  logic                  flow_sent_q;
  logic                  relay_q;
  logic [ FLOW_BITS-1:0] flow_count_q;
  logic [ IDLE_BITS-1:0] idle_count_q;
  logic [           1:0] error_count_q;
  logic                  release_q;
  logic                  own_release_q;
  logic                  opened_in_xoff_q;
  logic                  frozen_q;
  logic                  flow_due_q;
  logic [STALL_BITS-1:0] stall_count_q;
  logic                  resp_first_q;
  logic                  sop_tail_q;
  logic                  spacer_q;
  logic                  rawr_armed_q;

  // ---------------------------------------------------------------------------
  // Start decisions
  // ---------------------------------------------------------------------------
  logic                  gap;
  logic                  boundary;
  logic                  room;
  logic                  error_go;
  logic                  resp_want;
  logic                  resp_go;
  logic                  fill_go;
  logic                  spacing;
  logic                  path_empty;
  logic                  own_first;
  logic                  fwd_wait;
  logic                  hold_ok;
  logic                  split_go;
  logic                  fwd_free;

  // From a RAWR until the end of the loop no item is taken and the slots hold
  // IDLE, which the encoder replaces with the looped blocks.
  logic                  frozen;

  assign frozen    = raw_active || rawr_armed_q;
  assign gap       = !fwd_valid && queue_count_q == '0;
  assign boundary  = !fwd_open_q && queue_count_q == '0;
  assign start_ok  = (fwd_open_q || split_q) ? start_ok_q : '1;

  // While the RX buffer asks for XOFF and own responses can be pending, a
  // forwarded packet that would stay open after its first word waits behind
  // them, and a word that would start it inside another one is split. Packets
  // already open, complete one-word packets and link events pass. The wait
  // ends when a complete response lacks room or the FIFO runs low, so the
  // FIFO cannot overflow. A received XON queued behind the waiting packet
  // still lets responses start, because starts follow the received state at
  // the forwarder input.
  assign own_first = own_xoff && (selected || desel_pending);

  if (CFG.has_forward) begin : g_room
    assign room = {1'b0, fwd_fifo_free} >= {1'b0, frame_words} + 10'(FIFO_MARGIN);
    assign path_empty = gap && {23'd0, fwd_fifo_free} == 32'(FIFO_WORDS);
    assign hold_ok = own_first && fwd_valid && fwd.valid && fwd.open
                   && (frame_ready ? room : fwd_fifo_free >= 9'(HOLD_FREE));
  end else begin : g_no_room
    // Without forwarding the FIFO holds link events only and is not checked
    logic unused_fifo;
    assign unused_fifo = ^{fwd_fifo_free, frame_words};
    assign room        = 1'b1;
    assign path_empty  = gap;
    assign hold_ok     = 1'b0;
  end

  assign fwd_wait = hold_ok && !fwd_open_q;
  assign split_go = hold_ok && fwd_open_q && fwd_starts && !split_q;

  // A packet still open at the S of a split word is closed in the first part
  // with E in the column of the S and T after it, or in column 0 of the
  // second part when the S is in column 7. Receivers downstream then end it
  // where this device did, instead of failing it on the fill. A word that
  // left with a T in column 7 closed its packet, even when the close was put
  // into its tail after the forwarder had marked it open.
  assign cut_open = fwd_open_q && !fwd_ended_q && !end_ahead;

  assign error_go = alive_q && !frozen && slot_done && !own_active_q && boundary && gap && error_count_q != '0;
  assign resp_want = alive_q && !frozen && slot_done && !own_active_q && boundary && !error_go
                   && frame_ready && !arrived_xoff_q && room && (gap || resp_first_q || fwd_wait);

  // A response starts in column 0, so it waits behind one fill word when the
  // last word sent holds an S after column 0. Forwarded items stay in the
  // forward FIFO during that word, so a response that has priority keeps it.
  assign resp_go = resp_want && !sop_tail_q;
  assign fill_go = resp_want && sop_tail_q;
  assign spacing = spacer_q && !slot_done;

  assign fwd_free = alive_q && !frozen && !own_active_q && !resp_go && !fill_go && !spacing
                  && queue_count_q <= (QUEUE_AW + 1)'(QUEUE_DEPTH - 2);
  assign fwd_ready = fwd_free && !fwd_wait && !split_go;
  assign fwd_take = fwd_valid && fwd_ready;
  assign front_take = fwd_free && split_go;
  assign take = fwd_take || front_take;

  // ---------------------------------------------------------------------------
  // Flow state
  // ---------------------------------------------------------------------------
  // A deselected device with responses pending holds XOFF, except while a
  // forwarded packet is open and the forward path has drained, so that the
  // ATE can finish that packet. The response then goes first at the next
  // boundary. The path counts as drained after STALL_CYCLES without a
  // forwarded item, because in pass-through the FIFO is always empty and a
  // single removed IDLE must not release the hold.
  //
  // The RX buffer's XOFF is released in the same way, but only for a packet
  // that started on TX while that XOFF was off. Since that start the buffer
  // has taken no column but the packet's own, so the XOFF that returns at its
  // end still has the whole allowance of the XOFF level behind it.
  logic hold;
  logic rx_hold;
  logic merged;
  logic flow_change;
  logic idle_due;
  logic response_idle_due;
  logic resend_due;
  logic resend_slot;
  logic [FLOW_BITS-1:0] resend_limit;

  assign hold              = desel_pending && !release_q;
  assign rx_hold           = own_xoff && !own_release_q;
  assign flow_xoff         = rx_hold || rx_xoff_q || hold;
  assign flow_change       = flow_xoff != flow_sent_q || flow_due_q;
  assign idle_due          = idle_count_q >= IDLE_BITS'(IDLE_BLOCKS);
  assign resend_limit      = relay_q ? FLOW_BITS'(RELAY_WORDS) : FLOW_BITS'(FLOW_WORDS);
  assign resend_due        = flow_count_q >= resend_limit;

  assign response_idle_due = idle_count_q >= IDLE_BITS'(RESPONSE_IDLE_BLOCKS);

  // ---------------------------------------------------------------------------
  // Slot selection
  // ---------------------------------------------------------------------------
  src_e   src;
  entry_t chosen;
  link_e  load_link;
  word_t  load_word;
  logic   rx_xoff_next;

  always_comb begin
    src = SRC_IDLE;
    if (frozen) begin
      src = SRC_IDLE;
    end else if (own_active_q) begin
      if (response_idle_due) begin
        src = SRC_IDLE;
      end else if (flow_change) begin
        src = SRC_FLOW;
      end else if (frame_valid) begin
        src = SRC_FRAME;
      end
    end else if (queue_count_q != '0) begin
      src = SRC_QUEUE;
    end else if (take) begin
      src = SRC_FWD;
    end else if (error_go) begin
      src = SRC_ERROR;
    end else if (resp_go) begin
      src = SRC_FRAME;
    end else if (fill_go) begin
      src = SRC_FILL;
    end else if (idle_due && !resend_due) begin
      src = SRC_IDLE;
    end else if (flow_change || resend_due) begin
      src = SRC_FLOW;
    end
  end

  assign chosen = (src == SRC_QUEUE) ? queue_q[queue_rd_q] : (fwd_has_evt ? fwd_first : fwd_second);

  // Received XOFF and XON
  // Own starts follow the state where it enters the forwarder, which takes
  // every XOFF and XON it is given. The merged word still takes the state in
  // the slot of the received one, so the flow words keep their place in the
  // forwarded stream.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      arrived_xoff_q <= 1'b0;
    end else if (fwd_in_evt == LINK_XOFF) begin
      arrived_xoff_q <= 1'b1;
    end else if (fwd_in_evt == LINK_XON) begin
      arrived_xoff_q <= 1'b0;
    end
  end

  // The slot state is taken with the received word and carries the merged state
  always_comb begin
    rx_xoff_next = rx_xoff_q;
    if (slot_done && (src == SRC_QUEUE || src == SRC_FWD)) begin
      if (chosen.link == LINK_XOFF) begin
        rx_xoff_next = 1'b1;
      end else if (chosen.link == LINK_XON) begin
        rx_xoff_next = 1'b0;
      end
    end
  end

  assign merged = rx_hold || rx_xoff_next || hold;

  always_comb begin
    load_word = chosen.word;
    load_link = LINK_IDLE;
    unique case (src)
      SRC_QUEUE, SRC_FWD: begin
        load_link = chosen.link;
        if (chosen.link inside {LINK_XOFF, LINK_XON}) begin
          load_link = merged ? LINK_XOFF : LINK_XON;
        end
      end
      SRC_FLOW: load_link = merged ? LINK_XOFF : LINK_XON;
      SRC_ERROR: begin
        load_link = LINK_NONE;
        for (int unsigned c = 0; c < WORD_COLS; c++) begin
          load_word[c] = ERROR_COL;
        end
      end
      SRC_FRAME: begin
        load_link = LINK_NONE;
        load_word = frame_word;
      end
      SRC_FILL: begin
        load_link = LINK_NONE;
        for (int unsigned c = 0; c < WORD_COLS; c++) begin
          load_word[c] = FILL_COL;
        end
      end
      default:  load_link = LINK_IDLE;
    endcase
  end

  assign queue_pop   = slot_done && src == SRC_QUEUE;
  assign direct      = slot_done && src == SRC_FWD;
  assign frame_pop   = slot_done && src == SRC_FRAME;
  assign frame_start = resp_go && !own_active_q && src == SRC_FRAME;

  always_comb begin
    queue_pushes = '0;
    if (take) begin
      queue_pushes = direct ? 2'(fwd_two) : 2'(fwd_has_evt) + 2'(fwd.valid);
    end
  end

  // A flow word that repeats the state last sent is a re-send, and it counts
  // as an IDLE set for the spacing
  assign resend_slot = slot_done && load_link inside {LINK_XOFF, LINK_XON}
                     && (load_link == LINK_XOFF) == flow_sent_q;

  // ---------------------------------------------------------------------------
  // Lane plan
  // ---------------------------------------------------------------------------
  // Block k of a word goes to lane k mod n in cycle k / n. The plan is worked
  // out from the state the slot takes next, so the encoder reads registered
  // selects instead of decoding the lane mode and block on its own path.
  link_e                                   plan_link;
  lanes_e                                  plan_lanes;
  logic   [          1:0]                  plan_blk;
  logic   [NUM_LANES-1:0][WORD_COLS/2-1:0] plan_pick;
  logic   [NUM_LANES-1:0]                  plan_char;
  logic   [NUM_LANES-1:0]                  plan_bond_head;
  logic   [NUM_LANES-1:0]                  plan_bond_tail;
  logic   [NUM_LANES-1:0]                  plan_quiet;

  always_comb begin
    plan_link  = slot_load ? load_link : slot_link;
    plan_lanes = slot_load ? lanes : slot_lanes;
    plan_blk   = slot_load ? 2'd0 : slot_blk + 1'b1;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      automatic logic       active;
      automatic logic [1:0] index;
      unique case (plan_lanes)
        LANES_X4: begin
          active = 1'b1;
          index  = 2'(lane);
        end
        LANES_X2: begin
          active = lane < 2;
          index  = {plan_blk[0], 1'(lane)};
        end
        default: begin
          active = lane == 0;
          index  = plan_blk;
        end
      endcase
      plan_pick[lane]      = '0;
      plan_char[lane]      = 1'b0;
      plan_bond_head[lane] = 1'b0;
      plan_bond_tail[lane] = 1'b0;
      plan_quiet[lane]     = !active;
      if (active) begin
        if (plan_link == LINK_NONE) begin
          plan_pick[lane][index] = 1'b1;
        end else if (plan_link == LINK_BOND) begin
          plan_bond_head[lane] = !plan_blk[0];
          plan_bond_tail[lane] = plan_blk[0];
        end else begin
          plan_char[lane] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAWR
  // ---------------------------------------------------------------------------
  // A RAWR is one word (S, COUNT, CRC, T). The loop starts after its last
  // block, and the COUNT is taken from the word itself.
  logic rawr_start;

  if (CFG.has_raw) begin : g_rawr
    assign rawr_start = frame_start && frame_word[0].data[15:8] == RSP_RAWR;
  end else begin : g_no_rawr
    assign rawr_start = 1'b0;
  end

  assign rawr_sent = rawr_armed_q && slot_done;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rawr_armed_q <= 1'b0;
      rawr_count   <= '0;
    end else begin
      if (rawr_start) begin
        rawr_armed_q <= 1'b1;
        rawr_count <= {
          frame_word[1].data[7:0],
          frame_word[1].data[15:8],
          frame_word[1].data[23:16],
          frame_word[1].data[31:24]
        };
      end else if (rawr_sent) begin
        rawr_armed_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      alive_q          <= 1'b0;
      slot_word        <= '0;
      slot_link        <= LINK_IDLE;
      slot_blk         <= '0;
      slot_last_q      <= '0;
      slot_done_q      <= 1'b1;
      slot_lanes       <= LANES_X1;
      slot_pick        <= '0;
      slot_char        <= NUM_LANES'(1);
      slot_bond_head   <= '0;
      slot_bond_tail   <= '0;
      slot_quiet       <= ~NUM_LANES'(1);
      slot_fwd_q       <= 1'b0;
      queue_q          <= '0;
      queue_rd_q       <= '0;
      queue_wr_q       <= '0;
      queue_count_q    <= '0;
      own_active_q     <= 1'b0;
      fwd_open_q       <= 1'b0;
      fwd_ended_q      <= 1'b0;
      start_ok_q       <= '1;
      split_q          <= 1'b0;
      split_end_q      <= 1'b0;
      rx_xoff_q        <= 1'b0;
      flow_sent_q      <= 1'b0;
      relay_q          <= 1'b0;
      flow_count_q     <= FLOW_BITS'(FLOW_WORDS);
      idle_count_q     <= '0;
      error_count_q    <= '0;
      release_q        <= 1'b0;
      own_release_q    <= 1'b0;
      opened_in_xoff_q <= 1'b0;
      frozen_q         <= 1'b0;
      flow_due_q       <= 1'b0;
      stall_count_q    <= '0;
      resp_first_q     <= 1'b0;
      sop_tail_q       <= 1'b0;
      spacer_q         <= 1'b0;
    end else begin
      alive_q        <= 1'b1;

      // Slot
      slot_pick      <= plan_pick;
      slot_char      <= plan_char;
      slot_bond_head <= plan_bond_head;
      slot_bond_tail <= plan_bond_tail;
      slot_quiet     <= plan_quiet;
      if (slot_load) begin
        slot_done_q <= item_blocks(load_link, lanes) == 2'd0;
      end else begin
        slot_done_q <= slot_blk + 1'b1 == slot_last_q;
      end
      if (slot_load) begin
        slot_word   <= load_word;
        slot_link   <= load_link;
        slot_blk    <= '0;
        slot_last_q <= item_blocks(load_link, lanes);
        slot_lanes  <= lanes;
        spacer_q    <= src == SRC_FILL;
        slot_fwd_q  <= src inside {SRC_QUEUE, SRC_FWD} && load_link == LINK_NONE;
        if (load_link == LINK_NONE) begin
          sop_tail_q <= 1'b0;
          for (int unsigned c = 1; c < WORD_COLS; c++) begin
            if (load_word[c].kind == COL_S) begin
              sop_tail_q <= 1'b1;
            end
          end
        end
      end else begin
        slot_blk <= slot_blk + 1'b1;
        if (fwd_close_ok && fwd_close != '0) begin
          slot_word[WORD_COLS-1] <= (fwd_close == 2'd1) ? END_COL : ERROR_COL;
          if (fwd_close == 2'd1) begin
            slot_word[WORD_COLS-2] <= ERROR_COL;
          end
        end
      end

      // Queue
      begin
        automatic logic [QUEUE_AW-1:0] wr = queue_wr_q;
        if (take) begin
          if (fwd_has_evt && !direct) begin
            queue_q[wr] <= fwd_first;
            wr = wr + 1'b1;
          end
          if (fwd.valid && (fwd_has_evt || !direct)) begin
            queue_q[wr] <= fwd_second;
            wr = wr + 1'b1;
          end
        end
        queue_wr_q <= wr;
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_AW + 1)'(queue_pushes) - (QUEUE_AW + 1)'(queue_pop);

      // Own responses
      if (frame_start) begin
        own_active_q <= !frame_last;
      end else if (own_active_q && frame_pop && frame_last) begin
        own_active_q <= 1'b0;
      end

      // Forwarded packet state
      if (fwd_take) begin
        fwd_open_q  <= fwd.open;
        split_q     <= 1'b0;
        split_end_q <= 1'b0;
      end else if (front_take) begin
        fwd_open_q  <= 1'b0;
        split_q     <= 1'b1;
        split_end_q <= cut_open && cut_col == COL_IDX_BITS'(WORD_COLS - 1);
      end
      if (fwd_take && fwd.valid) begin
        start_ok_q <= fwd_starts ? from_start : '1;
      end
      if (take && fwd.valid) begin
        fwd_ended_q <= fwd_second.word[WORD_COLS-1].kind == COL_T;
      end else if (fwd_close_ok && fwd_close == 2'd1) begin
        fwd_ended_q <= 1'b1;
      end

      // Flow words
      rx_xoff_q <= rx_xoff_next;
      if (slot_done && load_link inside {LINK_XOFF, LINK_XON}) begin
        flow_sent_q  <= load_link == LINK_XOFF;
        relay_q      <= src inside {SRC_QUEUE, SRC_FWD};
        flow_count_q <= '0;
      end else if (slot_done && !resend_due) begin
        flow_count_q <= flow_count_q + 1'b1;
      end

      // The state is due again once RAW mode has ended, so that the first
      // gap carries it
      frozen_q <= frozen;
      if (frozen_q && !frozen) begin
        flow_due_q <= 1'b1;
      end else if (slot_done && load_link inside {LINK_XOFF, LINK_XON}) begin
        flow_due_q <= 1'b0;
      end

      // IDLE spacing in blocks
      if (slot_done && load_link == LINK_IDLE || resend_slot) begin
        idle_count_q <= '0;
      end else if (!idle_due) begin
        idle_count_q <= idle_count_q + 1'b1;
      end

      // ERROR words, one for every entry into error hold and every loss of
      // alignment
      error_count_q <= error_count_q + 2'(error_word) + 2'(align_lost) - 2'(error_go);

      // Hold release and response priority
      if (!path_empty) begin
        stall_count_q <= '0;
      end else if (stall_count_q != STALL_BITS'(STALL_CYCLES)) begin
        stall_count_q <= stall_count_q + 1'b1;
      end
      if (!desel_pending || !fwd_open_q) begin
        release_q <= 1'b0;
      end else if (stall_count_q == STALL_BITS'(STALL_CYCLES)) begin
        release_q <= 1'b1;
      end

      // RX buffer XOFF release, ended by the close of the packet
      if (fwd_take && (!fwd.open || fwd_starts)) begin
        opened_in_xoff_q <= fwd.open && own_xoff;
      end
      if (!own_xoff || !fwd_open_q || front_take || (fwd_take && (!fwd.open || fwd_starts))) begin
        own_release_q <= 1'b0;
      end else if (stall_count_q == STALL_BITS'(STALL_CYCLES) && !opened_in_xoff_q) begin
        own_release_q <= 1'b1;
      end
      if (!desel_pending || frame_start) begin
        resp_first_q <= 1'b0;
      end else if (release_q && fwd_take && !fwd.open) begin
        resp_first_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_fwd_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   fwd_valid && !fwd_ready |=> fwd_valid && $stable(
      fwd
  ));

  a_queue_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   queue_count_q <= (QUEUE_AW + 1)'(QUEUE_DEPTH));

  a_no_forward_in_response :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) own_active_q |-> !fwd_ready);

  a_start_complete :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   frame_start |-> frame_valid && boundary && !arrived_xoff_q && room);

  a_error_count_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   3'(error_count_q) + 3'(error_word) + 3'(align_lost) - 3'(error_go) <= 3'd3);

  a_start_spaced :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) frame_start |-> !sop_tail_q);

  a_response_contiguous :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   own_active_q |-> queue_count_q == '0);

  a_slot_index :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) slot_blk <= slot_last_q);

  a_slot_done_of_index :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) slot_done == slot_load);

  a_rawr_alone :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rawr_start |-> frame_last);

  a_quiet_in_raw :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   raw_active |-> !fwd_ready && !frame_pop && slot_link == LINK_IDLE);

  a_own_outside_forwarded :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) frame_start |-> !fwd_open_q);

  // A forwarded packet starts under the RX buffer's XOFF only when holding it
  // could overflow the forward FIFO or stall a response that lacks room
  a_open_under_xoff :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   fwd_take && fwd.valid && fwd.open && fwd_starts && own_first
                   |-> frame_ready && !room || fwd_fifo_free < 9'(HOLD_FREE));

  a_split_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   split_q |-> fwd_valid && fwd_starts && fwd.open);

  // The first part of a split word holds no S but rejected ones
  logic front_has_start;

  always_comb begin
    front_has_start = 1'b0;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      front_has_start = front_has_start || (start_ok[c] && fwd_second.word[c].kind == COL_S);
    end
  end

  a_split_front :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) front_take |-> !front_has_start);

  a_split_end_pending :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   split_end_q |-> split_q && !fwd_open_q);

  a_release_safe :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   own_release_q |-> fwd_open_q && !opened_in_xoff_q);

  // After RAW mode the first gap that carries no due IDLE set carries the
  // merged state
  a_flow_after_raw :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   flow_due_q && !frozen && slot_done && !own_active_q && src == SRC_IDLE |-> idle_due);

  a_flow_due_bounded :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $fell(
      frozen
  ) |-> ##[1:RAW_FLOW_CYCLES] !flow_due_q);

  a_fwd_item_nonempty :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   fwd_valid |-> fwd.valid || fwd_has_evt);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
