// =============================================================================
// ppr_tb_jtag.svh : JTAG host driving the pin TAP of one device
// =============================================================================

// The remote_bitbang server is built in for the OpenOCD run alone, because a
// testbench that imports foreign code cannot reuse a compiled design.
`ifdef PPR_TB_BITBANG
import "DPI-C" function int ppr_bitbang_open(input string port_file);
import "DPI-C" function int ppr_bitbang_accept(input int timeout_ms);
import "DPI-C" function int ppr_bitbang_recv(input int timeout_ms);
import "DPI-C" function int ppr_bitbang_send(input int value);
import "DPI-C" function void ppr_bitbang_close();
`endif

typedef class ppr_coverage;

typedef enum int {
  JTAG_RESET,
  JTAG_IDLE,
  JTAG_SELECT_DR,
  JTAG_CAPTURE_DR,
  JTAG_SHIFT_DR,
  JTAG_EXIT1_DR,
  JTAG_PAUSE_DR,
  JTAG_EXIT2_DR,
  JTAG_UPDATE_DR,
  JTAG_SELECT_IR,
  JTAG_CAPTURE_IR,
  JTAG_SHIFT_IR,
  JTAG_EXIT1_IR,
  JTAG_PAUSE_IR,
  JTAG_EXIT2_IR,
  JTAG_UPDATE_IR
} jtag_state_e;

// Room for COMPARE and a length marker behind it
localparam int unsigned JTAG_MAX_BITS = 1600;

typedef logic [JTAG_MAX_BITS-1:0] jtag_data_t;

function automatic jtag_state_e jtag_next(jtag_state_e state, bit tms);
  case (state)
    JTAG_RESET:      return tms ? JTAG_RESET : JTAG_IDLE;
    JTAG_IDLE:       return tms ? JTAG_SELECT_DR : JTAG_IDLE;
    JTAG_SELECT_DR:  return tms ? JTAG_SELECT_IR : JTAG_CAPTURE_DR;
    JTAG_CAPTURE_DR: return tms ? JTAG_EXIT1_DR : JTAG_SHIFT_DR;
    JTAG_SHIFT_DR:   return tms ? JTAG_EXIT1_DR : JTAG_SHIFT_DR;
    JTAG_EXIT1_DR:   return tms ? JTAG_UPDATE_DR : JTAG_PAUSE_DR;
    JTAG_PAUSE_DR:   return tms ? JTAG_EXIT2_DR : JTAG_PAUSE_DR;
    JTAG_EXIT2_DR:   return tms ? JTAG_UPDATE_DR : JTAG_SHIFT_DR;
    JTAG_UPDATE_DR:  return tms ? JTAG_SELECT_DR : JTAG_IDLE;
    JTAG_SELECT_IR:  return tms ? JTAG_RESET : JTAG_CAPTURE_IR;
    JTAG_CAPTURE_IR: return tms ? JTAG_EXIT1_IR : JTAG_SHIFT_IR;
    JTAG_SHIFT_IR:   return tms ? JTAG_EXIT1_IR : JTAG_SHIFT_IR;
    JTAG_EXIT1_IR:   return tms ? JTAG_UPDATE_IR : JTAG_PAUSE_IR;
    JTAG_PAUSE_IR:   return tms ? JTAG_EXIT2_IR : JTAG_PAUSE_IR;
    JTAG_EXIT2_IR:   return tms ? JTAG_UPDATE_IR : JTAG_SHIFT_IR;
    default:         return tms ? JTAG_SELECT_DR : JTAG_IDLE;
  endcase
endfunction

