// =============================================================================
// tb.sv : length limit through framer, ingress and forwarder
// =============================================================================
`timescale 1ns / 1ps

module tb;
  import ppr_pkg::*;

  import "DPI-C" function int unsigned ppr_crc32_col(
    input int unsigned crc,
    input int unsigned col,
    input int          n
  );

  localparam int unsigned MAX_PACKET_COLS = 1032;
  localparam int unsigned START_SPACING = 8;
  localparam int unsigned DRAIN_CYCLES = 60;
  localparam int unsigned ROUNDS = 6;
  localparam logic [15:0] OWN_ID = 16'h0A05;
  localparam logic [15:0] OTHER_ID = 16'h0BBB;
  localparam int unsigned NUM_BUILDS = 2;
  localparam int unsigned LEAN = 1;
  localparam ppr_cfg_t BUILD_CFG[NUM_BUILDS] = '{CFG_DEFAULT, CFG_LEAN};

  // ---------------------------------------------------------------------------
  // Clock, reset and the two builds
  // ---------------------------------------------------------------------------
  logic     clk = 1'b0;
  logic     rst_n = 1'b0;
  wstream_t ws;

  always #1.28 clk = ~clk;

  logic      [NUM_BUILDS-1:0]      frame_error;
  logic      [NUM_BUILDS-1:0]      crc_error;
  fwd_word_t [NUM_BUILDS-1:0]      fwd;
  logic      [NUM_BUILDS-1:0]      rec_wr_valid;
  rec_wr_t   [NUM_BUILDS-1:0]      rec_wr;
  verdict_t  [NUM_BUILDS-1:0]      verdict;
  logic      [NUM_BUILDS-1:0][1:0] error_words;
  logic      [NUM_BUILDS-1:0]      selected;
  logic      [NUM_BUILDS-1:0]      out_valid;
  fwd_out_t  [NUM_BUILDS-1:0]      out;
  logic      [NUM_BUILDS-1:0]      discard;

  for (genvar b = 0; b < NUM_BUILDS; b++) begin : g_build
    frm_t        frm;
    logic [ 1:0] frm_stray;
    logic        frm_loss;
    logic [ 1:0] format_errors;
    logic        good_record;
    logic        clear_seen;
    logic [15:0] target_id;
    logic [ 8:0] fifo_free;

    ppr_framer #(
        .CFG(BUILD_CFG[b])
    ) u_framer (
        .core_clk   (clk),
        .core_rst_n (rst_n),
        .ws         (ws),
        .ws_break   (1'b0),
        .ws_loss    (1'b0),
        .frm        (frm),
        .frm_stray  (frm_stray),
        .frm_loss   (frm_loss),
        .crc_error  (crc_error[b]),
        .frame_error(frame_error[b])
    );

    ppr_cmd_ingress #(
        .CFG(BUILD_CFG[b])
    ) u_ingress (
        .core_clk       (clk),
        .core_rst_n     (rst_n),
        .frm            (frm),
        .frm_stray      (frm_stray),
        .frm_loss       (frm_loss),
        .fwd            (fwd[b]),
        .rec_wr_valid   (rec_wr_valid[b]),
        .rec_wr         (rec_wr[b]),
        .verdict        (verdict[b]),
        .buffer_overflow(1'b0),
        .error_words    (error_words[b]),
        .format_errors  (format_errors),
        .good_record    (good_record),
        .hold_set       (1'b0),
        .clear_seen     (clear_seen),
        .selected       (selected[b]),
        .target_id      (target_id)
    );

    ppr_forward #(
        .CFG(BUILD_CFG[b])
    ) u_forward (
        .core_clk  (clk),
        .core_rst_n(rst_n),
        .fwd_in    (fwd[b]),
        .out_valid (out_valid[b]),
        .out       (out[b]),
        .out_ready (1'b1),
        .fifo_free (fifo_free),
        .discard   (discard[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Counts at the outputs
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned frame_errors;
    int unsigned crc_errors;
    int unsigned record_cols;
    int unsigned good_verdicts;
    int unsigned fail_verdicts;
    int unsigned drop_verdicts;
    int unsigned error_words;
    int unsigned discards;
    int unsigned marked_cols;
  } counts_t;

  counts_t     counts     [NUM_BUILDS];
  col_t        sent_cols  [NUM_BUILDS] [$];
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_BUILDS; b++) begin
        counts[b].frame_errors += int'(frame_error[b]);
        counts[b].crc_errors += int'(crc_error[b]);
        counts[b].error_words += int'(error_words[b]);
        counts[b].discards += int'(discard[b]);
        if (rec_wr_valid[b]) counts[b].record_cols += $countones(rec_wr[b].col_valid);
        counts[b].marked_cols += $countones(fwd[b].fwd);
        for (int r = 0; r < 2; r++) begin
          if (verdict[b].valid[r]) begin
            case (verdict[b].kind[r])
              VERDICT_GOOD: counts[b].good_verdicts++;
              VERDICT_FAIL: counts[b].fail_verdicts++;
              default:      counts[b].drop_verdicts++;
            endcase
          end
        end
        if (out_valid[b] && out[b].valid) begin
          for (int c = 0; c < WORD_COLS; c++) begin
            if (out[b].word[c].kind != COL_P) sent_cols[b].push_back(out[b].word[c]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  col_t in_cols[$];
  col_t packet_cols[$];

  function automatic col_t make_col(col_kind_e kind, logic [31:0] data);
    col_t col;
    col.kind = kind;
    col.data = data;
    return col;
  endfunction

  // A packet of len columns from S to T with a good CRC
  function automatic void make_packet(logic [7:0] code, logic [15:0] field, int unsigned len);
    int unsigned crc = 0;
    logic [31:0] data = {field[7:0], field[15:8], code, CHAR_SOP};
    packet_cols.delete();
    packet_cols.push_back(make_col(COL_S, data));
    crc = ppr_crc32_col(crc, data, 4);
    for (int unsigned i = 0; i + 3 < len; i++) begin
      data = $urandom();
      crc  = ppr_crc32_col(crc, data, 4);
      packet_cols.push_back(make_col(COL_D, data));
    end
    packet_cols.push_back(make_col(COL_D, crc));
    packet_cols.push_back(make_col(COL_T, COL_DATA_T));
  endfunction

  // Drive the packet after fill that keeps the start spacing, then let the
  // pipelines drain
  task automatic send_packet(logic [7:0] code, logic [15:0] field, int unsigned len);
    make_packet(code, field, len);
    repeat (START_SPACING + $urandom_range(7)) in_cols.push_back(make_col(COL_P, COL_DATA_P));
    foreach (packet_cols[i]) in_cols.push_back(packet_cols[i]);
    while (in_cols.size() % WORD_COLS != 0) in_cols.push_back(make_col(COL_P, COL_DATA_P));
    while (in_cols.size() != 0) begin
      @(negedge clk);
      ws.valid = $urandom_range(9) != 0;
      ws.evt   = LINK_NONE;
      if (ws.valid) begin
        for (int c = 0; c < WORD_COLS; c++) ws.word[c] = in_cols.pop_front();
      end
    end
    @(negedge clk);
    ws = '0;
    repeat (DRAIN_CYCLES) @(negedge clk);
  endtask

  // CLEAR between words ends the error hold
  task automatic send_clear();
    @(negedge clk);
    ws.evt = LINK_CLEAR;
    @(negedge clk);
    ws = '0;
    repeat (DRAIN_CYCLES) @(negedge clk);
  endtask

  function automatic void clear_counts();
    for (int b = 0; b < NUM_BUILDS; b++) begin
      counts[b] = '{default: 0};
      sent_cols[b].delete();
    end
  endfunction

  function automatic int unsigned long_length(int unsigned round);
    case (round)
      0:       return MAX_PACKET_COLS + 1;
      1:       return MAX_PACKET_COLS + 2;
      default: return $urandom_range(4 * MAX_PACKET_COLS, MAX_PACKET_COLS + 3);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one packet
  // ---------------------------------------------------------------------------
  // A forwarded packet leaves whole in the default build and is discarded
  // whole in the lean one, with one framing error and no record.
  function automatic void check_forwarded(string what, int unsigned len, bit recorded);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      string where = $sformatf(
          "%s of %0d columns, %s build", what, len, b == LEAN ? "lean" : "default"
      );
      check(counts[b].frame_errors == 1 && counts[b].crc_errors == 0, $sformatf(
            "%s: %0d framing and %0d CRC errors, expected 1 and 0",
            where,
            counts[b].frame_errors,
            counts[b].crc_errors
            ));
      check(counts[b].marked_cols == len, $sformatf(
            "%s: %0d columns marked for forwarding", where, counts[b].marked_cols));
      check(
          counts[b].error_words == 0 && counts[b].fail_verdicts == 0 && counts[b].good_verdicts == 0,
          $sformatf("%s: ERROR word or verdict", where));
      if (recorded) begin
        check(counts[b].drop_verdicts == 1 && counts[b].record_cols <= MAX_PACKET_COLS, $sformatf(
              "%s: %0d drop verdicts and %0d record columns",
              where,
              counts[b].drop_verdicts,
              counts[b].record_cols
              ));
      end else begin
        check(counts[b].drop_verdicts == 0 && counts[b].record_cols == 0, $sformatf(
              "%s: a record was written", where));
      end
      if (b == LEAN) begin
        check(
            counts[b].discards == 1 && sent_cols[b].size() == 0, $sformatf(
            "%s: %0d discards and %0d columns sent", where, counts[b].discards, sent_cols[b].size()
            ));
      end else begin
        check(counts[b].discards == 0 && sent_cols[b].size() == len, $sformatf(
              "%s: %0d columns sent", where, sent_cols[b].size()));
        for (int unsigned i = 0; i < sent_cols[b].size() && i < len; i++) begin
          if (sent_cols[b][i] != packet_cols[i]) begin
            check(0, $sformatf("%s: column %0d differs", where, i));
            break;
          end
        end
      end
    end
  endfunction

  // An acted-on packet ends as failed at its 1,033rd column
  function automatic void check_acted(int unsigned len);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      string where = $sformatf(
          "acted-on SCAN of %0d columns, %s build", len, b == LEAN ? "lean" : "default"
      );
      check(
          counts[b].frame_errors == 1 && counts[b].crc_errors == 0, $sformatf(
          "%s: %0d framing and %0d CRC errors", where, counts[b].frame_errors, counts[b].crc_errors
          ));
      check(counts[b].fail_verdicts == 1 && counts[b].error_words == 1, $sformatf(
            "%s: %0d fail verdicts and %0d ERROR words",
            where,
            counts[b].fail_verdicts,
            counts[b].error_words
            ));
      check(counts[b].record_cols != 0 && counts[b].record_cols <= MAX_PACKET_COLS, $sformatf(
            "%s: %0d record columns, at most %0d expected",
            where,
            counts[b].record_cols,
            MAX_PACKET_COLS
            ));
      check(counts[b].marked_cols == 0 && sent_cols[b].size() == 0 && counts[b].discards == 0,
            $sformatf("%s: forwarded", where));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    ws = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // CONFIG takes the ID and deselects the device
    send_packet(CMD_CONFIG, OWN_ID, 3);
    check(selected == '0, "selected after CONFIG");

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      automatic int unsigned len = long_length(round);

      // Forwarded: a SCAN for another device, a response, and a TARGET of the
      // own ID, which is also acted on and fails quietly while deselected
      clear_counts();
      send_packet(CMD_SCAN, 16'h0201, len);
      check_forwarded("forwarded SCAN", len, 0);
      clear_counts();
      send_packet(RSP_SCANR, 16'h0201, len);
      check_forwarded("forwarded SCANR", len, 0);
      clear_counts();
      send_packet(CMD_TARGET, OWN_ID, len);
      check_forwarded("TARGET of the own ID", len, 1);
      check(selected == '0, "selected by a failed TARGET");

      // Acted on: select the device, then a SCAN for it
      send_packet(CMD_TARGET, OWN_ID, 3);
      check(selected == '1, "not selected after TARGET of the own ID");
      clear_counts();
      send_packet(CMD_SCAN, 16'h0201, len);
      check_acted(len);

      // The next packet is acted on, then the device is deselected again
      send_clear();
      clear_counts();
      send_packet(CMD_TARGET, OTHER_ID, 3);
      for (int b = 0; b < NUM_BUILDS; b++) begin
        check(counts[b].good_verdicts == 1 && counts[b].frame_errors == 0, $sformatf(
              "round %0d, build %0d: TARGET after the long packet not taken", round, b));
      end
      check(selected == '0, "still selected after TARGET of another ID");
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
