// =============================================================================
// equiv_stubs.sv : black boxes for the equivalence proofs of mutants
// =============================================================================
(* blackbox *)
module ppr_ram_1r1w #(
    parameter int unsigned DEPTH      = 64,
    parameter int unsigned WIDTH      = 64,
    parameter bit          USE_MACROS = 1'b0,
    parameter bit          BYPASS     = 1'b1
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);
endmodule

(* blackbox *)
module ppr_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);
endmodule

(* blackbox *)
module ppr_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);
endmodule