class ppr_tb_jtag;
  virtual ppr_tb_ctrl_if               vif;
  int unsigned                         device;
  int unsigned                         period_ps      = TCK_PERIOD_PS;
  jtag_state_e                         state          = JTAG_RESET;
  logic                  [IR_BITS-1:0] ir             = IR_IDCODE;

  // Counted by trst() so that a shift in another thread stops at its next cycle
  int unsigned                         resets;
  longint unsigned                     cycles;
  int unsigned                         tdo_en_errors;
  bit                                  check_tdo_en   = 1'b1;

  // Run-Test/Idle cycles after every register write
  int unsigned                         post_idle      = 4;
  semaphore                            lock;
  ppr_coverage                         cov;

  function new(virtual ppr_tb_ctrl_if vif, int unsigned device);
    this.vif    = vif;
    this.device = device;
    lock        = new(1);
  endfunction

  // Pins at power-up: in reset, TCK low, TMS and TDI at their pull-ups
  function void init();
    vif.tck[device]    = 1'b0;
    vif.tms[device]    = 1'b1;
    vif.tdi[device]    = 1'b1;
    vif.trst_n[device] = 1'b0;
    state              = JTAG_RESET;
    ir                 = IR_IDCODE;
  endfunction

  // ---------------------------------------------------------------------------
  // One TCK cycle
  // ---------------------------------------------------------------------------
  // TMS and TDI change a quarter period after the falling edge, once the
  // device has moved TDO. With follow set, TDI copies TDO, so a data register
  // is shifted back into itself.
  task clock(bit tms, bit tdi, output bit tdo, input bit follow = 1'b0);
    bit shifting = state inside {JTAG_SHIFT_DR, JTAG_SHIFT_IR};
    int unsigned start = resets;
    #(period_ps / 4 * 1ps);
    vif.tms[device] = tms;
    vif.tdi[device] = follow ? vif.tdo[device] : tdi;
    #((period_ps / 2 - period_ps / 4) * 1ps);
    vif.tck[device] = 1'b1;
    tdo = vif.tdo[device];
    if (resets == start && vif.trst_n[device] && vif.tdo_en[device] !== shifting) begin
      tdo_en_errors++;
      if (check_tdo_en)
        ppr_log::error($sformatf(
                       "D%0d: tdo_en is %b in %s", device, vif.tdo_en[device], state.name()));
    end
    if (resets == start) state = jtag_next(state, tms);
    cycles++;
    #((period_ps - period_ps / 2) * 1ps);
    vif.tck[device] = 1'b0;
  endtask

  task clock_tms(bit tms);
    bit tdo;
    clock(tms, 1'b1, tdo);
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task tap_reset();
    lock.get();
    repeat (5) clock_tms(1'b1);
    clock_tms(1'b0);
    ir = IR_IDCODE;
    lock.put();
  endtask

  // Asynchronous, so it runs without the lock and ends any shift in progress
  task trst(int unsigned low_ps = 0);
    if (low_ps == 0) low_ps = 2 * period_ps;
    resets++;
    if (cov != null) cov.pin_trst(device);
    vif.trst_n[device] = 1'b0;
    state              = JTAG_RESET;
    ir                 = IR_IDCODE;
    #(low_ps * 1ps);
    vif.trst_n[device] = 1'b1;
  endtask

  task idle(int unsigned count);
    lock.get();
    to_idle();
    repeat (count) clock_tms(1'b0);
    lock.put();
  endtask

  // Run-Test/Idle from Test-Logic-Reset or an Update state
  task to_idle();
    int unsigned guard;
    while (state != JTAG_IDLE && guard < 8) begin
      case (state)
        JTAG_RESET, JTAG_UPDATE_DR, JTAG_UPDATE_IR: clock_tms(1'b0);
        default: begin
          repeat (5) clock_tms(1'b1);
        end
      endcase
      guard++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scans from and back to Run-Test/Idle
  // ---------------------------------------------------------------------------
  task shift_ir(logic [IR_BITS-1:0] value, output logic [IR_BITS-1:0] captured);
    bit tdo;
    int unsigned start;
    lock.get();
    to_idle();
    start = resets;
    clock_tms(1'b1);
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    for (int i = 0; i < IR_BITS && resets == start; i++) begin
      clock(i == IR_BITS - 1, value[i], tdo);
      captured[i] = tdo;
    end
    if (resets == start) begin
      clock_tms(1'b1);
      clock_tms(1'b0);
      ir = value;
    end
    lock.put();
  endtask

  // Bits beyond width are returned as zero
  task shift_dr(int width, jtag_data_t value, output jtag_data_t captured, input bit follow = 1'b0);
    bit tdo;
    int unsigned start;
    lock.get();
    captured = '0;
    to_idle();
    start = resets;
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    for (int i = 0; i < width && resets == start; i++) begin
      clock(i == width - 1, value[i], tdo, follow);
      captured[i] = tdo;
    end
    if (resets == start) begin
      clock_tms(1'b1);
      clock_tms(1'b0);
    end
    lock.put();
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task select(logic [IR_BITS-1:0] code);
    logic [IR_BITS-1:0] captured;
    int unsigned start = resets;
    shift_ir(code, captured);
    if (resets == start)
      ppr_log::check(captured === 4'b0001, $sformatf(
                     "D%0d: Capture-IR loaded %b, expected 0001", device, captured));
  endtask

  task write_reg(logic [3:0] code, int width, logic [1567:0] value);
    jtag_data_t captured;
    select(code);
    shift_dr(width, value, captured);
    if (post_idle > 0) idle(post_idle);
  endtask

  // Update-DR cannot be skipped, so the captured bits are shifted back in and
  // the writable fields are written with the value they held at Capture-DR.
  task read_reg(logic [3:0] code, int width, output logic [1567:0] value);
    jtag_data_t captured;
    select(code);
    shift_dr(width, '0, captured, 1'b1);
    value = captured[1567:0];
    if (cov != null && code == IR_STATUS) cov.status_read(value[63:0]);
  endtask
endclass
