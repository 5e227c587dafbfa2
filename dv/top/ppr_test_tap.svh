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
    string       port_file;
    int          port;
    int          command;
    bit          quit;
    bit          tck_seen;
    tap_state_e  state = TAP_RESET;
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
            ppr_log::check(vif.tdo_en[0] === (state inside {TAP_SHIFT_DR, TAP_SHIFT_IR}),
                           $sformatf("tdo_en is %b in %s", vif.tdo_en[0], state.name()));
            state = tap_next(state, pins[1]);
            edges++;
          end
          tck_seen       = pins[2];
          vif.tck[0]     = pins[2];
          vif.tms[0]     = pins[1];
          vif.tdi[0]     = pins[0];
          #(jtag.period_ps / 2 * 1ps);
        end
        "R": void'(ppr_bitbang_send(vif.tdo[0] === 1'b1 ? "1" : "0"));
        "r", "s", "t", "u": begin
          vif.trst_n[0] = !(command inside {"t", "u"});
          if (!vif.trst_n[0]) state = TAP_RESET;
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
  endtask
endclass
