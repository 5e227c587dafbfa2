// =============================================================================
// tap_reset_formal.sv : pin write queue against a TAP reset at any instant
// =============================================================================
module tap_reset_formal
  import ppr_pkg::*;
(
    (* gclk *) input logic gclk,
               input logic tck,
               input logic core_clk,
               input logic core_rst_n,
               input logic trst_n,
               input logic tms,
               input logic tdi,
               input logic reg_apply_grant
);

  // ---------------------------------------------------------------------------
  // Pin TAP and register file
  // ---------------------------------------------------------------------------
  logic                         tdo;
  logic                         tdo_en;
  logic                         tap_rst_n;
  logic                         snap_hold;
  logic                         pin_wr_valid;
  reg_wr_t                      pin_wr;
  reg_words_t                   pin_words;
  regs_t                        regs;
  reg_words_t                   words;
  logic                         compare_clear;
  logic                         reg_apply_req;
  logic       [STATUS_BITS-1:0] status_snap;
  cmp_snap_t                    compare_snap;

  ppr_tap #(
      .CFG(CFG_DEFAULT)
  ) u_tap (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .tap_reset_valid(1'b0),
      .tap_reset_trst (1'b0),
      .tck            (tck),
      .trst_n         (trst_n),
      .tms            (tms),
      .tdi            (tdi),
      .tdo            (tdo),
      .tdo_en         (tdo_en),
      .words          (pin_words),
      .status         ('0),
      .compare        ('0),
      .tap_rst_n      (tap_rst_n),
      .snap_hold      (snap_hold),
      .wr_valid       (pin_wr_valid),
      .wr             (pin_wr)
  );

  ppr_regs u_regs (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .tck            (tck),
      .tap_rst_n      (tap_rst_n),
      .trst_n         (trst_n),
      .trst_request   (1'b0),
      .pin_wr_valid   (pin_wr_valid),
      .pin_wr         (pin_wr),
      .snap_hold      (snap_hold),
      .pin_words      (pin_words),
      .bridge_wr_valid(1'b0),
      .bridge_wr      ('0),
      .regs           (regs),
      .words          (words),
      .compare_clear  (compare_clear),
      .reg_apply_req  (reg_apply_req),
      .reg_apply_grant(reg_apply_grant),
      .status         ('0),
      .cmp_fail       ('0),
      .cmp_first_fail ('0),
      .status_snap    (status_snap),
      .compare_snap   (compare_snap)
  );

  // ---------------------------------------------------------------------------
  // Written values
  // ---------------------------------------------------------------------------
  // Each register is only ever written with its own pattern, which differs
  // from its reset value, so an entry put together from two writes, or from a
  // write and a stale slot, shows as a value that is not its register's.
  function automatic logic [REG_WORD_BITS-1:0] pattern(reg_sel_e sel);
    unique case (sel)
      REG_LINK:    return 32'h0000_0002;
      REG_SCAN:    return 32'h0005_A5A5;
      REG_GROUP:   return 32'hA5A5_A5A5;
      REG_CAPTURE: return 32'h005A_5A5A;
      REG_COMPARE: return 32'h0000_0001;
      default:     return '0;
    endcase
  endfunction

  function automatic logic writable(reg_sel_e sel);
    return 32'(sel) < NUM_WREGS;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocks and inputs
  // ---------------------------------------------------------------------------
  // TCK holds each level for at least two steps and TMS and TDI change only
  // on its rising edge, so only the TAP reset, which may fall or rise at any
  // step, meets a TCK edge. A flop sampling a value that changed in the step
  // before its edge takes the old or the new value of each bit, as chosen by
  // the prover (race_map.v).
  logic init_q = 1'b1;
  logic tck_q;
  logic tck_before_q;
  logic tms_q;
  logic tdi_q;

  always_ff @(posedge gclk) begin
    init_q       <= 1'b0;
    tck_q        <= tck;
    tck_before_q <= tck_q;
    tms_q        <= tms;
    tdi_q        <= tdi;
  end

  always_comb begin
    if (init_q) begin
      assume (!core_rst_n);
      assume (u_tap.state != TAP_UPDATE_DR);
    end else begin
      assume (core_rst_n);
      assume (tck == tck_q || tck_q == tck_before_q);
      if (!(tck && !tck_q)) begin
        assume (tms == tms_q && tdi == tdi_q);
      end
    end
    if (reg_apply_grant) begin
      assume (reg_apply_req);
    end
    if (u_tap.u_shift.wr_valid) begin
      assume (u_tap.u_shift.wr.value == pattern(u_tap.u_shift.wr.sel));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  typedef logic [2:0] ptr_t;

  ptr_t wr_ptr;
  ptr_t rd_ptr;
  logic both_active;

  assign wr_ptr      = u_regs.u_pin_queue.wr_ptr_q;
  assign rd_ptr      = u_regs.u_pin_queue.rd_ptr_q;
  assign both_active = u_regs.u_pin_queue.wr_open && u_regs.u_pin_queue.rd_side_rst_n;

  always_comb begin
    if (!init_q) begin
      // Binary and Gray write pointers agree
      if (u_regs.u_pin_queue.wr_side_rst_n) begin
        assert (u_regs.u_pin_queue.wr_ptr_gray_q == (wr_ptr ^ (wr_ptr >> 1)));
      end
      // The read pointer never passes the write pointer, which would read full
      if (both_active) begin
        assert (ptr_t'(wr_ptr - rd_ptr) <= ptr_t'(4));
      end
      // The core applies whole writes only
      if (u_regs.pin_apply) begin
        assert (writable(u_regs.pin_stage_q.sel));
        assert (u_regs.pin_stage_q.value == pattern(u_regs.pin_stage_q.sel));
      end
      // The mirror holds reset values and whole writes only
      for (int index = 0; index < NUM_WREGS; index++) begin
        assert (pin_words[index] == REG_WORDS_RESET[index] ||
                pin_words[index] == pattern(reg_sel_e'(index)));
      end
    end
  end

endmodule
