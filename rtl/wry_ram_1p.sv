// =============================================================================
// wry_ram_1p.sv : single-port RAM wrapper, one-cycle read
// =============================================================================

module wry_ram_1p #(
  parameter int unsigned DEPTH  = 256,
  parameter int unsigned WIDTH  = 256,
  parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              ce_i,
  input  logic              we_i,
  input  logic              ls_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

`ifdef WRY_ASAP7_MACROS
  if (DEPTH == 256 && WIDTH == 256) begin : g_macro
    fakeram7_256x256 u_macro (
      .clk     (clk_i),
      .ce_in   (ce_i && !ls_i),
      .we_in   (we_i),
      .addr_in (addr_i),
      .wd_in   (wdata_i),
      .rd_out  (rdata_o)
    );
  end else begin : g_bad_macro
    $error("wry_ram_1p: no ASAP7 macro for this shape");
  end
`else
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk_i) begin
    if (ce_i && !ls_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end
`endif

endmodule
