// =============================================================================
// ppr_test_tap.svh : pin TAP, registers, bridge and STATUS tests
// =============================================================================

// -----------------------------------------------------------------------------
// OpenOCD drives the pin TAP of D0 over remote_bitbang
// -----------------------------------------------------------------------------
class ppr_test_openocd_walk extends ppr_test;
  localparam int unsigned ACCEPT_MS = 120000;
  localparam int unsigned COMMAND_MS = 60000;

  function new(string name);
    super.new(name);
    min_checks = 10;
  endfunction

  virtual task body();
`ifdef PPR_TB_BITBANG
    string       port_file;
    int          port;
    int          command;
    bit          quit;
    bit          tck_seen;
    jtag_state_e state = JTAG_RESET;
    longint      edges;
    ppr_tb_jtag  jtag = env.jtag[0];

    if (!$value$plusargs("BITBANG_PORT_FILE=%s", port_file)) begin
      ppr_log::error("no +BITBANG_PORT_FILE given");
      return;
    end
    port = ppr_bitbang_open(port_file);
    ppr_log::check(port > 0, "remote_bitbang port not opened");
    if (port <= 0) return;
    ppr_log::note($sformatf("remote_bitbang on 127.0.0.1:%0d", port));
    ppr_log::check(ppr_bitbang_accept(ACCEPT_MS) == 0, "no JTAG host connected");

    // One pin update a half TCK period
    while (!quit) begin
      command = ppr_bitbang_recv(COMMAND_MS);
      case (command)
        -1: begin
          ppr_log::error("JTAG host silent for a minute");
          break;
        end
        -2: begin
          ppr_log::error("JTAG host closed the connection without quitting");
          break;
        end
        "0", "1", "2", "3", "4", "5", "6", "7": begin
          bit [2:0] pins = 3'(command - "0");
          if (pins[2] && !tck_seen && vif.trst_n[0]) begin
            ppr_log::check(vif.tdo_en[0] === (state inside {JTAG_SHIFT_DR, JTAG_SHIFT_IR}),
                           $sformatf("tdo_en is %b in %s", vif.tdo_en[0], state.name()));
            state = jtag_next(state, pins[1]);
            edges++;
          end
          tck_seen   = pins[2];
          vif.tck[0] = pins[2];
          vif.tms[0] = pins[1];
          vif.tdi[0] = pins[0];
          #(jtag.period_ps / 2 * 1ps);
        end
        "R": void'(ppr_bitbang_send(vif.tdo[0] === 1'b1 ? "1" : "0"));
        "r", "s", "t", "u": begin
          vif.trst_n[0] = !(command inside {"t", "u"});
          if (!vif.trst_n[0]) state = JTAG_RESET;
          #(jtag.period_ps / 2 * 1ps);
        end
        "B", "b": ;
        "Q": quit = 1'b1;
        default: ppr_log::error($sformatf("remote_bitbang command %0d not supported", command));
      endcase
    end
    ppr_bitbang_close();
    vif.trst_n[0] = 1'b1;
    ppr_log::check(quit, "the JTAG host did not quit");
    ppr_log::check(edges > 1000, $sformatf("only %0d TCK edges from the JTAG host", edges));
    ppr_log::note($sformatf("%0d TCK edges from the JTAG host", edges));
`else
    ppr_log::error("built without PPR_TB_BITBANG, so it runs only through dv/bin/run_openocd");
