// =============================================================================
// ppr_pkg.sv : shared constants, types and build configuration
// =============================================================================
package ppr_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_LANES          = 4;
  localparam int unsigned NUM_GROUPS         = 32;
  localparam int unsigned GROUP_CHANS        = 16;
  localparam int unsigned NUM_CHANS          = NUM_GROUPS * GROUP_CHANS;
  localparam int unsigned BLOCK_BITS         = 66;
  localparam int unsigned BLOCK_COLS         = 2;
  localparam int unsigned COL_BITS           = 32;
  localparam int unsigned WORD_COLS          = 8;
  localparam int unsigned WORD_BITS          = WORD_COLS * COL_BITS;
  localparam int unsigned COL_IDX_BITS       = $clog2(WORD_COLS);
  localparam int unsigned MAX_PAYLOAD_FRAMES = 1024;
  localparam int unsigned FRAMES_BITS        = $clog2(MAX_PAYLOAD_FRAMES) + 1;
  localparam int unsigned MAX_ROUND_BITS     = 4096;
  localparam int unsigned ROUND_BITS_W       = $clog2(MAX_ROUND_BITS) + 1;
  localparam int unsigned MAX_RECORD_COLS    = MAX_PAYLOAD_FRAMES + 3;
  localparam int unsigned RECORD_COLS_W      = $clog2(MAX_RECORD_COLS) + 1;
  localparam int unsigned CHAN_COUNT_W       = $clog2(NUM_CHANS) + 1;
  localparam int unsigned GROUP_COUNT_W      = $clog2(GROUP_CHANS) + 1;
  localparam int unsigned RAM_MACRO_WORDS    = 256;
  localparam int unsigned RAM_MACRO_BITS     = 256;
  localparam int unsigned RAM_FLOP_LIMIT     = 4096;

  // ---------------------------------------------------------------------------
  // Control characters
  // ---------------------------------------------------------------------------
  localparam logic [7:0] CHAR_SOP   = 8'hFB;
  localparam logic [7:0] CHAR_EOP   = 8'hFD;
  localparam logic [7:0] CHAR_IDLE  = 8'hBC;
  localparam logic [7:0] CHAR_ERROR = 8'hFE;
  localparam logic [7:0] CHAR_XOFF  = 8'h7C;
  localparam logic [7:0] CHAR_XON   = 8'h1C;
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
  localparam int unsigned SCRAMBLER_TAP  = 39;

  // ---------------------------------------------------------------------------
  // Command and response codes
  // ---------------------------------------------------------------------------
  localparam logic [7:0] CMD_CONFIG    = 8'h01;
  localparam logic [7:0] CMD_TARGET    = 8'h02;
  localparam logic [7:0] CMD_RESET     = 8'h03;
  localparam logic [7:0] CMD_RAW       = 8'h04;
  localparam logic [7:0] CMD_CHSELECT  = 8'h05;
  localparam logic [7:0] CMD_SCAN      = 8'h06;
  localparam logic [7:0] CMD_BOND      = 8'h07;
  localparam logic [7:0] RESP_FLAG     = 8'h80;
  localparam logic [7:0] RSP_CONFIGR   = 8'h81;
  localparam logic [7:0] RSP_TARGETR   = 8'h82;
  localparam logic [7:0] RSP_RESETR    = 8'h83;
  localparam logic [7:0] RSP_RAWR      = 8'h84;
  localparam logic [7:0] RSP_CHSELECTR = 8'h85;
  localparam logic [7:0] RSP_SCANR     = 8'h86;
  localparam logic [7:0] RSP_BONDR     = 8'h87;

  localparam logic [15:0] RESET_TYPE_TMS  = 16'h0000;
  localparam logic [15:0] RESET_TYPE_TRST = 16'h0001;

  localparam logic [7:0] SCAN_ID_BRIDGE = 8'h00;
  localparam logic [7:0] SCAN_ID_BCAST  = 8'hFE;
  localparam logic [7:0] SCAN_ID_ALL    = 8'hFF;
  localparam logic [7:0] GROUP_BCAST    = 8'hFE;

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

  // col[0] is column 0, the first on the link
  typedef struct packed {
    link_e          link;
    logic           code_err;
    col_t [1:0]     col;
  } block_t;

  typedef col_t [WORD_COLS-1:0] word_t;

  // Deskew output; evt precedes the word in stream order
  typedef struct packed {
    logic   valid;
    word_t  word;
    link_e  evt;
  } wstream_t;

  // Framer output, delayed so that end results line up with their T column
  typedef struct packed {
    logic                            valid;
    word_t                           word;
    link_e                           evt;
    logic                            abort;
    logic [WORD_COLS-1:0]            pkt;
    logic [WORD_COLS-1:0]            body;
    logic                            sop;
    logic [COL_IDX_BITS-1:0]         sop_col;
    logic [1:0]                      eop;
    logic [1:0][COL_IDX_BITS-1:0]    eop_col;
    logic [1:0]                      eop_good;
  } frm_t;

  // Framer output with the forward decision of every column
  typedef struct packed {
    frm_t                  frm;
    logic [WORD_COLS-1:0]  fwd;
  } fwd_word_t;

  // Forwarder output to the transmitter
  typedef struct packed {
    logic   valid;
    word_t  word;
    link_e  evt;
    logic   open;
  } fwd_out_t;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  clear_mark;
    logic [WORD_COLS-1:0]  col_valid;
    logic [WORD_COLS-1:0]  col_first;
    logic [WORD_BITS-1:0]  data;
  } rec_wr_t;

  typedef enum logic [1:0] {
    VERDICT_GOOD = 2'd0,
    VERDICT_FAIL = 2'd1,
    VERDICT_DROP = 2'd2
  } verdict_e;

  typedef struct packed {
    logic [1:0]            valid;
    verdict_e [1:0]        kind;
  } verdict_t;

  typedef enum logic [1:0] {
    REC_PACKET = 2'd0,
    REC_FAIL   = 2'd1,
    REC_CLEAR  = 2'd2
  } rec_kind_e;

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [WORD_COLS-1:0]  col_valid;
    logic [WORD_BITS-1:0]  data;
  } colword_t;

  typedef struct packed {
    rec_kind_e  kind;
    colword_t   beat;
  } rec_beat_t;

  // ---------------------------------------------------------------------------
  // Scan engine
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]              id;
    logic [3:0]              icsu;
    logic [FRAMES_BITS-1:0]  frames;
    logic [31:0]             cycles;
  } scan_desc_t;

  typedef struct packed {
    logic [7:0]   group;
    logic [15:0]  entry;
  } chsel_wr_t;

  typedef struct packed {
    logic [NUM_GROUPS-1:0][GROUP_COUNT_W-1:0]  group;
    logic [GROUP_COUNT_W-1:0]                  bcast;
    logic [CHAN_COUNT_W-1:0]                   all;
  } sel_count_t;

  typedef struct packed {
    scan_desc_t               desc;
    logic [NUM_CHANS-1:0]     sel;
    logic [1:0]               ilv;
    logic [ROUND_BITS_W-1:0]  round_bits;
  } scan_job_t;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    last;
    logic [FRAMES_BITS-1:0]  payload_cols;
    logic [31:0]             data;
  } resp_col_t;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam int unsigned IR_BITS = 4;

  localparam logic [IR_BITS-1:0] IR_IDCODE  = 4'h1;
  localparam logic [IR_BITS-1:0] IR_LINK    = 4'h2;
  localparam logic [IR_BITS-1:0] IR_SCAN    = 4'h3;
  localparam logic [IR_BITS-1:0] IR_GROUP   = 4'h4;
  localparam logic [IR_BITS-1:0] IR_CAPTURE = 4'h5;
  localparam logic [IR_BITS-1:0] IR_STATUS  = 4'h6;
  localparam logic [IR_BITS-1:0] IR_COMPARE = 4'h7;
  localparam logic [IR_BITS-1:0] IR_BYPASS  = 4'hF;

  typedef enum logic [1:0] {
    LANES_X1 = 2'd0,
    LANES_X2 = 2'd1,
    LANES_X4 = 2'd2
  } lanes_e;

  typedef struct packed {
    lanes_e                   lanes;
    logic [3:0]               divider;
    logic [1:0]               ilv;
    logic [ROUND_BITS_W-1:0]  round_bits;
    logic [NUM_GROUPS-1:0]    group_set;
    logic [1:0]               pulses;
    logic [5:0]               spacing;
    logic [3:0]               se_settle;
    logic [11:0]              capture_timeout;
    logic [1:0]               compare_mode;
  } regs_t;

  localparam regs_t REGS_RESET = '{
    lanes:           LANES_X1,
    divider:         4'd2,
    ilv:             2'd0,
    round_bits:      '0,
    group_set:       '0,
    pulses:          2'd0,
    spacing:         6'd1,
    se_settle:       4'd2,
    capture_timeout: 12'd1024,
    compare_mode:    2'd0
  };

  // ---------------------------------------------------------------------------
  // Broadcast compare
  // ---------------------------------------------------------------------------
  localparam logic [1:0] CMP_OFF      = 2'd0;
  localparam logic [1:0] CMP_TILE     = 2'd1;
  localparam logic [1:0] CMP_EXPECTED = 2'd2;

  localparam int unsigned CMP_SHIFT_BITS = 32;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0]  idcode;
    logic [15:0]  rx_buffer_words;
    logic [15:0]  prefetch_words;
    logic [15:0]  xoff_free_words;
    logic [15:0]  xon_free_words;
    logic [15:0]  fwd_fifo_words;
    logic [15:0]  resp_buffer_words;
    logic [7:0]   deskew_blocks;
    logic         has_compare;
    logic         has_capture;
    logic         has_raw;
    logic         has_forward;
  } ppr_cfg_t;

  localparam ppr_cfg_t CFG_DEFAULT = '{
    idcode:            32'h1149_0001,
    rx_buffer_words:   16'd1024,
    prefetch_words:    16'd512,
    xoff_free_words:   16'd842,
    xon_free_words:    16'd874,
    fwd_fifo_words:    16'd256,
    resp_buffer_words: 16'd512,
    deskew_blocks:     8'd96,
    has_compare:       1'b1,
    has_capture:       1'b1,
    has_raw:           1'b1,
    has_forward:       1'b1
  };

  localparam ppr_cfg_t CFG_LEAN = '{
    idcode:            32'h1149_0001,
    rx_buffer_words:   16'd1024,
    prefetch_words:    16'd512,
    xoff_free_words:   16'd842,
    xon_free_words:    16'd874,
    fwd_fifo_words:    16'd256,
    resp_buffer_words: 16'd512,
    deskew_blocks:     8'd96,
    has_compare:       1'b0,
    has_capture:       1'b0,
    has_raw:           1'b0,
    has_forward:       1'b0
  };

`ifdef PPR_LEAN
  localparam ppr_cfg_t CFG_BUILD = CFG_LEAN;
`else
  localparam ppr_cfg_t CFG_BUILD = CFG_DEFAULT;
`endif

endpackage
