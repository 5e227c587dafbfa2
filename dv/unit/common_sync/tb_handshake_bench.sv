// =============================================================================
// tb_handshake_bench.sv : four-phase handshake with random data and ready
// =============================================================================
module tb_handshake_bench (
    input  logic        src_clk,
    input  logic        src_rst_n,
    input  logic        src_release_next,
    input  logic        dst_clk,
    input  logic        dst_rst_n,
    input  logic        dst_release_next,
    input  logic        run,
    output int unsigned checks,
    output int unsigned errors
);

  typedef struct packed {
    logic [7:0]  tag;
    logic [31:0] value;
    logic [2:0]  kind;
  } item_t;

  logic  src_valid;
  logic  src_ready;
  item_t src_data;
  logic  dst_valid;
  logic  dst_ready;
  item_t dst_data;

  ppr_sync_handshake #(
      .T(item_t)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_ready(dst_ready),
      .dst_data (dst_data)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  // One item is offered at a time. It must reach the destination once before
  // the source sees it accepted. A destination reset forgets the delivery, so
  // the item may arrive a second time.
  item_t       offered;
  bit          offer_open = 1'b0;
  bit          delivered = 1'b0;
  realtime     offer_time;
  int unsigned transfers = 0;
  int unsigned repeats = 0;

  function automatic item_t random_item();
    item_t item;
    item.tag   = 8'($urandom());
    item.value = $urandom();
    item.kind  = 3'($urandom());
    return item;
  endfunction

  initial begin
    src_valid = 1'b0;
    src_data  = '0;
    dst_ready = 1'b0;
    checks    = 0;
    errors    = 0;
  end

  // ---------------------------------------------------------------------------
  // Source driver and completion check
  // ---------------------------------------------------------------------------
  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      offer_open = 1'b0;
      src_valid <= 1'b0;
      // First cycle after the source reset ends
      if (src_release_next && $urandom_range(0, 1) == 0) begin
        offered = random_item();
        offer_open = 1'b1;
        delivered = 1'b0;
        offer_time = $realtime;
        src_valid <= 1'b1;
        src_data  <= offered;
      end
    end else begin
      if (src_valid && src_ready) begin
        checks++;
        transfers++;
        if (!delivered) begin
          errors++;
          $error("handshake: source accepted %h before delivery", offered);
        end
        offer_open = 1'b0;
        src_valid <= 1'b0;
      end
      if (!offer_open && run && $urandom_range(0, 3) != 0) begin
        offered = random_item();
        offer_open = 1'b1;
        delivered = 1'b0;
        offer_time = $realtime;
        src_valid <= 1'b1;
        src_data  <= offered;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Destination consumer and data check
  // ---------------------------------------------------------------------------
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      delivered = 1'b0;
      dst_ready <= dst_release_next && $urandom_range(0, 1) == 0;
    end else begin
      if (dst_valid && dst_ready) begin
        checks++;
        if (!offer_open) begin
          errors++;
          $error("handshake: delivered %h with nothing offered", dst_data);
        end else if (delivered) begin
          errors++;
          $error("handshake: %h delivered twice", dst_data);
        end else if (dst_data !== offered) begin
          errors++;
          $error("handshake: delivered %h, offered %h", dst_data, offered);
        end
        delivered = 1'b1;
      end
      dst_ready <= $urandom_range(0, 3) != 0;
    end
  end

  // Source and destination resets both restart the offer, so the timer only
  // runs while both are up.
  always @(posedge src_clk) begin
    if (!src_rst_n || !dst_rst_n) begin
      offer_time = $realtime;
    end else if (offer_open && $realtime - offer_time > 2000.0) begin
      errors++;
      $error("handshake: %h offered at %0.3f ns never accepted", offered, offer_time);
      offer_time = $realtime;
    end
  end

endmodule