`endif
  endtask
endclass

// -----------------------------------------------------------------------------
// Register access through the pin and the bridge
// -----------------------------------------------------------------------------
class ppr_test_tap_base extends ppr_test;
  localparam bit [63:0] STATUS_RESERVED = 64'hE000_0000_0000_0000;

  function new(string name);
    super.new(name);
    min_checks = 40;
  endfunction

  function ppr_ref_device model(int dev);
    return env.models[dev];
  endfunction

  // ---------------------------------------------------------------------------
  // Pin
  // ---------------------------------------------------------------------------
  task pin_write(int dev, bit [3:0] code, jtag_data_t value);
    env.jtag[dev].write_reg(code, model(dev).reg_width(code), value);
    model(dev).pin_write(code, value);
  endtask

  // Copies back from the core and the STATUS snapshot need running TCK cycles
  task pin_read(int dev, bit [3:0] code, output jtag_data_t value);
    env.jtag[dev].idle(8);
    env.jtag[dev].read_reg(code, model(dev).reg_width(code), value);
  endtask

  task pin_check(int dev, bit [3:0] code, string what);
    jtag_data_t value;
    jtag_data_t expected = model(dev).reg_value(code);
    jtag_data_t care = model(dev).reg_care(code);
    pin_read(dev, code, value);
    ppr_log::check(((value ^ expected) & care) == '0, $sformatf(
                   "D%0d %s: pin read of register %h gave %h, expected %h",
                   dev,
                   what,
                   code,
                   value[63:0],
                   expected[63:0]
                   ));
    if (model(dev).writable(code)) model(dev).pin_write(code, value);
  endtask

  // ---------------------------------------------------------------------------
  // Bridge: SCANs to ID 0 in the layout the model has applied
  // ---------------------------------------------------------------------------
  function ppr_pkt_scan bridge_scan(int dev, bit use_ir, bit [2:0] csu, int unsigned cycles,
                                    jtag_data_t tdi);
    int unsigned i = model(dev).ilv();
    int unsigned r = model(dev).round_size(1);
    int unsigned frames = ceil_div(ceil_div(cycles, i) * r, COL_BITS);
    ppr_pkt_scan pkt = ppr_pkt_scan::make(SCAN_ID_BRIDGE, {use_ir, csu}, cycles, frames, 1'b1);
    for (int k = 0; k < cycles; k++) pkt.set_bit((k / i) * r + k % i, tdi[k]);
    return pkt;
  endfunction

  task bridge_enable(int dev);
    send(chsel(dev, 0, '{16'h0001}));
    quiet();
  endtask

  // The model checks every SCANR, the captured bits included
  task bridge_access(int dev, bit [3:0] code, jtag_data_t value);
    send(bridge_scan(dev, 1'b1, 3'b111, IR_BITS, jtag_data_t'(code)));
    send(bridge_scan(dev, 1'b0, 3'b111, model(dev).reg_width(code), value));
    quiet();
  endtask

  task bridge_write(int dev, bit [3:0] code, jtag_data_t value);
    bridge_access(dev, code, value);
  endtask

  // Shifts the expected value back in, so a read leaves the register alone
  task bridge_check(int dev, bit [3:0] code);
    int unsigned count = responses(dev);
    bridge_access(dev, code, model(dev).reg_value(code));
    ppr_log::check(responses(dev) == count + 2, $sformatf(
                   "D%0d: bridge read of register %h returned %0d of 2 SCANRs",
                   dev,
                   code,
                   responses(
                       dev
                   ) - count
                   ));
  endtask

  // Payload bit k of the last SCANR seen, in the applied layout
  function bit resp_bit(int dev, int unsigned k);
    int unsigned   i = model(dev).ilv();
    int unsigned   position = (k / i) * model(dev).round_size(1) + k % i;
    ppr_ref_device device = model(dev);
    if (3 + position / 32 >= device.last_resp_data.size()) return 1'b0;
    return device.last_resp_data[3+position/32][position%32];
  endfunction

  // ---------------------------------------------------------------------------
  // Random register values that keep the bridge layout legal
  // ---------------------------------------------------------------------------
  function jtag_data_t random_value(bit [3:0] code);
    jtag_data_t  value = '0;
    int unsigned ilv_log2;
    value[31:0] = $urandom();
    case (code)
      IR_LINK:    value[1:0] = $urandom_range(1) ? 2'd3 : 2'd0;
      IR_SCAN: begin
        ilv_log2    = $urandom_range(3);
        value[5:4]  = ilv_log2;
        value[18:6] = $urandom_range(1) ? 0 : $urandom_range(20, 1 << ilv_log2);
      end
      IR_COMPARE: value[1:0] = $urandom_range(2);
      default:    ;
    endcase
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // STATUS through the pin, against the test's own expectation
  // ---------------------------------------------------------------------------
  task read_status(int dev, output bit [63:0] status);
    jtag_data_t value;
    pin_read(dev, IR_STATUS, value);
    status = value[63:0];
    ppr_log::check((status & STATUS_RESERVED) == '0, $sformatf(
                   "D%0d: STATUS reserved bits read %h", dev, status));
  endtask
endclass

// -----------------------------------------------------------------------------
// Every arc of the pin TAP state diagram, and shifts through Pause
// -----------------------------------------------------------------------------
// The walk keeps TDI high, so every instruction it loads is IDCODE or BYPASS
// and no Update-DR of the walk writes a register.
class ppr_test_tap_walk extends ppr_test_tap_base;
  localparam bit [3:0] WRITABLE_PAUSED[3] = '{IR_SCAN, IR_GROUP, IR_CAPTURE};

  ppr_tb_jtag                jtag;
  bit                        taken    [16][2];
  bit                        walking;
  logic        [IR_BITS-1:0] ir_shift;
  logic        [IR_BITS-1:0] ir;
  bit          [       31:0] dr_shift;
  int unsigned               dr_bits;
  int unsigned               shifts;
  bit                        tdo;

  function new(string name);
    super.new(name);
    min_checks = 80;
  endfunction

  // Instructions other than the registers select BYPASS
  function bit modeled(logic [IR_BITS-1:0] code);
    return !(code inside {[IR_LINK : IR_COMPARE]});
  endfunction

  // One TCK cycle against the IEEE 1149.1 model of IR, IDCODE and BYPASS
  task step(bit tms, bit tdi = 1'b1);
    jtag_state_e state = jtag.state;
    jtag.clock(tms, tdi, tdo);
    taken[int'(state)][tms] = 1'b1;
    case (state)
      JTAG_RESET:      ir = IR_IDCODE;
      JTAG_CAPTURE_IR: ir_shift = 4'b0001;
      JTAG_SHIFT_IR: begin
        ppr_log::check(tdo === ir_shift[0], $sformatf(
                       "Shift-IR gave TDO %b, expected %b", tdo, ir_shift[0]));
        ir_shift = {tdi, ir_shift[IR_BITS-1:1]};
        shifts++;
      end
      JTAG_UPDATE_IR:  ir = ir_shift;
      JTAG_CAPTURE_DR: begin
        dr_bits  = ir == IR_IDCODE ? 32 : 1;
        dr_shift = ir == IR_IDCODE ? CFG_BUILD.idcode : '0;
      end
      JTAG_SHIFT_DR: begin
        if (modeled(ir))
          ppr_log::check(tdo === dr_shift[0], $sformatf(
                         "Shift-DR with IR %h gave TDO %b, expected %b", ir, tdo, dr_shift[0]));
        dr_shift            = dr_shift >> 1;
        dr_shift[dr_bits-1] = tdi;
        shifts++;
      end
      default:         ;
    endcase
    if (walking && jtag.state == JTAG_UPDATE_IR && !modeled(ir_shift))
      ppr_log::error($sformatf("the walk would load instruction %h", ir_shift));
  endtask

  // Shortest TMS sequence from the current state to one with an arc not taken
  function bit route(output bit path[$]);
    bit          seen [16];
    jtag_state_e queue[ $];
    bit          trail[16] [$];
    queue.push_back(jtag.state);
    seen[int'(jtag.state)] = 1'b1;
    while (queue.size() > 0) begin
      jtag_state_e here = queue.pop_front();
      if (!taken[int'(here)][0] || !taken[int'(here)][1]) begin
        path = trail[int'(here)];
        return 1'b1;
      end
      for (int tms = 0; tms < 2; tms++) begin
        jtag_state_e there = jtag_next(here, tms);
        if (seen[int'(there)]) continue;
        seen[int'(there)]  = 1'b1;
        trail[int'(there)] = trail[int'(here)];
        trail[int'(there)].push_back(tms);
        queue.push_back(there);
      end
    end
    return 1'b0;
  endfunction

  // A scan from Run-Test/Idle that rests in Pause after bit pause_at and goes
  // back through Exit2 to Shift. It ends through Exit1 to Update, or with
  // exit2_update set through a second Pause and Exit2 to Update.
  task paused_scan(bit dr, int unsigned width, jtag_data_t value, int unsigned pause_at,
                   bit exit2_update, output jtag_data_t captured);
    captured = '0;
    step(1'b1);
    if (!dr) step(1'b1);
    step(1'b0);
    step(1'b0);
    for (int i = 0; i < width; i++) begin
      bit last = i == width - 1;
      step(last || i == pause_at, value[i]);
      captured[i] = tdo;
      if (i == pause_at && !last) begin
        repeat (3) step(1'b0);
        step(1'b1);
        step(1'b0);
      end
    end
    if (exit2_update) begin
      step(1'b0);
      step(1'b0);
      step(1'b1);
    end
    step(1'b1);
    step(1'b0);
  endtask

  virtual task body();
    bit          path     [$];
    int unsigned arcs;
    jtag_data_t  captured;
    jtag_data_t  value;
    jtag = env.jtag[0];

    // Arc walk from Test-Logic-Reset
    jtag.trst();
    ir      = IR_IDCODE;
    walking = 1'b1;
    while (route(
        path
    )) begin
      foreach (path[i]) step(path[i]);
      step(taken[int'(jtag.state)][0]);
    end
    walking = 1'b0;
    foreach (taken[s, t]) arcs += taken[s][t];
    ppr_log::check(arcs == 32, $sformatf("the walk took %0d of the 32 arcs", arcs));
    ppr_log::check(shifts > 0, "the walk shifted no bit");
    repeat (5) step(1'b1);
    step(1'b0);

    // IDCODE through Pause-DR, then BYPASS through Pause-IR and Pause-DR
    paused_scan(1'b1, 40, '1, 13, 1'b0, captured);
    ppr_log::check(captured[31:0] == CFG_BUILD.idcode && captured[39:32] == 8'hFF, $sformatf(
                   "IDCODE shifted through Pause-DR as %h", captured[39:0]));
    paused_scan(1'b0, IR_BITS, jtag_data_t'(IR_BYPASS), 1, 1'b1, captured);
    ppr_log::check(captured[IR_BITS-1:0] == 4'b0001, $sformatf(
                   "Capture-IR through Pause-IR loaded %b", captured[IR_BITS-1:0]));
    paused_scan(1'b1, 9, jtag_data_t'(9'h0AA), 4, 1'b0, captured);
    ppr_log::check(captured[8:0] == 9'h154, $sformatf(
                   "BYPASS shifted 0AA through Pause-DR as %h", captured[8:0]));

    // Registers written through Pause-DR and Exit2-DR to Update-DR
    foreach (WRITABLE_PAUSED[i]) begin
      bit [3:0] code = WRITABLE_PAUSED[i];
      paused_scan(1'b0, IR_BITS, jtag_data_t'(code), 2, 1'b0, captured);
      ppr_log::check(captured[IR_BITS-1:0] == 4'b0001, $sformatf(
                     "Capture-IR before register %h loaded %b", code, captured[IR_BITS-1:0]));
      jtag.ir = code;
      value   = random_value(code);
      paused_scan(1'b1, model(0).reg_width(code), value, 7, 1'b1, captured);
      ppr_log::check(((captured ^ model(0).reg_value(code)) & model(0).reg_care(code)) == '0,
                     $sformatf(
                     "register %h captured %h through Pause-DR, expected %h",
                     code,
                     captured[31:0],
                     model(
                         0
                     ).reg_value(
                         code
                     )
                     ));
      model(0).pin_write(code, value);
      pin_check(0, code, "after a write through Pause-DR");
    end
    ppr_log::check(jtag.tdo_en_errors == 0, "tdo_en wrong during the walk");
  endtask
endclass

// -----------------------------------------------------------------------------
// IDCODE on the first edges after trst_n, then every instruction
// -----------------------------------------------------------------------------
class ppr_test_tap_idcode extends ppr_test_tap_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    ppr_tb_jtag        jtag = env.jtag[0];
    bit         [31:0] idcode;
    bit                tdo;
    bit         [ 7:0] marker = 8'hA5;

    // Test-Logic-Reset, then TMS 0, 1, 0, 0 straight into Shift-DR
    jtag.trst();
    jtag.clock_tms(1'b0);
    jtag.clock_tms(1'b1);
    jtag.clock_tms(1'b0);
    jtag.clock_tms(1'b0);
    for (int i = 0; i < 32; i++) begin
      jtag.clock(i == 31, 1'b0, tdo);
      idcode[i] = tdo;
    end
    jtag.clock_tms(1'b1);
    jtag.clock_tms(1'b0);
    ppr_log::check(idcode == CFG_BUILD.idcode, $sformatf(
                   "IDCODE read %08h after trst_n, expected %08h", idcode, CFG_BUILD.idcode));

    // Length and captured value of every data register
    for (int code = 0; code < 16; code++) begin
      int unsigned width = model(0).reg_width(code);
      jtag_data_t  value = model(0).reg_value(code);
      jtag_data_t  care = model(0).reg_care(code);
      jtag_data_t  shifted;
      jtag_data_t  captured;
      shifted = (value << 8) | jtag_data_t'(marker);
      jtag.select(code);
      jtag.shift_dr(width + 8, shifted, captured);
      ppr_log::check(((captured ^ value) & care) == '0, $sformatf(
                     "instruction %h captured %h, expected %h", code, captured[63:0], value[63:0]));
      ppr_log::check(captured[width+:8] == marker, $sformatf(
                     "instruction %h: data register is not %0d bits long", code, width));
    end
    ppr_log::check(jtag.tdo_en_errors == 0, "tdo_en wrong during the walk");
  endtask
endclass

// -----------------------------------------------------------------------------
// Every register written and read back through the pin
// -----------------------------------------------------------------------------
class ppr_test_reg_pin extends ppr_test_tap_base;
  localparam bit [3:0] WRITABLE[5] = '{IR_LINK, IR_SCAN, IR_GROUP, IR_CAPTURE, IR_COMPARE};

  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    env.models[0].status_care = STATUS_RESERVED;
    for (int code = 1; code <= 7; code++) pin_check(0, code, "after reset");
    pin_check(0, IR_BYPASS, "after reset");
    repeat (3) begin
      foreach (WRITABLE[i]) pin_write(0, WRITABLE[i], random_value(WRITABLE[i]));
      quiet();
      foreach (WRITABLE[i]) pin_check(0, WRITABLE[i], "after a pin write");
    end

    // Reserved bits written as ones read as zero
    pin_write(0, IR_LINK, 16'hFFFC);
    pin_write(0, IR_SCAN, 32'hFFF8_0002);
    pin_write(0, IR_CAPTURE, 32'hFF40_0204);
    pin_write(0, IR_COMPARE, jtag_data_t'(32'hFFFF_FFFC));
    quiet();
    foreach (WRITABLE[i]) pin_check(0, WRITABLE[i], "after writing reserved bits");
    ppr_log::check(model(0).holds == 0, "error hold during register access");
  endtask
endclass

// -----------------------------------------------------------------------------
// Every register through the bridge, and the pin mirror of bridge writes
// -----------------------------------------------------------------------------
class ppr_test_reg_bridge extends ppr_test_tap_base;
  localparam bit [3:0] WRITABLE[5] = '{IR_LINK, IR_SCAN, IR_GROUP, IR_CAPTURE, IR_COMPARE};

  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    env.models[0].status_care = STATUS_RESERVED;
    bridge_enable(0);
    for (int code = 1; code <= 7; code++) bridge_check(0, code);
    bridge_check(0, IR_BYPASS);

    // Pin writes seen through the bridge
    ppr_log::note("pin writes, bridge reads");
    foreach (WRITABLE[i]) pin_write(0, WRITABLE[i], random_value(WRITABLE[i]));
    quiet();
    foreach (WRITABLE[i]) bridge_check(0, WRITABLE[i]);

    // Bridge writes seen through the bridge and the pin mirror
    ppr_log::note("bridge writes, bridge and pin reads");
    repeat (2) begin
      foreach (WRITABLE[i]) bridge_write(0, WRITABLE[i], random_value(WRITABLE[i]));
      foreach (WRITABLE[i]) begin
        bridge_check(0, WRITABLE[i]);
        pin_check(0, WRITABLE[i], "after a bridge write");
      end
    end
    bridge_check(0, IR_IDCODE);
    ppr_log::check(model(0).holds == 0, "error hold during register access");
  endtask
endclass

// -----------------------------------------------------------------------------
// Pin and bridge write GROUP at nearly the same time
// -----------------------------------------------------------------------------
class ppr_test_reg_same_cycle extends ppr_test_tap_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    ppr_tb_jtag jtag = env.jtag[0];
    int unsigned outcomes[2];
    bridge_enable(0);
    send(bridge_scan(0, 1'b1, 3'b111, IR_BITS, jtag_data_t'(IR_GROUP)));
    quiet();
    jtag.select(IR_GROUP);

    // The pin Update-DR lands at offsets around the bridge SCAN's execution
    for (int trial = 0; trial < 12; trial++) begin
      bit         [31:0] pin_value = $urandom();
      bit         [31:0] bridge_value = ~pin_value;
      bit         [31:0] master;
      jtag_data_t        mirror;
      jtag_data_t        unused;
      int                offset_ps = (trial - 6) * 173_000 + $urandom_range(2560);

      env.models[0].bridge_tdo_unknown = 1'b1;
      fork
        begin
          if (offset_ps > 0) #(offset_ps * 1ps);
          send(bridge_scan(0, 1'b0, 3'b111, 32, jtag_data_t'(bridge_value)));
        end
        begin
          if (offset_ps < 0) #(-offset_ps * 1ps);
          jtag.shift_dr(32, jtag_data_t'(pin_value), unused);
          jtag.idle(jtag.post_idle);
        end
      join
      quiet();

      // Master copy through the bridge, mirror through the pin
      send(bridge_scan(0, 1'b0, 3'b111, 32, '0));
      quiet();
      for (int k = 0; k < 32; k++) master[k] = resp_bit(0, k);
      send(bridge_scan(0, 1'b0, 3'b111, 32, jtag_data_t'(master)));
      quiet();
      env.models[0].bridge_tdo_unknown = 1'b0;
      jtag.idle(8);
      jtag.shift_dr(32, jtag_data_t'(master), mirror);

      ppr_log::check(
          master == pin_value || master == bridge_value, $sformatf(
          "GROUP holds %08h after pin %08h and bridge %08h", master, pin_value, bridge_value));
      ppr_log::check(mirror[31:0] == master, $sformatf(
                     "pin mirror %08h differs from the master copy %08h", mirror[31:0], master));
      if (master == bridge_value) outcomes[1]++;
      else if (master == pin_value) outcomes[0]++;
      model(0).apply_reg(IR_GROUP, jtag_data_t'(master));
    end
    ppr_log::note($sformatf(
                  "pin value stayed %0d times, bridge value %0d times", outcomes[0], outcomes[1]));
    ppr_log::check(outcomes[0] > 0 && outcomes[1] > 0,
                   "the offsets did not cover both orders of the two writes");
  endtask
endclass

// -----------------------------------------------------------------------------
// SCAN register written through the pin while a SCAN shifts
// -----------------------------------------------------------------------------
class ppr_test_reg_scan_in_flight extends ppr_test_tap_base;
  function new(string name);
    super.new(name);
    min_checks = 200;
  endfunction

  function ppr_pkt_scan layout_scan(int dev, bit [7:0] id, bit [3:0] icsu, int unsigned cycles);
    return ppr_pkt_scan::make(id, icsu, cycles, model(dev).frames_for(id, 1'b1, cycles));
  endfunction

  virtual task body();
    longint start;
    int unsigned count;
    send(chsel(0, 1, '{16'hFFFF}));
    send(chsel(0, 2, '{16'h0F0F}));
    quiet();

    // Interleave 2, round 40, D = 3 while a SCAN at the reset layout shifts
    send(layout_scan(0, 1, 4'b0111, 400));
    start = env.sbs[0].shifts_checked;
    while (env.sbs[0].shifts_checked < start + 16 * 50) @(posedge vif.ate_clk);
    pin_write(0, IR_SCAN, {13'd0, 13'd40, 2'd1, 4'd3});
    ppr_log::check(env.sbs[0].shifts_checked < start + 16 * 400,
                   "the SCAN ended before the register write");
    quiet();

    // Later SCANs use the new layout and divider
    count = responses(0);
    send(layout_scan(0, 1, 4'b0111, 37));
    send(layout_scan(0, 2, 4'b0011, 64));
    quiet();
    ppr_log::check(responses(0) == count + 2, "no SCANR in the layout written through the pin");

    // Back to the reset layout through the pin
    pin_write(0, IR_SCAN, 32'h0000_0002);
    quiet();
    send(layout_scan(0, 1, 4'b0111, 24));
    quiet();
    ppr_log::check(model(0).holds == 0, "error hold around the register writes");
  endtask
endclass

// -----------------------------------------------------------------------------
// The draft's interleave examples with the SCAN register set through the TAP
// -----------------------------------------------------------------------------
class ppr_test_interleave_regs extends ppr_test_tap_base;
  function new(string name);
    super.new(name);
    min_checks = 150;
  endfunction

  virtual function void setup_chains();
    super.setup_chains();
    env.banks[0].chains[0].resize(32);
    env.banks[0].chains[3].resize(33);
    env.banks[0].chains[0].randomize_cells();
    env.banks[0].chains[3].randomize_cells();
    env.models[0].sync_chains(env.banks[0]);
  endfunction

  // Three shifts at round size 4: slot j of round k is payload bit 4k + j
  task example(bit [15:0] select, int unsigned used);
    ppr_pkt_scan pkt;
    ppr_scan_sb sb = env.sbs[0];
    int unsigned prior[4];
    foreach (prior[j]) prior[j] = sb.shift_log[j].size();
    send(chsel(0, 1, '{select}));
    pkt = ppr_pkt_scan::make(1, 4'b0111, 3, 1);
    // Padding bits set to one, which the device must ignore
    pkt.cols[3] = 32'hFFFF_F000 | 32'(pkt.cols[3] & 32'h0000_0FFF);
    for (int k = 0; k < 3; k++) for (int j = used; j < 4; j++) pkt.set_bit(4 * k + j, 1'b1);
    send(pkt);
    quiet();
    for (int j = 0; j < used; j++) begin
      ppr_log::check(sb.shift_log[j].size() == prior[j] + 3, $sformatf(
                     "example %04b: channel %0d shifted %0d times",
                     select,
                     j + 1,
                     sb.shift_log[j].size() - prior[j]
                     ));
      for (int k = 0; k < 3 && prior[j] + k < sb.shift_log[j].size(); k++)
      ppr_log::check(
          sb.shift_log[j][prior[j]+k] == pkt.get_bit(4 * k + j), $sformatf(
          "example %04b: channel %0d shift %0d is not payload bit %0d", select, j + 1, k, 4 * k + j
          ));
    end
  endtask

  virtual task body();
    ppr_pkt_scan long_first;
    ppr_pkt_scan long_last;
    ppr_scan_sb  sb = env.sbs[0];
    sb.log_shifts = 1'b1;

    // Data size 4 is round size 4, interleave 1
    pin_write(0, IR_SCAN, {13'd0, 13'd4, 2'd0, 4'd2});
    quiet();
    example(16'b1111, 4);
    example(16'b0111, 3);

    // CH0 of 32 bits and CH3 of 33 at interleave 1 and round size 2
    pin_write(0, IR_SCAN, {13'd0, 13'd2, 2'd0, 4'd2});
    quiet();
    foreach (sb.shift_log[j]) sb.shift_log[j].delete();
    send(chsel(0, 1, '{16'h0009}));
    long_first = ppr_pkt_scan::make(1, 4'b0110, 32, 2);
    send(long_first);
    send(chsel(0, 1, '{16'h0008}));
    pin_write(0, IR_SCAN, {13'd0, 13'd0, 2'd0, 4'd2});
    long_last = ppr_pkt_scan::make(1, 4'b0011, 1, 1);
    long_last.cols[3] &= 32'h0000_0001;
    quiet();
    send(long_last);
    quiet();
    ppr_log::check(
        sb.shift_log[0].size() == 32 && sb.shift_log[3].size() == 33, $sformatf(
        "CH0/CH3 example: %0d and %0d shifts", sb.shift_log[0].size(), sb.shift_log[3].size()));
    if (sb.shift_log[0].size() == 32 && sb.shift_log[3].size() == 33) begin
      for (int k = 0; k < 32; k++) begin
        ppr_log::check(sb.shift_log[0][k] == long_first.get_bit(2 * k), $sformatf(
                       "CH0 shift %0d is not payload bit %0d", k, 2 * k));
        ppr_log::check(sb.shift_log[3][k] == long_first.get_bit(2 * k + 1), $sformatf(
                       "CH3 shift %0d is not payload bit %0d", k, 2 * k + 1));
      end
      ppr_log::check(sb.shift_log[3][32] == long_last.get_bit(0),
                     "CH3 last bit is not the low bit of the second SCAN");
      ppr_log::check(env.banks[0].shadow[3].same(env.banks[0].chains[3]),
                     "CH3 update did not latch all 33 bits");
    end
    ppr_log::check(model(0).holds == 0, "error hold in the interleave examples");
  endtask
endclass

// -----------------------------------------------------------------------------
// The same examples with TCK stopped in Run-Test/Idle after each write
// -----------------------------------------------------------------------------
class ppr_test_write_tck_stopped extends ppr_test_interleave_regs;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    env.jtag[0].post_idle = 0;
    super.body();
  endtask
endclass

// -----------------------------------------------------------------------------
// TAP resets during a shift: trst_n and RESET TRST, then RESET TMS
// -----------------------------------------------------------------------------
class ppr_test_tap_trst extends ppr_test_tap_base;
  localparam bit [31:0] CAPTURE_SET = {8'h00, 12'd2000, 4'd2, 6'd1, 2'd0};

  function new(string name);
    super.new(name);
    min_checks = 100;
  endfunction

  task set_registers(bit [1:0] ilv_log2);
    pin_write(0, IR_LINK, 16'h0003);
    pin_write(0, IR_SCAN, {13'd0, 13'd0, ilv_log2, 4'd2});
    pin_write(0, IR_GROUP, $urandom() | 32'h1);
    pin_write(0, IR_CAPTURE, CAPTURE_SET);
    pin_write(0, IR_COMPARE, 2'd1);
    quiet();
  endtask

  task check_registers(string what);
    for (int code = 2; code <= 5; code++) pin_check(0, code, what);
    pin_check(0, IR_COMPARE, what);
  endtask

  // IR is IDCODE again, so a DR scan without an IR scan reads it
  task check_idcode(string what);
    jtag_data_t captured;
    env.jtag[0].shift_dr(32, jtag_data_t'(CFG_BUILD.idcode), captured);
    ppr_log::check(captured[31:0] == CFG_BUILD.idcode, $sformatf(
                   "%s: DR scan read %08h, not IDCODE", what, captured[31:0]));
  endtask

  virtual task body();
    ppr_tb_jtag  jtag = env.jtag[0];
    jtag_data_t  captured;
    longint      start;
    int unsigned count;

    // trst_n in Shift-DR while a SCAN shifts
    set_registers(2'd1);
    send(chsel(0, 1, '{16'hFFFF}));
    quiet();
    send(ppr_pkt_scan::make(1, 4'b0111, 300, model(0).frames_for(1, 1'b1, 300)));
    start = env.sbs[0].shifts_checked;
    for (int i = 0; i < 20000 && env.sbs[0].shifts_checked < start + 16 * 20; i++)
      @(posedge vif.ate_clk);
    jtag.select(IR_SCAN);
    fork
      jtag.shift_dr(32, jtag_data_t'(32'h0000_0FFF), captured);
      begin
        #(12 * jtag.period_ps * 1ps);
        ppr_log::check(jtag.state == JTAG_SHIFT_DR, "trst_n missed Shift-DR");
        jtag.trst();
        model(0).test_reset();
      end
    join
    ppr_log::check(env.sbs[0].shifts_checked < start + 16 * 300, "the SCAN ended before trst_n");
    quiet();
    check_idcode("after trst_n");
    check_registers("after trst_n");
    send(scan(0, 1, 4'b0111, 40));
    quiet();

    // RESET TRST in a slow Shift-DR, with a SCAN queued behind it
    set_registers(2'd2);
    jtag.select(IR_GROUP);
    jtag.period_ps    = 200_000;
    jtag.check_tdo_en = 1'b0;
    jtag.tdo_en_errors = 0;
    count = responses(0);
    fork
      jtag.shift_dr(32, jtag_data_t'(32'hFFFF_0000), captured);
      begin
        #(4 * jtag.period_ps * 1ps);
        send(reset_pkt(RESET_TYPE_TRST));
        // Built for the reset layout, which applies at the RESET
        send(ppr_pkt_scan::make(1, 4'b0111, 30, ceil_div(30 * 16, COL_BITS)));
      end
    join
    jtag.period_ps    = TCK_PERIOD_PS;
    jtag.check_tdo_en = 1'b1;
    ppr_log::check(jtag.tdo_en_errors > 0, "RESET TRST did not end the shift");
    jtag.tap_reset();
    quiet();
    ppr_log::check(responses(0) == count + 2, "no RESETR and SCANR around the RESET TRST");
    check_idcode("after RESET TRST");
    check_registers("after RESET TRST");
    pin_write(0, IR_LINK, 16'h0000);
    quiet();
    ppr_log::check(model(0).holds == 0, "error hold around the TAP resets");
  endtask
endclass

// -----------------------------------------------------------------------------
// RESET TMS: the bridge returns to IDCODE, GROUP and the pin TAP stay
// -----------------------------------------------------------------------------
class ppr_test_bridge_reset_tms extends ppr_test_tap_trst;
  function new(string name);
    super.new(name);
    min_checks = 10;
  endfunction

  virtual task body();
    ppr_tb_jtag  jtag = env.jtag[0];
    jtag_data_t  captured;
    int unsigned count;
    pin_write(0, IR_GROUP, 32'hA5A5_0F0F);
    bridge_enable(0);
    count = responses(0);
    send(bridge_scan(0, 1'b1, 3'b111, IR_BITS, jtag_data_t'(IR_GROUP)));
    send(reset_pkt(RESET_TYPE_TMS));
    send(bridge_scan(0, 1'b0, 3'b111, 32, jtag_data_t'(32'h1234_5678)));
    quiet();
    ppr_log::check(responses(0) == count + 3, "SCANRs or RESETR missing around RESET TMS");
    jtag.shift_dr(32, jtag_data_t'(32'hA5A5_0F0F), captured);
    ppr_log::check(captured[31:0] == 32'hA5A5_0F0F, $sformatf(
                   "pin TAP read %08h after RESET TMS, not GROUP", captured[31:0]));
    pin_check(0, IR_GROUP, "after RESET TMS");
    ppr_log::check(model(0).holds == 0, "error hold around RESET TMS");
  endtask
endclass

// -----------------------------------------------------------------------------
// A TAP access as each reset ends: core, lane, func and tck
// -----------------------------------------------------------------------------
class ppr_test_tap_after_reset extends ppr_test_tap_base;
  function new(string name);
    super.new(name);
    min_checks = 100;
  endfunction

  function ppr_tx_item tx_packet(ppr_pkt pkt);
    ppr_tx_item item = new(TX_PACKET);
    item.pkt = pkt;
    return item;
  endfunction

  task traffic(int scans);
    send(chsel(0, 1, '{16'hFFFF}));
    for (int i = 0; i < scans; i++) send(scan(0, 1, 4'b0111, 256));
  endtask

  task wait_shifting(longint count);
    longint start = env.sbs[0].shifts_checked;
    for (int i = 0; i < 30000 && env.sbs[0].shifts_checked < start + count; i++)
      @(posedge vif.ate_clk);
    ppr_log::check(env.sbs[0].shifts_checked >= start + count, "the engine never started shifting");
  endtask

  task read_idcode(string what);
    jtag_data_t value;
    env.jtag[0].read_reg(IR_IDCODE, 32, value);
    ppr_log::check(value[31:0] == CFG_BUILD.idcode, $sformatf(
                   "IDCODE read %08h as the %s reset ends", value[31:0], what));
  endtask

  task check_registers(string what);
    for (int code = 2; code <= 5; code++) pin_check(0, code, what);
    pin_check(0, IR_COMPARE, what);
  endtask

  virtual task body();
    ppr_tb_jtag         jtag = env.jtag[0];
    realtime            t_assert;
    bit                 tdo;
    bit          [31:0] idcode;
    int unsigned        count;

    // Core reset, with every register at its reset value beforehand
    traffic(2);
    wait_shifting(300);
    env.ate.flush();
    while (env.ate.busy()) @(posedge vif.ate_clk);
    vif.core_rst_n[0] = 1'b0;
    env.mons[1].hold_lock = 1'b1;
    model(0).core_reset_begin();
    env.wait_cycles(40);
    @(posedge vif.ate_clk);
    shadow[0] = '{default: 16'h0000};
    #0.7ns;
    model(0).core_reset_end(env.banks[0]);
    vif.core_rst_n[0] = 1'b1;
    fork
      read_idcode("core");
      begin
        env.ate.send_item(tx_packet(config_pkt(16'h0001)), 1'b1);
        env.ate.send(target_pkt(16'h0001));
        env.wait_cycles(8);
        env.mons[1].hold_lock = 1'b0;
      end
    join
    quiet();
    check_registers("after the core reset");

    // Lane reset in mid-packet, GROUP and CAPTURE written beforehand
    pin_write(0, IR_GROUP, 32'h8000_0001);
    pin_write(0, IR_CAPTURE, {8'h00, 12'd1500, 4'd2, 6'd1, 2'd0});
    quiet();
    traffic(2);
    send(scan(0, 1, 4'b0010, 2048));
    wait_shifting(300);
    while (!env.ate.in_packet) @(posedge vif.ate_clk);
    t_assert = $realtime;
    vif.lane_rst_n[0] = 1'b0;
    env.mons[0].lose_lock();
    env.ate.abort_packet();
    env.ate.paused = 1'b1;
    env.ate.flush();
    env.wait_cycles(40);
    @(posedge vif.ate_clk);
    #0.7ns;
    vif.lane_rst_n[0] = 1'b1;
    read_idcode("lane");
    env.wait_cycles(256);
    model(0).lane_lost(t_assert, $realtime);
    env.models[0].error_word_allowance += 1;
    env.ate.paused = 1'b0;
    env.ate.send_bond();
    env.ate.send_link(LINK_CLEAR);
    quiet();
    check_registers("after the lane reset");

    // Functional clock reset with no capture pending
    vif.func_rst_n[0] = 1'b0;
    env.wait_cycles(40);
    #0.7ns;
    vif.func_rst_n[0] = 1'b1;
    read_idcode("func");
    check_registers("after the func reset");

    // trst_n in mid-traffic, then IDCODE on the first edges
    count = responses(0);
    traffic(2);
    wait_shifting(300);
    jtag.trst(5 * TCK_PERIOD_PS);
    model(0).test_reset();
    jtag.clock_tms(1'b0);
    jtag.clock_tms(1'b1);
    jtag.clock_tms(1'b0);
    jtag.clock_tms(1'b0);
    for (int i = 0; i < 32; i++) begin
      jtag.clock(i == 31, 1'b0, tdo);
      idcode[i] = tdo;
    end
    jtag.clock_tms(1'b1);
    jtag.clock_tms(1'b0);
    ppr_log::check(idcode == CFG_BUILD.idcode, $sformatf("IDCODE read %08h as trst_n ends", idcode
                   ));
    quiet();
    ppr_log::check(responses(0) == count + 3, "traffic lost across trst_n");
    check_registers("after trst_n");
  endtask
endclass

// -----------------------------------------------------------------------------
// STATUS counters and flags, each driven by its own error
// -----------------------------------------------------------------------------
class ppr_test_status_counters extends ppr_test_tap_base;
  int unsigned       crc_errors;
  int unsigned       format_errors;
  int unsigned       discards;
  int unsigned       align_losses;
  int unsigned       code_base;
  bit                hold;
  bit                timed_out;
  bit          [4:0] timeout_tile;

  function new(string name);
    super.new(name);
    min_checks = 100;
  endfunction

  function int unsigned saturated(int unsigned count);
    return count > 255 ? 255 : count;
  endfunction

  task check_status(string what, bit aligned = 1'b1);
    bit [63:0] status;
    int unsigned code_errors = env.mons[0].code_errors - code_base;
    read_status(0, status);
    ppr_log::check(status[7:0] == saturated(code_errors), $sformatf(
                   "%s: CODE_ERRORS %0d, expected %0d", what, status[7:0], saturated(code_errors)));
    ppr_log::check(status[15:8] == saturated(crc_errors), $sformatf(
                   "%s: CRC_ERRORS %0d, expected %0d", what, status[15:8], saturated(crc_errors)));
    ppr_log::check(
        status[23:16] == saturated(format_errors), $sformatf(
        "%s: FORMAT_ERRORS %0d, expected %0d", what, status[23:16], saturated(format_errors)));
    ppr_log::check(status[31:24] == saturated(discards), $sformatf(
                   "%s: DISCARDS %0d, expected %0d", what, status[31:24], saturated(discards)));
    ppr_log::check(
        status[39:32] == saturated(align_losses), $sformatf(
        "%s: ALIGN_LOSSES %0d, expected %0d", what, status[39:32], saturated(align_losses)));
    ppr_log::check(status[47:40] == 0, $sformatf("%s: OVERFLOWS %0d", what, status[47:40]));
    ppr_log::check(status[48] == hold, $sformatf("%s: ERROR_HOLD %b", what, status[48]));
    ppr_log::check(status[49] == aligned && status[60:57] == {3'b000, aligned}, $sformatf(
                   "%s: ALIGNED %b and LOCKED %b", what, status[49], status[60:57]));
    ppr_log::check(status[50] == 1'b0, $sformatf("%s: XOFF set on an idle link", what));
    ppr_log::check(status[51] == timed_out && (!timed_out || status[56:52] == timeout_tile),
                   $sformatf(
                   "%s: CAPTURE_TIMEOUT %b TIMEOUT_TILE %0d", what, status[51], status[56:52]));
  endtask

  task clear();
    env.ate.send_link(LINK_CLEAR);
    quiet();
    hold = 1'b0;
  endtask

  task crc_error();
    env.ate.send(reset_pkt(RESET_TYPE_TMS), 32'h0000_0100);
    crc_errors++;
  endtask

  task format_error();
    send(reset_pkt(16'h0002));
    format_errors++;
  endtask

  task code_error();
    env.lanes[0][0].flip_bit(env.lanes[0][0].offset_bits);
    env.wait_cycles(20);
  endtask

  task discard();
    ppr_pkt_reset pkt = new(RSP_RESETR, RESET_TYPE_TMS);
    send(pkt);
    if (!CFG_BUILD.has_forward) discards++;
  endtask

  task lane_loss(bit read_during);
    realtime t_assert = $realtime;
    vif.lane_rst_n[0] = 1'b0;
    env.mons[0].lose_lock();
    env.ate.paused = 1'b1;
    env.wait_cycles(40);
    align_losses++;
    hold = 1'b1;
    if (read_during) check_status("lane in reset", 1'b0);
    @(posedge vif.ate_clk);
    #0.7ns;
    vif.lane_rst_n[0] = 1'b1;
    env.wait_cycles(256);
    model(0).lane_lost(t_assert, $realtime);
    env.models[0].error_word_allowance += 1;
    env.ate.paused = 1'b0;
    env.ate.send_bond();
    clear();
  endtask

  virtual task body();
    env.noisy_links[0] = 1'b1;
    code_base = env.mons[0].code_errors;
    check_status("after reset");

    // CRC and E column
    crc_error();
    quiet();
    hold = 1'b1;
    check_status("after a CRC error");
    clear();
    env.ate.send(ppr_pkt_scan::make(1, 4'b0010, 32, 1), 0, 3);
    crc_errors++;
    clear();
    check_status("after an E column");

    // Format and layout errors
    format_error();
    clear();
    send(scan(0, 3, 4'b0010, 8));
    format_errors++;
    clear();
    check_status("after a format and a layout error");

    // Code errors on IDLE blocks, discards and lane resets
    repeat (12) code_error();
    quiet();
    repeat (5) discard();
    quiet();
    check_status("after code errors and forwarded packets");
    lane_loss(1'b1);
    lane_loss(1'b0);
    check_status("after two lane resets");

    // Saturation at 255
    repeat (260) begin
      crc_error();
      env.ate.send_link(LINK_CLEAR);
      format_error();
      env.ate.send_link(LINK_CLEAR);
      discard();
    end
    quiet();
    repeat (260) code_error();
    quiet();
    check_status("after 260 errors of each kind");
  endtask
endclass

// -----------------------------------------------------------------------------
// CAPTURE_TIMEOUT and TIMEOUT_TILE after a starved capture on tile 5
// -----------------------------------------------------------------------------
class ppr_test_status_timeout extends ppr_test_status_counters;
  function new(string name);
    super.new(name);
    min_checks = 40;
  endfunction

  virtual task body();
    int unsigned words;
    code_base = env.mons[0].code_errors;
    send(chsel(0, 5, '{16'h0003}));
    quiet();
    vif.func_stop[0] = 1'b1;
    if (CFG_BUILD.has_capture) env.models[0].capture_timeouts++;
    words = env.mons[1].error_words;
    send(scan(0, 5, 4'b0111, 8));

    // Keep the clock stopped until the ERROR word. The output goes quiet long
    // before TIMEOUT runs out, and a clock released earlier completes the capture.
    if (CFG_BUILD.has_capture)
      for (int i = 0; i < 20000 && env.mons[1].error_words == words; i++) @(posedge vif.ate_clk);
    quiet();
    vif.func_stop[0]               = 1'b0;
    env.models[0].capture_timeouts = 0;
    hold                           = CFG_BUILD.has_capture;
    timed_out                      = CFG_BUILD.has_capture;
    timeout_tile                   = 5'd4;
    check_status("after a starved capture");
    clear();
    send(scan(0, 5, 4'b0111, 8));
    quiet();
    check_status("after CLEAR and a good capture");
  endtask
endclass

// -----------------------------------------------------------------------------
// Every interleave with natural, exact, padded and too small round sizes
// -----------------------------------------------------------------------------
class ppr_test_layout_sweep extends ppr_test_tap_base;
  function new(string name);
    super.new(name);
    min_checks = 100;
  endfunction

  // A round below N x I is a layout error, which holds the device until CLEAR
  task one_layout(int unsigned ilv_log2, int unsigned round, int unsigned cycles);
    ppr_ref_device model = env.models[0];
    int unsigned   count = responses(0);
    int unsigned   holds = model.holds;
    int unsigned   scans = model.scans_executed;
    bit            ok;
    string         what;
    ppr_pkt_scan   pkt;

    pin_write(0, IR_SCAN, {13'd0, 13'(round), 2'(ilv_log2), 4'd2});
    quiet();
    ok   = model.layout_ok(1);
    what = $sformatf("interleave %0d round %0d", model.ilv(), round);
    pkt  = ppr_pkt_scan::make(1, 4'b0111, cycles, model.frames_for(1, 1'b1, cycles));
    send(pkt);
    quiet();
    ppr_log::check(model.scans_executed == scans + ok && model.holds == holds + !ok, $sformatf(
                   "%s: the model executed %0d and held %0d",
                   what,
                   model.scans_executed - scans,
                   model.holds - holds
                   ));
    ppr_log::check(responses(0) == count + ok, $sformatf(
                   "%s: %0d responses, expected %0d", what, responses(0) - count, ok));
    if (!ok) begin
      env.ate.send_link(LINK_CLEAR);
      quiet();
    end
  endtask

  virtual task body();
    int unsigned n = 3;
    send(chsel(0, 1, '{16'h0085}));
    quiet();
    for (int unsigned l = 0; l < 4; l++) begin
      int unsigned i = 1 << l;
      one_layout(l, 0, 5 + 3 * l);
      one_layout(l, n * i, 9 + l);
      one_layout(l, n * i + 5, 6 + 2 * l);
      one_layout(l, n * i - 1, 7);
    end
    pin_write(0, IR_SCAN, {13'd0, 13'd0, 2'd0, 4'd2});
    quiet();
  endtask
endclass

// -----------------------------------------------------------------------------
// Framing errors one by one, each failing an acted-on packet
// -----------------------------------------------------------------------------
class ppr_test_framing_errors extends ppr_test_status_counters;
  function new(string name);
    super.new(name);
    min_checks = 60;
  endfunction

  // Columns of a packet from S to its CRC, without the T
  function void body_cols(ppr_pkt pkt, ref col_t cols[$]);
    pkt.link_columns(cols);
    void'(cols.pop_back());
  endfunction

  // The columns start at column 0 of a word, so that an even index opens a block
  function void send_cols(col_t cols[$]);
    ppr_tx_item item = new(TX_PACKET);
    item.raw       = cols;
    item.start_col = 0;
    env.ate.send_item(item);
  endfunction

  // One failed packet: error hold, one ERROR word, and one more FORMAT_ERRORS,
  // or CRC_ERRORS for a column that stands in place of payload
  task one_case(string what, col_t cols[$], bit payload_column = 1'b0);
    int unsigned holds = env.models[0].holds;
    int unsigned words = env.mons[1].error_words;
    int unsigned count = responses(0);
    send_cols(cols);
    quiet();
    if (payload_column) crc_errors++;
    else format_errors++;
    hold = 1'b1;
    ppr_log::check(env.models[0].holds == holds + 1, $sformatf(
                   "%s: the model did not enter error hold", what));
    ppr_log::check(env.mons[1].error_words == words + 1, $sformatf(
                   "%s: %0d ERROR words", what, env.mons[1].error_words - words));
    ppr_log::check(responses(0) == count, $sformatf("%s: a response left in error hold", what));
    check_status(what);
    clear();

    // CLEAR ends the hold
    send(scan(0, 1, 4'b0111, 6));
    quiet();
    ppr_log::check(responses(0) == count + 1, $sformatf("%s: no SCANR after CLEAR", what));
    check_status({what, " and CLEAR"});
  endtask

  virtual task body();
    col_t cols [$];
    col_t inner[$];
    code_base = env.mons[0].code_errors;
    send(chsel(0, 1, '{16'h0003}));
    quiet();
    check_status("after reset");

    // P in place of payload column 5, the second column of its block
    body_cols(scan(0, 1, 4'b0010, 200), cols);
    cols[5] = make_col(COL_P, COL_DATA_P);
    one_case("P inside packet", cols, 1'b1);

    // A second S 2 columns after the first is rejected, and the packet runs on
    body_cols(scan(0, 1, 4'b0010, 200), cols);
    body_cols(reset_pkt(RESET_TYPE_TMS), inner);
    cols[2] = inner[0];
    one_case("S too close", cols);

    // An accepted S ends the open packet without a T, and the packet that
    // it starts arrives in error hold
    body_cols(scan(0, 1, 4'b0010, 200), cols);
    cols = cols[0:9];
    body_cols(scan(0, 1, 4'b0011, 64), inner);
    cols = {cols, inner};
    one_case("S inside packet", cols);

    // 1,100 columns from S to T
    body_cols(ppr_pkt_scan::make(1, 4'b0010, 64, 1095), cols);
    one_case("too long", cols);
  endtask
endclass

// -----------------------------------------------------------------------------
// RX buffer overflow: the ATE ignores XOFF while the device holds its responses
// -----------------------------------------------------------------------------
class ppr_test_status_overflow extends ppr_test_status_counters;
  function new(string name);
    super.new(name);
    min_checks = 40;
  endfunction

  task wait_silent(int unsigned cycles);
    int unsigned     still;
    longint unsigned last = env.mons[1].packets;
    for (int i = 0; i < 200000 && still < cycles; i++) begin
      @(posedge vif.ate_clk);
      if (env.mons[1].packets != last) begin
        last  = env.mons[1].packets;
        still = 0;
      end else begin
        still++;
      end
    end
  endtask

  virtual task body();
    bit [15:0] entries[$];
    bit [63:0] status;
    code_base = env.mons[0].code_errors;
    all_groups(NUM_GROUPS, entries);
    send(chsel(0, 1, entries));
    quiet();

    // 1,024-frame SCANs behind an XOFF that the ATE itself ignores
    env.ate.obey_xoff = 1'b0;
    env.ate.inject_link(LINK_XOFF);
    model(0).ignore_begin();
    repeat (24) send(scan(0, SCAN_ID_ALL, 4'b0010, 64));
    while (env.ate.busy()) @(posedge vif.ate_clk);
    env.wait_cycles(2000);
    read_status(0, status);
    ppr_log::check(status[47:40] >= 1, "no RX buffer overflow counted");
    ppr_log::check(status[50], "XOFF clear with the RX buffer full");

    // Error hold starts once the executor reaches the FAIL marker
    env.ate.inject_link(LINK_XON);
    wait_silent(3000);
    read_status(0, status);
    ppr_log::check(status[48], "no error hold after the overflow");

    // CLEAR, then the device answers again
    env.ate.send_link(LINK_CLEAR);
    wait_silent(1000);
    model(0).ignore_end(env.banks[0]);
    env.models[0].error_word_allowance += 1;
    env.ate.obey_xoff = 1'b1;
    send(scan(0, 1, 4'b0111, 8));
    quiet();
    ppr_log::check(model(0).responses_seen > 0, "no SCANR after the overflow and CLEAR");
    read_status(0, status);
    ppr_log::check(!status[48] && !status[50], $sformatf(
                   "ERROR_HOLD %b and XOFF %b after CLEAR", status[48], status[50]));
    ppr_log::note($sformatf("%0d RX buffer overflows counted", status[47:40]));
  endtask
endclass
