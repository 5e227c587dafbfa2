// =============================================================================
// ppr_tb_codec.svh : 64b/66b block table and scrambler
// =============================================================================

localparam logic [7:0] BT_IDLE = CHAR_IDLE;
localparam logic [7:0] BT_XOFF = CHAR_XOFF;
localparam logic [7:0] BT_XON = CHAR_XON;
localparam logic [7:0] BT_CLEAR = CHAR_CLEAR;

function automatic bit [7:0] kind_char(col_kind_e kind);
  case (kind)
    COL_T:   return CHAR_EOP;
    COL_P:   return CHAR_IDLE;
    default: return CHAR_ERROR;
  endcase
endfunction

function automatic bit is_char_kind(col_kind_e kind);
  return kind == COL_T || kind == COL_P || kind == COL_E;
endfunction

function automatic col_t char_col(bit [7:0] char_byte, ref bit code_err);
  case (char_byte)
    CHAR_EOP:   return make_col(COL_T, COL_DATA_T);
    CHAR_IDLE:  return make_col(COL_P, COL_DATA_P);
    CHAR_ERROR: return make_col(COL_E, COL_DATA_E);
    default: begin
      code_err = 1'b1;
      return make_col(COL_E, COL_DATA_E);
    end
  endcase
endfunction

function automatic bit [7:0] link_char(link_e link);
  case (link)
    LINK_IDLE: return BT_IDLE;
    LINK_XOFF: return BT_XOFF;
    LINK_XON:  return BT_XON;
    default:   return BT_CLEAR;
  endcase
endfunction

function automatic bit block_encodable(col_t col0, col_t col1);
  if (col0.kind == COL_D && col1.kind == COL_D) return 1'b1;
  if (col0.kind == COL_S && col1.kind == COL_D) return 1'b1;
  if (is_char_kind(col0.kind) && col1.kind == COL_S) return 1'b1;
  if (col0.kind == COL_D && is_char_kind(col1.kind)) return 1'b1;
  if (is_char_kind(col0.kind) && is_char_kind(col1.kind)) return 1'b1;
  return 1'b0;
endfunction

// -----------------------------------------------------------------------------
// Encode one block, sync header in bits 1:0, payload unscrambled
// -----------------------------------------------------------------------------
function automatic bit [65:0] block_encode(block_t blk);
  bit   [ 7:0] bytes             [8];
  bit   [ 1:0] sync = SYNC_CTRL;
  bit   [65:0] raw;
  col_t        col0 = blk.col[0];
  col_t        col1 = blk.col[1];

  if (blk.link != LINK_NONE) begin
    foreach (bytes[k]) bytes[k] = link_char(blk.link);
  end else if (col0.kind == COL_D && col1.kind == COL_D) begin
    sync = SYNC_DATA;
    for (int k = 0; k < 4; k++) begin
      bytes[k]   = col0.data[8*k+:8];
      bytes[k+4] = col1.data[8*k+:8];
    end
  end else if (col0.kind == COL_S && col1.kind == COL_D) begin
    for (int k = 0; k < 4; k++) begin
      bytes[k]   = col0.data[8*k+:8];
      bytes[k+4] = col1.data[8*k+:8];
    end
    bytes[0] = BT_S_D;
  end else if (is_char_kind(col0.kind) && col1.kind == COL_S) begin
    bytes[0] = BT_C_S;
    bytes[1] = kind_char(col0.kind);
    bytes[2] = bytes[1];
    bytes[3] = bytes[1];
    bytes[4] = CHAR_SOP;
    for (int k = 1; k < 4; k++) bytes[k+4] = col1.data[8*k+:8];
  end else if (col0.kind == COL_D && is_char_kind(col1.kind)) begin
    bytes[0] = BT_D_C;
    for (int k = 0; k < 4; k++) bytes[k+1] = col0.data[8*k+:8];
    bytes[5] = kind_char(col1.kind);
    bytes[6] = bytes[5];
    bytes[7] = bytes[5];
  end else if (is_char_kind(col0.kind) && is_char_kind(col1.kind)) begin
    bytes[0] = BT_C_C;
    bytes[1] = kind_char(col0.kind);
    bytes[2] = bytes[1];
    bytes[3] = bytes[1];
    for (int k = 4; k < 8; k++) bytes[k] = kind_char(col1.kind);
  end else begin
    ppr_log::error($sformatf(
                   "column pair %s %s has no block type", kind_name(col0.kind), kind_name(col1.kind)
                   ));
    foreach (bytes[k]) bytes[k] = CHAR_ERROR;
    bytes[0] = BT_C_C;
  end

  raw[1:0] = sync;
  for (int k = 0; k < 8; k++) raw[2+8*k+:8] = bytes[k];
  return raw;
