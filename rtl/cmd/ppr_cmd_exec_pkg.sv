// =============================================================================
// ppr_cmd_exec_pkg.sv : executor types shared by its parts
// =============================================================================
package ppr_cmd_exec_pkg;
  import ppr_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned CHS_BEATS = 3;
  localparam int unsigned CHS_COLS = CHS_BEATS * WORD_COLS;
  localparam int unsigned RESP_LEN_W = $clog2(CHS_COLS + 1);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    rec_kind_e           kind;
    logic [COL_BITS-1:0] s_col;
    logic [COL_BITS-1:0] col1;
    logic [COL_BITS-1:0] col2;
  } header_t;

  typedef enum logic [1:0] {
    EMIT_ONE,
    EMIT_FIELDS,
    EMIT_CHS
  } emit_e;

  typedef struct packed {
    emit_e                  mode;
    logic [RESP_LEN_W-1:0]  len;
    logic [COL_BITS-1:0]    col0;
    logic [COL_BITS-1:0]    col1;
    logic [COL_BITS-1:0]    col2;
    logic [FRAMES_BITS-1:0] frames;
  } resp_entry_t;

  typedef struct packed {
    logic                    target;
    logic [7:0]              id;
    logic [FRAMES_BITS-1:0]  frames;
    logic [31:0]             cycles;
    logic [1:0]              ilv;
    logic [ROUND_BITS_W-1:0] round_bits;
    logic [NUM_GROUPS-1:0]   group_set;
    logic [1:0]              compare_mode;
    logic                    bridge_entry;
    sel_count_t              counts;
  } check_in_t;

endpackage
