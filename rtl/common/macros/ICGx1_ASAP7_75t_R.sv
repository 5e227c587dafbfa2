// =============================================================================
// ICGx1_ASAP7_75t_R.sv : simulation model of the PDK clock gate cell
// =============================================================================
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic held_enable;

  always_latch begin
    if (!CLK) begin
      held_enable = ENA || SE;
    end
  end

  assign GCLK = CLK && held_enable;

endmodule