endfunction

// -----------------------------------------------------------------------------
// Decode one descrambled block
// -----------------------------------------------------------------------------
function automatic block_t block_decode(bit [65:0] raw);
  block_t       blk = '0;
  bit     [7:0] bytes      [8];
  bit           bad = 1'b0;

  for (int k = 0; k < 8; k++) bytes[k] = raw[2+8*k+:8];
  blk.link     = LINK_NONE;
  blk.code_err = 1'b0;
  blk.col[0]   = make_col(COL_E, COL_DATA_E);
  blk.col[1]   = make_col(COL_E, COL_DATA_E);

  if (raw[1:0] == SYNC_DATA) begin
    blk.col[0] = make_col(COL_D, {bytes[3], bytes[2], bytes[1], bytes[0]});
    blk.col[1] = make_col(COL_D, {bytes[7], bytes[6], bytes[5], bytes[4]});
  end else if (raw[1:0] == SYNC_CTRL) begin
    case (bytes[0])
      BT_S_D: begin
        blk.col[0] = make_col(COL_S, {bytes[3], bytes[2], bytes[1], CHAR_SOP});
        blk.col[1] = make_col(COL_D, {bytes[7], bytes[6], bytes[5], bytes[4]});
      end
      BT_C_S: begin
        blk.col[0] = char_col(bytes[1], bad);
        blk.col[1] = make_col(COL_S, {bytes[7], bytes[6], bytes[5], CHAR_SOP});
      end
      BT_D_C: begin
        blk.col[0] = make_col(COL_D, {bytes[4], bytes[3], bytes[2], bytes[1]});
        blk.col[1] = char_col(bytes[5], bad);
      end
      BT_C_C: begin
        blk.col[0] = char_col(bytes[1], bad);
        blk.col[1] = char_col(bytes[5], bad);
      end
      BT_IDLE:  blk.link = LINK_IDLE;
      BT_XOFF:  blk.link = LINK_XOFF;
      BT_XON:   blk.link = LINK_XON;
      BT_CLEAR: blk.link = LINK_CLEAR;
      default:  bad = 1'b1;
    endcase
  end else begin
    bad = 1'b1;
  end
  blk.code_err = bad;
  return blk;
endfunction

// -----------------------------------------------------------------------------
// Self-synchronous scrambler, x^58 + x^39 + 1, over the 64 payload bits
// -----------------------------------------------------------------------------
// The history holds the last 58 line bits with the newest at bit 57. Bits 39
// and 58 back from payload bit i sit at history bits i + 19 and i, so whole
// blocks are done with vector operations.
class ppr_scrambler;
  bit [57:0] history;

  function new(bit [57:0] seed = '1);
    history = seed;
  endfunction

  function bit [65:0] scramble(bit [65:0] raw);
    bit [63:0] data;
    bit [63:0] line;
    data        = raw[65:2];
    line[38:0]  = data[38:0] ^ history[57:19] ^ history[38:0];
    line[63:39] = data[63:39] ^ line[24:0] ^ {line[5:0], history[57:39]};
    history     = line[63:6];
    return {line, raw[1:0]};
  endfunction

  function bit [65:0] descramble(bit [65:0] line);
    bit [121:0] stream;
    stream  = {line[65:2], history};
    history = line[65:8];
    return {line[65:2] ^ stream[82:19] ^ stream[63:0], line[1:0]};
  endfunction
endclass

function automatic block_t column_block(col_t col0, col_t col1);
  block_t blk = '0;
  blk.link     = LINK_NONE;
  blk.code_err = 1'b0;
  blk.col[0]   = col0;
  blk.col[1]   = col1;
  return blk;
endfunction

function automatic block_t link_block(link_e link);
  block_t blk = '0;
  blk.link     = link;
  blk.code_err = 1'b0;
  blk.col[0]   = make_col(COL_P, COL_DATA_P);
  blk.col[1]   = make_col(COL_P, COL_DATA_P);
  return blk;
endfunction
