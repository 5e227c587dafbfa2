// =============================================================================
// ppr_tb_util.svh : logging, counters and byte helpers
// =============================================================================

// -----------------------------------------------------------------------------
// CRC-32 reference
// -----------------------------------------------------------------------------
// Bit by bit over the reflected IEEE 802.3 polynomial, with zlib's interface:
// the running value starts at 0 and is inverted on entry and exit.
function automatic int unsigned ppr_crc32_byte(input int unsigned crc, input byte unsigned b);
  int unsigned value = ~crc ^ 32'(b);
  for (int bit_index = 0; bit_index < 8; bit_index++) begin
    value = (value >> 1) ^ (value[0] ? 32'hEDB8_8320 : 32'h0);
  end
  return ~value;
endfunction

// CRC of the low n bytes of a column, byte 0 first
function automatic int unsigned ppr_crc32_col(input int unsigned crc, input int unsigned col,
                                              input int n);
  int unsigned value = crc;
  for (int i = 0; i < n; i++) value = ppr_crc32_byte(value, col[8*i+:8]);
  return value;
endfunction

// -----------------------------------------------------------------------------
// Timing constants
// -----------------------------------------------------------------------------
localparam int unsigned CORE_PERIOD_PS = 2560;
localparam int unsigned FUNC_PERIOD_PS = 1667;
localparam int unsigned TCK_PERIOD_PS = 20000;
localparam int unsigned SCAN_OUT_DELAY_MIN_PS = 256;
localparam int unsigned SCAN_OUT_DELAY_MAX_PS = 2048;
localparam int unsigned ATE_REACTION_CYCLES = 469;
localparam int unsigned ATE_IDLE_BLOCKS = 512;
localparam int unsigned DEVICE_IDLE_BLOCKS = 4096;
localparam int unsigned LOCK_HEADERS = 64;
localparam int unsigned FORWARD_LATENCY_MAX = 24;
// A netlist run builds one device alone, to hold its memory down
`ifdef PPR_TB_ONE_DEVICE
localparam int unsigned NUM_DEVICES = 1;
`else
localparam int unsigned NUM_DEVICES = 3;
`endif
localparam int unsigned NUM_LINKS = NUM_DEVICES + 1;
localparam int unsigned MAX_PACKET_COLS = 1032;
localparam int unsigned MIN_SOP_SPACING = 8;

localparam realtime CORE_PERIOD = 2.56ns;

// -----------------------------------------------------------------------------
// Error and check counters
// -----------------------------------------------------------------------------
class ppr_log;
  static int unsigned errors;
  static int unsigned checks;
  static int unsigned verbose;
  static int unsigned max_messages = 40;

  static function void error(string msg);
    errors++;
    if (errors <= max_messages) $error("%s", msg);
    else if (errors == max_messages + 1) $error("further errors are counted only");
  endfunction

  static function void check(bit ok, string msg);
    checks++;
    if (!ok) error(msg);
  endfunction

  static function void note(string msg);
    $display("[%0t] %s", $realtime, msg);
  endfunction

  static function void debug(int level, string msg);
    if (verbose >= level) $display("[%0t] %s", $realtime, msg);
  endfunction

  static function void measure(string name, real value, string unit, string target = "");
    if (target == "") $display("MEASURE %s %0.3f %s", name, value, unit);
    else $display("MEASURE %s %0.3f %s target %s", name, value, unit, target);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Byte order helpers
// -----------------------------------------------------------------------------
// Column data holds the first byte on the link in bits 7:0, so a field sent
// most significant byte first reads byte-swapped.
function automatic bit [31:0] swap32(bit [31:0] value);
  return {value[7:0], value[15:8], value[23:16], value[31:24]};
endfunction

function automatic bit [15:0] swap16(bit [15:0] value);
  return {value[7:0], value[15:8]};
endfunction

function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
  return (a + b - 1) / b;
endfunction

function automatic int unsigned popcount16(bit [15:0] value);
  int unsigned count = 0;
  for (int i = 0; i < 16; i++) count += value[i];
  return count;
endfunction

function automatic string kind_name(col_kind_e kind);
  case (kind)
    COL_D:   return "D";
    COL_S:   return "S";
    COL_T:   return "T";
    COL_P:   return "P";
    default: return "E";
  endcase
endfunction

function automatic col_t make_col(col_kind_e kind, bit [31:0] data);
  col_t col;
  col.kind = kind;
  col.data = data;
  return col;
endfunction
