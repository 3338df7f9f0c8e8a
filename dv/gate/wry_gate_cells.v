// =============================================================================
// wry_gate_cells.v : ASAP7 sequential cell models without timing
// =============================================================================

// The library models of these cells are built on UDP tables, which Verilator
// does not read. The combinational cells are generated from the Liberty files
// at build time, and the cells below follow the ff and latch groups of the
// same files by hand.

// -----------------------------------------------------------------------------
// Flops
// -----------------------------------------------------------------------------
// SETN low clears the stored QN and wins over RESETN, as clear_preset_var1 of
// the Liberty cell gives.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule

// -----------------------------------------------------------------------------
// Clock gate
// -----------------------------------------------------------------------------
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;

  always @* begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;
endmodule
