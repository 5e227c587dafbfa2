// =============================================================================
// ppr_tb_device_model.sv : behavioural stand-in for the device ports
// =============================================================================
module ppr_tb_device_model
  import ppr_pkg::*;
  import ppr_tb_pkg::*;
#(
    parameter ppr_cfg_t CFG = CFG_BUILD
) (
    input  logic                                  core_clk,
    input  logic                                  core_rst_n,
    input  logic [ NUM_LANES-1:0]                 rx_clk,
    input  logic [ NUM_LANES-1:0]                 rx_rst_n,
    input  logic [ NUM_LANES-1:0][BLOCK_BITS-1:0] rx_data,
    output logic [ NUM_LANES-1:0][BLOCK_BITS-1:0] tx_data,
    input  logic [NUM_GROUPS-1:0]                 func_clk,
    input  logic [NUM_GROUPS-1:0]                 func_rst_n,
    input  logic                                  tck,
    input  logic                                  tms,
    input  logic                                  tdi,
    input  logic                                  trst_n,
    output logic                                  tdo,
    output logic                                  tdo_en,
    output logic [ NUM_CHANS-1:0]                 chan_clk,
    output logic [ NUM_CHANS-1:0]                 chan_scan_in,
    input  logic [ NUM_CHANS-1:0]                 chan_scan_out,
    output logic [NUM_GROUPS-1:0]                 tile_scan_en,
    output logic [NUM_GROUPS-1:0]                 tile_scan_update
);

  // The stand-in acts on whole packets with its own copy of the reference
  // model, so it checks the harness and not the model.
  ppr_link_rx                  rx;
  ppr_collect                  inbox;
  ppr_ate_tx                   tx;
  ppr_scan_sb                  engine;
  ppr_ref_device               model;
  int                          device;
  int unsigned                 holds_sent;
  bit                          synced;
  bit                          xoff;

  // ---------------------------------------------------------------------------
  // Pin TAP over the stand-in's model registers
  // ---------------------------------------------------------------------------
  jtag_state_e                 tap_state;
  logic          [IR_BITS-1:0] tap_ir;
  logic          [IR_BITS-1:0] ir_shift;
  jtag_data_t                  dr_shift;
  int unsigned                 trst_seen;
  int unsigned                 link_lanes = 1;

  // A RESET TRST acts at the next TCK edge here, not at once
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n || (model != null && model.trst_packets != trst_seen)) begin
      if (model != null) trst_seen = model.trst_packets;
      tap_state <= JTAG_RESET;
      tap_ir    <= IR_IDCODE;
      // A RESET TRST has reset the registers already, at its record
      if (model != null && !trst_n) model.test_reset();
    end else begin
      case (tap_state)
        JTAG_RESET:      tap_ir <= IR_IDCODE;
        JTAG_CAPTURE_IR: ir_shift <= 4'b0001;
        JTAG_SHIFT_IR:   ir_shift <= {tdi, ir_shift[IR_BITS-1:1]};
        JTAG_UPDATE_IR:  tap_ir <= ir_shift;
        JTAG_CAPTURE_DR: dr_shift <= model.reg_value(tap_ir);
        JTAG_SHIFT_DR: begin
          dr_shift                            <= dr_shift >> 1;
          dr_shift[model.reg_width(tap_ir)-1] <= tdi;
        end
        JTAG_UPDATE_DR: begin
          if (model.writable(tap_ir)) model.pin_write(tap_ir, dr_shift);
          // LINK applies at once, lanes 1 to 3 starting empty
          if (tap_ir == IR_LINK) begin
            link_lanes = dr_shift[1:0] == LANES_X2 ? 2 : dr_shift[1:0] == LANES_X4 ? 4 : 1;
            rx.set_lanes(link_lanes);
            tx.set_lanes(link_lanes);
          end
        end
        default:         ;
      endcase
      tap_state <= jtag_next(tap_state, tms);
    end
  end

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo    <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      tdo    <= tap_state == JTAG_SHIFT_IR ? ir_shift[0] : dr_shift[0];
      tdo_en <= tap_state inside {JTAG_SHIFT_IR, JTAG_SHIFT_DR};
    end
  end

  initial begin
    automatic string path = $sformatf("%m");
    device = 0;
    for (int i = 0; i + 6 < path.len(); i++)
    if (path.substr(i, i + 5) == "g_dev[") device = path.getc(i + 6) - "0";
    rx                 = new($sformatf("stand-in%0d", device), 0);
    inbox              = new();
    rx.sink            = inbox;
    engine             = new(device);
    model              = new(device, engine);
    model.cfg          = CFG;
    tx                 = new();
    tx.reaction_cycles = 0;
  end

  // ---------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_rx
    always @(posedge rx_clk[l] or negedge rx_rst_n[l]) begin
      if (!rx_rst_n[l]) begin
        if (rx.lane_locked[l]) rx.lose_lock(l);
        rx.have_prev[l] = 1'b0;
      end else begin
        rx.push_word(rx_data[l], l);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Act, forward and transmit
  // ---------------------------------------------------------------------------
  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tx_data <= '0;
      synced = 1'b0;
      inbox.items.delete();
      model.fwd_q.delete();
      model.resp_q.delete();
      model.reset_state();
      engine.flush();
      tx = new();
      tx.reaction_cycles = 0;
      tx.set_lanes(link_lanes);
      holds_sent = model.holds;
    end else begin
      if (!synced && ppr_env::current != null) begin
        model.sync_chains(ppr_env::current.banks[device]);
        // The stand-in captures with one scan-clock pulse whatever the build,
        // so only the train shape is checked and not the functional timing.
        ppr_env::current.tile_clocks[device].check_func_timing = 1'b0;
        synced = 1'b1;
      end
      while (inbox.items.size() > 0) begin
        automatic ppr_rx_item item = inbox.items.pop_front();
        if (item.kind == RX_FLOW) begin
          tx.inject_link(item.flow);
          tx.flow_seen(item.flow);
        end
        model.on_input(item);
        while (model.fwd_q.size() > 0) forward(model.fwd_q.pop_front());
        while (model.resp_q.size() > 0) tx.send(model.resp_q.pop_front());
        if (model.holds != holds_sent) begin
          automatic ppr_tx_item word = new(TX_ERROR_WORD);
          tx.send_item(word);
          holds_sent = model.holds;
        end
      end
      // Flow state from the backlog of scan bits, in words
      if (!xoff && engine.pending / WORD_BITS > CFG.rx_buffer_words - CFG.xoff_free_words + CFG.prefetch_words) begin
        tx.inject_link(LINK_XOFF);
        xoff = 1'b1;
      end else if (xoff && engine.pending / WORD_BITS < CFG.rx_buffer_words - CFG.xon_free_words + CFG.prefetch_words) begin
        tx.inject_link(LINK_XON);
        xoff = 1'b0;
      end
      tx_data <= '0;
      tx_data[0] <= tx.tick();
      for (int l = 1; l < link_lanes; l++) tx_data[l] <= tx.lane_tick(l);
    end
  end

  function automatic void forward(ppr_rx_item item);
    ppr_tx_item out;
    case (item.kind)
      RX_CLEAR: tx.send_link(LINK_CLEAR);
      RX_BOND:  tx.send_bond();
      default: begin
        out     = new(TX_PACKET);
        out.raw = item.cols;
        tx.send_item(out);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Scan engine: one step per scan cycle in SCAN order
  // ---------------------------------------------------------------------------
  initial begin
    chan_clk         = '0;
    chan_scan_in     = '0;
    tile_scan_en     = '1;
    tile_scan_update = '0;
    forever begin
      @(posedge core_clk);
      if (core_rst_n === 1'b1 && engine != null && engine.pending > 0) step();
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge core_clk);
  endtask

  task automatic step();
    int unsigned                  seq = '1;
    bit                           capture;
    bit          [ NUM_CHANS-1:0] chans;
    bit          [NUM_GROUPS-1:0] tiles;

    foreach (engine.ops[c])
      if (engine.ops[c].size() > 0 && engine.ops[c][0].seq < seq) seq = engine.ops[c][0].seq;
    foreach (engine.updates[g])
      if (engine.updates[g].size() > 0 && engine.updates[g][0].seq < seq)
        seq = engine.updates[g][0].seq;

    foreach (engine.ops[c]) begin
      if (engine.ops[c].size() > 0 && engine.ops[c][0].seq == seq) begin
        chans[c] = 1'b1;
        if (engine.ops[c][0].kind == OP_CAPTURE) capture = 1'b1;
      end
    end

    if (capture) begin
      foreach (engine.ops[c])
      if (chans[c] && engine.ops[c][0].kind == OP_CAPTURE) tiles[c/GROUP_CHANS] = 1'b1;
      tile_scan_en &= ~tiles;
      wait_cycles(4);
      foreach (engine.ops[c]) begin
        if (chans[c] && engine.ops[c][0].kind == OP_CAPTURE) begin
          chan_clk[c] = 1'b1;
          void'(engine.ops[c].pop_front());
          engine.pending--;
        end
      end
      wait_cycles(1);
      chan_clk = '0;
      wait_cycles(4);
      tile_scan_en |= tiles;
      wait_cycles(4);
    end else if (chans != 0) begin
      foreach (engine.ops[c]) if (chans[c]) chan_scan_in[c] = engine.ops[c][0].value;
      wait_cycles(1);
      chan_clk = chans;
      foreach (engine.ops[c]) begin
        if (chans[c]) begin
          void'(engine.ops[c].pop_front());
          engine.pending--;
        end
      end
      wait_cycles(1);
      chan_clk = '0;
    end else begin
      foreach (engine.updates[g]) begin
        if (engine.updates[g].size() > 0 && engine.updates[g][0].seq == seq) begin
          tiles[g] = 1'b1;
          void'(engine.updates[g].pop_front());
          engine.pending--;
        end
      end
      tile_scan_update = tiles;
      wait_cycles(2);
      tile_scan_update = '0;
    end
  endtask

endmodule
