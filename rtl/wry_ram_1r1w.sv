// =============================================================================
// wry_ram_1r1w.sv : one-read one-write RAM wrapper with bit write mask
// =============================================================================

module wry_ram_1r1w #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 64,
  parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wmask_i,
  input  logic [WIDTH-1:0]  wdata_i
);

  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  // A read that meets a write to the same address returns undefined data,
  // as the register-file macros do.
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      if (we_i && (waddr_i == raddr_i)) begin
`ifdef VERILATOR
        rdata_o <= {(WIDTH + 31) / 32{$urandom()}};
`else
        rdata_o <= 'x;
`endif
      end else begin
        rdata_o <= mem[raddr_i];
      end
    end
  end

endmodule
