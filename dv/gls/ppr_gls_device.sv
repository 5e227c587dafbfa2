// =============================================================================
// ppr_gls_device.sv : netlist of the block with its reset checks
// =============================================================================
module ppr_gls_device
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

  ppr_hstap u_netlist (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .rx_clk          (rx_clk),
      .rx_rst_n        (rx_rst_n),
      .rx_data         (rx_data),
      .tx_data         (tx_data),
      .func_clk        (func_clk),
      .func_rst_n      (func_rst_n),
      .tck             (tck),
      .tms             (tms),
      .tdi             (tdi),
      .trst_n          (trst_n),
      .tdo             (tdo),
      .tdo_en          (tdo_en),
      .chan_clk        (chan_clk),
      .chan_scan_in    (chan_scan_in),
      .chan_scan_out   (chan_scan_out),
      .tile_scan_en    (tile_scan_en),
      .tile_scan_update(tile_scan_update)
  );

  // ---------------------------------------------------------------------------
  // Flop outputs of the netlist
  // ---------------------------------------------------------------------------
  // The list is written from the netlist before the run. It sets RESET_FLOPS
  // and DATA_FLOPS and drives reset_flop_q and data_flop_q, in the order of
  // the names in the file given by +GLS_FLOPS. The reset flops are the control
  // flops, those with a reset outside the data registers of the list.
  `include "ppr_gls_flops.svh"

  // ---------------------------------------------------------------------------
  // Reset watch
  // ---------------------------------------------------------------------------
  // The check starts once every reset input has been low and the core reset
  // has been high for SETTLE_CYCLES core cycles. From then on every control
  // flop and every control output must be known every CHECK_CYCLES core
  // cycles. A domain still held in reset passes, because its flops are cleared
  // without a clock.
  localparam int unsigned SETTLE_CYCLES = 64;
  localparam int unsigned CHECK_CYCLES = 256;
  localparam int unsigned RESET_INPUTS = 1 + NUM_LANES + NUM_GROUPS + 1;

  logic            [RESET_INPUTS-1:0] reset_in;
  logic            [RESET_INPUTS-1:0] reset_seen;
  int unsigned                        settle_count;
  int unsigned                        check_count;
  int unsigned                        checks_done;
  longint unsigned                    core_edges;

  assign reset_in = {core_rst_n, rx_rst_n, func_rst_n, trst_n};

  initial reset_seen = '0;

  always @(reset_in) begin
    for (int index = 0; index < RESET_INPUTS; index++) begin
      if (reset_in[index] === 1'b0) reset_seen[index] = 1'b1;
    end
  end

  always @(posedge core_clk) core_edges++;

  always @(posedge core_clk) begin
    if (!(&reset_seen) || core_rst_n !== 1'b1) begin
      settle_count <= 0;
      check_count  <= 0;
    end else if (settle_count < SETTLE_CYCLES) begin
      settle_count <= settle_count + 1;
    end else if (check_count == 0) begin
      check_known("after reset");
      check_count <= CHECK_CYCLES - 1;
    end else begin
      check_count <= check_count - 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Known checks
  // ---------------------------------------------------------------------------
  function automatic void check_known(string when);
    int unsigned unknown;
    string       control;

    checks_done++;
    unknown = count_unknown(reset_flop_q);
    ppr_log::check(unknown == 0, $sformatf(
                   "netlist %m: %0d of %0d control flops unknown %s", unknown, RESET_FLOPS, when));
    if (unknown != 0) name_unknown();

    control = "";
    if ($isunknown(tx_data)) control = {control, " tx_data"};
    if ($isunknown(tdo_en)) control = {control, " tdo_en"};
    if ($isunknown(chan_clk)) control = {control, " chan_clk"};
    if ($isunknown(tile_scan_en)) control = {control, " tile_scan_en"};
    if ($isunknown(tile_scan_update)) control = {control, " tile_scan_update"};
    ppr_log::check(control == "", $sformatf("netlist %m: unknown outputs %s:%s", when, control));
  endfunction

  function automatic int unsigned count_unknown(logic [RESET_FLOPS-1:0] bits);
    int unsigned count = 0;
    foreach (bits[index]) if ($isunknown(bits[index])) count++;
    return count;
  endfunction

  // The names are read only on a failure, to keep them out of the build. The
  // first 20 go to the log, and all of them to the file of +GLS_UNKNOWN.
  function automatic void name_unknown();
    string path;
    string name;
    int    names;
    int    unknown_file;
    int    shown = 0;

    if (!$value$plusargs("GLS_FLOPS=%s", path)) return;
    names = $fopen(path, "r");
    if (names == 0) return;
    unknown_file = $value$plusargs("GLS_UNKNOWN=%s", path) ? $fopen(path, "w") : 0;
    for (int index = 0; index < RESET_FLOPS; index++) begin
      if ($fgets(name, names) == 0) break;
      if ($isunknown(reset_flop_q[index])) begin
        if (shown < 20)
          ppr_log::note($sformatf("netlist %m: unknown flop %s", name.substr(0, name.len() - 2)));
        if (unknown_file != 0) $fwrite(unknown_file, "%s", name);
        shown++;
      end
    end
    $fclose(names);
    if (unknown_file != 0) $fclose(unknown_file);
  endfunction

  // The run must reach the check at least once, and the flops are checked once
  // more at the end. A failure found here comes after the verdict of the test,
  // so it prints its own.
  final begin
    automatic int unsigned data_unknown = 0;
    automatic int unsigned errors_before = ppr_log::errors;

    if (core_edges == 0) begin
      $display("netlist %m: core clock never ran, device not checked");
    end else if (checks_done == 0) begin
      $display("TEST FAILED netlist %m: the reset check never ran, reset inputs seen low %b",
               reset_seen);
    end else begin
      check_known("at the end");
      if (ppr_log::errors != errors_before) $display("TEST FAILED netlist %m: unknown at the end");
    end
    foreach (data_flop_q[index]) if ($isunknown(data_flop_q[index])) data_unknown++;
    $display("netlist %m: %0d control flops checked at %0d checks", RESET_FLOPS, checks_done);
    $display("netlist %m: %0d of %0d data flops unknown at the end", data_unknown, DATA_FLOPS);
  end

endmodule
