// =============================================================================
// ppr_tx_loop.sv : RAW mode loop from receive lanes to TX
// =============================================================================
module ppr_tx_loop
  import ppr_pkg::*;
(
    input logic   core_clk,
    input logic   core_rst_n,
    input lanes_e lanes,

    // RAWR sent, with its COUNT
    input logic        start,
    input logic [31:0] count,

    // Receive lanes after the elastic buffer
    input logic  [NUM_LANES-1:0]                 rx_valid,
    input link_e [NUM_LANES-1:0]                 rx_link,
    input logic  [NUM_LANES-1:0][BLOCK_BITS-1:0] rx_plain,

    // TAP reset in force, core clock
    input logic tap_reset,

    // Looped blocks to the encoder
    output logic                                 active,
    output logic [NUM_LANES-1:0]                 send,
    output logic [NUM_LANES-1:0][BLOCK_BITS-1:0] plain
);

  // ---------------------------------------------------------------------------
  // Lane state
  // ---------------------------------------------------------------------------
  function automatic logic [NUM_LANES-1:0] mode_lanes(lanes_e mode);
    unique case (mode)
      LANES_X4: return NUM_LANES'(4'b1111);
      LANES_X2: return NUM_LANES'(4'b0011);
      default:  return NUM_LANES'(4'b0001);
    endcase
  endfunction

  logic [NUM_LANES-1:0]       looping_q;
  logic [NUM_LANES-1:0][31:0] remain_q;
  logic                       endless_q;

  logic [NUM_LANES-1:0]       take;
  logic [NUM_LANES-1:0]       counted;
  logic [NUM_LANES-1:0]       last;

  // A lane ends with its COUNT-th non-IDLE block, or with a CLEAR block when
  // COUNT is 0. The ending block is still looped.
  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      take[l]    = looping_q[l] && rx_valid[l];
      counted[l] = take[l] && rx_link[l] != LINK_IDLE;
      last[l]    = counted[l] && (endless_q ? rx_link[l] == LINK_CLEAR : remain_q[l] == 32'd1);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      active    <= 1'b0;
      looping_q <= '0;
      remain_q  <= '0;
      endless_q <= 1'b0;
      send      <= '0;
    end else begin
      if (start) begin
        active    <= 1'b1;
        looping_q <= mode_lanes(lanes);
        remain_q  <= {NUM_LANES{count}};
        endless_q <= count == '0;
        send      <= '0;
      end else begin
        // The count goes down in two halves, the upper one on a borrow seen
        // from the register, which keeps the carry chains short
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          if (counted[l] && !endless_q) begin
            remain_q[l][15:0] <= remain_q[l][15:0] - 1'b1;
            if (remain_q[l][15:0] == '0) begin
              remain_q[l][31:16] <= remain_q[l][31:16] - 1'b1;
            end
          end
        end
        looping_q <= tap_reset ? '0 : looping_q & ~last;
        send      <= tap_reset ? '0 : take;
        // The mode ends once the last looped block has gone to the encoder
        active    <= active && (looping_q != '0 || send != '0);
      end
    end
  end

  always_ff @(posedge core_clk) begin
    plain <= rx_plain;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_loop_only_active :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   (looping_q != '0 || send != '0) |-> active);

  a_start_when_normal :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) start |-> !active);
  // verilator lint_on SYNCASYNCNET

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_check
    a_send_known :
    assert property (@(posedge core_clk) disable iff (!core_rst_n) send[l] |-> !$isunknown(
        plain[l]
    ));
  end
`endif

endmodule
