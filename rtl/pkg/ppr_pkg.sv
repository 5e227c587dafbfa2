// =============================================================================
// ppr_pkg.sv : shared constants, types and build configuration
// =============================================================================
package ppr_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned NUM_GROUPS = 32;
  localparam int unsigned GROUP_CHANS = 16;
  localparam int unsigned NUM_CHANS = NUM_GROUPS * GROUP_CHANS;
  localparam int unsigned BLOCK_BITS = 66;
  localparam int unsigned BLOCK_COLS = 2;
  localparam int unsigned COL_BITS = 32;
  localparam int unsigned WORD_COLS = 8;
  localparam int unsigned WORD_BITS = WORD_COLS * COL_BITS;
  localparam int unsigned COL_IDX_BITS = $clog2(WORD_COLS);
  localparam int unsigned MAX_PAYLOAD_FRAMES = 1024;
  localparam int unsigned FRAMES_BITS = $clog2(MAX_PAYLOAD_FRAMES) + 1;
  localparam int unsigned MAX_ROUND_BITS = 4096;
  localparam int unsigned ROUND_BITS_W = $clog2(MAX_ROUND_BITS) + 1;
  localparam int unsigned MAX_RECORD_COLS = MAX_PAYLOAD_FRAMES + 3;
  localparam int unsigned RECORD_COLS_W = $clog2(MAX_RECORD_COLS) + 1;
  localparam int unsigned CHAN_COUNT_W = $clog2(NUM_CHANS) + 1;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_CHANS) + 1;
  localparam int unsigned RAM_MACRO_WORDS = 256;
  localparam int unsigned RAM_MACRO_BITS = 256;
  localparam int unsigned RAM_FLOP_LIMIT = 4096;

  // ---------------------------------------------------------------------------
  // Control characters
  // ---------------------------------------------------------------------------
  localparam logic [7:0] CHAR_SOP = 8'hFB;
  localparam logic [7:0] CHAR_EOP = 8'hFD;
  localparam logic [7:0] CHAR_IDLE = 8'hBC;
  localparam logic [7:0] CHAR_ERROR = 8'hFE;
  localparam logic [7:0] CHAR_XOFF = 8'h7C;
  localparam logic [7:0] CHAR_XON = 8'h1C;
  localparam logic [7:0] CHAR_CLEAR = 8'h5C;

  localparam logic [31:0] COL_DATA_T = {4{CHAR_EOP}};
  localparam logic [31:0] COL_DATA_P = {4{CHAR_IDLE}};
  localparam logic [31:0] COL_DATA_E = {4{CHAR_ERROR}};

  // ---------------------------------------------------------------------------
  // 64b/66b blocks
  // ---------------------------------------------------------------------------
  // Bit 0 of a block is sent first. Sync headers 01 (data) and 10 (control)
  // are given in transmission order, so they read reversed as block[1:0].
  localparam logic [1:0] SYNC_DATA = 2'b10;
  localparam logic [1:0] SYNC_CTRL = 2'b01;

  localparam logic [7:0] BT_S_D = 8'hFB;
  localparam logic [7:0] BT_C_S = 8'h33;
  localparam logic [7:0] BT_D_C = 8'hCC;
  localparam logic [7:0] BT_C_C = 8'h1E;

  localparam int unsigned SCRAMBLER_BITS = 58;
  localparam int unsigned SCRAMBLER_TAP = 39;

  // ---------------------------------------------------------------------------
  // Command and response codes
  // ---------------------------------------------------------------------------
  localparam logic [7:0] CMD_CONFIG = 8'h01;
  localparam logic [7:0] CMD_TARGET = 8'h02;
  localparam logic [7:0] CMD_RESET = 8'h03;
  localparam logic [7:0] CMD_RAW = 8'h04;
  localparam logic [7:0] CMD_CHSELECT = 8'h05;
  localparam logic [7:0] CMD_SCAN = 8'h06;
  localparam logic [7:0] CMD_BOND = 8'h07;
  localparam logic [7:0] RESP_FLAG = 8'h80;
  localparam logic [7:0] RSP_CONFIGR = 8'h81;
  localparam logic [7:0] RSP_TARGETR = 8'h82;
  localparam logic [7:0] RSP_RESETR = 8'h83;
  localparam logic [7:0] RSP_RAWR = 8'h84;
  localparam logic [7:0] RSP_CHSELECTR = 8'h85;
  localparam logic [7:0] RSP_SCANR = 8'h86;
  localparam logic [7:0] RSP_BONDR = 8'h87;

  localparam logic [15:0] RESET_TYPE_TMS = 16'h0000;
  localparam logic [15:0] RESET_TYPE_TRST = 16'h0001;

  localparam logic [7:0] SCAN_ID_BRIDGE = 8'h00;
  localparam logic [7:0] SCAN_ID_BCAST = 8'hFE;
  localparam logic [7:0] SCAN_ID_ALL = 8'hFF;
  localparam logic [7:0] GROUP_BCAST = 8'hFE;

  // ICSU nibble in byte 3 of a SCAN or SCANR
  localparam int unsigned ICSU_I = 3;
  localparam int unsigned ICSU_C = 2;
  localparam int unsigned ICSU_S = 1;
  localparam int unsigned ICSU_U = 0;

  // ---------------------------------------------------------------------------
  // Columns, blocks and words
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    COL_D = 3'd0,
    COL_S = 3'd1,
    COL_T = 3'd2,
    COL_P = 3'd3,
    COL_E = 3'd4
  } col_kind_e;

  // data[7:0] is the first byte on the link
  typedef struct packed {
    col_kind_e   kind;
    logic [31:0] data;
  } col_t;

  typedef enum logic [2:0] {
    LINK_NONE  = 3'd0,
    LINK_IDLE  = 3'd1,
    LINK_XOFF  = 3'd2,
    LINK_XON   = 3'd3,
    LINK_CLEAR = 3'd4,
    LINK_BOND  = 3'd5
  } link_e;

  // col[0] is column 0, the first on the link. The elastic buffer marks the
  // IDLE blocks it inserts and the block written after an IDLE it deleted.
  typedef struct packed {
    link_e      link;
    logic       code_err;
    logic       eb_insert;
    logic       eb_delete;
    col_t [1:0] col;
  } block_t;

  typedef col_t [WORD_COLS-1:0] word_t;

  // Deskew output; evt precedes the word in stream order
  typedef struct packed {
    logic  valid;
    word_t word;
    link_e evt;
  } wstream_t;

  // Framer output, delayed so that end results line up with their T column
  typedef struct packed {
    logic                         valid;
    word_t                        word;
    link_e                        evt;
    logic                         abort;
    logic [WORD_COLS-1:0]         pkt;
    logic [WORD_COLS-1:0]         body;
    logic                         sop;
    logic [COL_IDX_BITS-1:0]      sop_col;
    logic                         over;
    logic [COL_IDX_BITS-1:0]      over_col;
    logic [1:0]                   eop;
    logic [1:0][COL_IDX_BITS-1:0] eop_col;
    logic [1:0]                   eop_good;
  } frm_t;

  // Framer output with the forward decision of every column
  typedef struct packed {
    frm_t                 frm;
    logic [WORD_COLS-1:0] fwd;
  } fwd_word_t;

  // Forwarder output to the transmitter
  typedef struct packed {
    logic  valid;
    word_t word;
    link_e evt;
    logic  open;
  } fwd_out_t;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 clear_mark;
    logic [WORD_COLS-1:0] col_valid;
    logic [WORD_COLS-1:0] col_first;
    logic [WORD_BITS-1:0] data;
  } rec_wr_t;

  typedef enum logic [1:0] {
    VERDICT_GOOD = 2'd0,
    VERDICT_FAIL = 2'd1,
    VERDICT_DROP = 2'd2
  } verdict_e;

  typedef struct packed {
    logic [1:0]     valid;
    verdict_e [1:0] kind;
  } verdict_t;

  typedef enum logic [1:0] {
    REC_PACKET = 2'd0,
    REC_FAIL   = 2'd1,
    REC_CLEAR  = 2'd2
  } rec_kind_e;

  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [WORD_COLS-1:0] col_valid;
    logic [WORD_BITS-1:0] data;
  } colword_t;

  typedef struct packed {
    rec_kind_e kind;
    colword_t  beat;
  } rec_beat_t;

  // ---------------------------------------------------------------------------
  // Scan engine
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]             id;
    logic [3:0]             icsu;
    logic [FRAMES_BITS-1:0] frames;
    logic [31:0]            cycles;
  } scan_desc_t;

  typedef struct packed {
    logic [7:0]  group;
    logic [15:0] entry;
  } chsel_wr_t;

  typedef struct packed {
    logic [NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] group;
    logic [GROUP_COUNT_W-1:0]                 bcast;
    logic [CHAN_COUNT_W-1:0]                  all;
  } sel_count_t;

  typedef struct packed {
    scan_desc_t              desc;
    logic [NUM_CHANS-1:0]    sel;
    logic [1:0]              ilv;
    logic [ROUND_BITS_W-1:0] round_bits;
  } scan_job_t;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   last;
    logic [FRAMES_BITS-1:0] payload_cols;
    logic [31:0]            data;
  } resp_col_t;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam int unsigned IR_BITS = 4;

  localparam logic [IR_BITS-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_BITS-1:0] IR_LINK = 4'h2;
  localparam logic [IR_BITS-1:0] IR_SCAN = 4'h3;
  localparam logic [IR_BITS-1:0] IR_GROUP = 4'h4;
  localparam logic [IR_BITS-1:0] IR_CAPTURE = 4'h5;
  localparam logic [IR_BITS-1:0] IR_STATUS = 4'h6;
  localparam logic [IR_BITS-1:0] IR_COMPARE = 4'h7;
  localparam logic [IR_BITS-1:0] IR_BYPASS = 4'hF;

  typedef enum logic [1:0] {
    LANES_X1 = 2'd0,
    LANES_X2 = 2'd1,
    LANES_X4 = 2'd2
  } lanes_e;

  typedef struct packed {
    lanes_e                  lanes;
    logic [3:0]              divider;
    logic [1:0]              ilv;
    logic [ROUND_BITS_W-1:0] round_bits;
    logic [NUM_GROUPS-1:0]   group_set;
    logic [1:0]              pulses;
    logic [5:0]              spacing;
    logic [3:0]              se_settle;
    logic [11:0]             capture_timeout;
    logic [1:0]              compare_mode;
  } regs_t;

  localparam regs_t REGS_RESET = '{
      lanes: LANES_X1,
      divider: 4'd2,
      ilv: 2'd0,
      round_bits: '0,
      group_set: '0,
      pulses: 2'd0,
      spacing: 6'd1,
      se_settle: 4'd2,
      capture_timeout: 12'd1024,
      compare_mode: 2'd0
  };

  // ---------------------------------------------------------------------------
  // TAP, register file and status
  // ---------------------------------------------------------------------------
  // IEEE 1149.1 controller states in the customary four-bit encoding
  typedef enum logic [3:0] {
    TAP_EXIT2_DR   = 4'h0,
    TAP_EXIT1_DR   = 4'h1,
    TAP_SHIFT_DR   = 4'h2,
    TAP_PAUSE_DR   = 4'h3,
    TAP_SELECT_IR  = 4'h4,
    TAP_UPDATE_DR  = 4'h5,
    TAP_CAPTURE_DR = 4'h6,
    TAP_SELECT_DR  = 4'h7,
    TAP_EXIT2_IR   = 4'h8,
    TAP_EXIT1_IR   = 4'h9,
    TAP_SHIFT_IR   = 4'hA,
    TAP_PAUSE_IR   = 4'hB,
    TAP_IDLE       = 4'hC,
    TAP_UPDATE_IR  = 4'hD,
    TAP_CAPTURE_IR = 4'hE,
    TAP_RESET      = 4'hF
  } tap_state_e;

  localparam logic [IR_BITS-1:0] IR_CAPTURE_VALUE = 4'b0001;

  localparam int unsigned IDCODE_BITS = 32;
  localparam int unsigned LINK_BITS = 16;
  localparam int unsigned REG_WORD_BITS = 32;
  localparam int unsigned STATUS_BITS = 64;
  localparam int unsigned FIRST_FAIL_BITS = 32;
  localparam int unsigned COMPARE_BITS = REG_WORD_BITS + NUM_CHANS + NUM_GROUPS * FIRST_FAIL_BITS;
  localparam int unsigned DR_MAX_BITS = COMPARE_BITS;
  localparam int unsigned STATUS_COUNT_BITS = 8;

  // Writable registers, in the order of their instruction codes
  typedef enum logic [2:0] {
    REG_LINK    = 3'd0,
    REG_SCAN    = 3'd1,
    REG_GROUP   = 3'd2,
    REG_CAPTURE = 3'd3,
    REG_COMPARE = 3'd4
  } reg_sel_e;

  localparam int unsigned NUM_WREGS = 5;

  typedef logic [NUM_WREGS-1:0][REG_WORD_BITS-1:0] reg_words_t;

  // Writable bits, COMPARE first down to LINK
  localparam reg_words_t REG_WRITE_MASK = '{
      32'h0000_0003,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'h0007_FFFF,
      32'h0000_0003
  };

  // A register write, from a TAP's Update-DR
  typedef struct packed {
    reg_sel_e                 sel;
    logic [REG_WORD_BITS-1:0] value;
  } reg_wr_t;

  // Read-only COMPARE fields, FAIL in the low bits
  typedef struct packed {
    logic [NUM_GROUPS-1:0][FIRST_FAIL_BITS-1:0] first_fail;
    logic [NUM_CHANS-1:0]                       fail;
  } cmp_snap_t;

  // STATUS sources
  typedef struct packed {
    logic [NUM_LANES-1:0] code_err;
    logic                 crc_err;
    logic                 format_err;
    logic                 discard;
    logic                 align_loss;
    logic                 overflow;
    logic                 error_hold;
    logic                 aligned;
    logic                 xoff;
    logic                 capture_timeout;
    logic [4:0]           timeout_tile;
    logic [NUM_LANES-1:0] locked;
  } status_evt_t;

  // Register words from the settings and back
  function automatic reg_words_t reg_words_of(regs_t r);
    reg_words_t words;
    words              = '0;
    words[REG_LINK]    = 32'(r.lanes);
    words[REG_SCAN]    = 32'({r.round_bits, r.ilv, r.divider});
    words[REG_GROUP]   = r.group_set;
    words[REG_CAPTURE] = 32'({r.capture_timeout, r.se_settle, r.spacing, r.pulses});
    words[REG_COMPARE] = 32'(r.compare_mode);
    return words;
  endfunction

  // LANES = 3 acts as x1
  function automatic regs_t regs_of(reg_words_t words);
    regs_t r;
    r.lanes           = (words[REG_LINK][1:0] == 2'd3) ? LANES_X1 : lanes_e'(words[REG_LINK][1:0]);
    r.divider         = words[REG_SCAN][3:0];
    r.ilv             = words[REG_SCAN][5:4];
    r.round_bits      = words[REG_SCAN][6+:ROUND_BITS_W];
    r.group_set       = words[REG_GROUP];
    r.pulses          = words[REG_CAPTURE][1:0];
    r.spacing         = words[REG_CAPTURE][7:2];
    r.se_settle       = words[REG_CAPTURE][11:8];
    r.capture_timeout = words[REG_CAPTURE][23:12];
    r.compare_mode    = words[REG_COMPARE][1:0];
    return r;
  endfunction

  localparam reg_words_t REG_WORDS_RESET = reg_words_of(REGS_RESET);

  // ---------------------------------------------------------------------------
  // Broadcast compare
  // ---------------------------------------------------------------------------
  localparam logic [1:0] CMP_OFF = 2'd0;
  localparam logic [1:0] CMP_TILE = 2'd1;
  localparam logic [1:0] CMP_EXPECTED = 2'd2;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] idcode;
    logic [15:0] rx_buffer_words;
    logic [15:0] prefetch_words;
    logic [15:0] xoff_free_words;
    logic [15:0] xon_free_words;
    logic [15:0] fwd_fifo_words;
    logic [15:0] resp_buffer_words;
    logic [7:0]  deskew_blocks;
    logic        has_compare;
    logic        has_capture;
    logic        has_raw;
    logic        has_forward;
  } ppr_cfg_t;

  localparam ppr_cfg_t CFG_DEFAULT = '{
      idcode: 32'h1149_0001,
      rx_buffer_words: 16'd1024,
      prefetch_words: 16'd512,
      xoff_free_words: 16'd842,
      xon_free_words: 16'd874,
      fwd_fifo_words: 16'd256,
      resp_buffer_words: 16'd512,
      deskew_blocks: 8'd96,
      has_compare: 1'b1,
      has_capture: 1'b1,
      has_raw: 1'b1,
      has_forward: 1'b1
  };

  localparam ppr_cfg_t CFG_LEAN = '{
      idcode: 32'h1149_0001,
      rx_buffer_words: 16'd1024,
      prefetch_words: 16'd512,
      xoff_free_words: 16'd842,
      xon_free_words: 16'd874,
      fwd_fifo_words: 16'd256,
      resp_buffer_words: 16'd512,
      deskew_blocks: 8'd96,
      has_compare: 1'b0,
      has_capture: 1'b0,
      has_raw: 1'b0,
      has_forward: 1'b0
  };

`ifdef PPR_LEAN
  localparam ppr_cfg_t CFG_BUILD = CFG_LEAN;
`else
  localparam ppr_cfg_t CFG_BUILD = CFG_DEFAULT;
`endif

endpackage
