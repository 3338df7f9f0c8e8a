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

`ifdef WRY_ASAP7_MACROS
  // ===========================================================================
  // Register-file macro tiling
  // ===========================================================================
  localparam int unsigned MACRO_W      = 64;
  localparam int unsigned MACRO_DEPTH  = (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS         = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS         = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_SEL_W    = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W        = COLS * MACRO_W;

  logic [PAD_W-1:0]               wdata_pad;
  logic [PAD_W-1:0]               wmask_pad;
  logic [ROWS-1:0][PAD_W-1:0]     rdata_row;
  logic [ROW_SEL_W-1:0]           rrow_q;
  logic [ROW_SEL_W-1:0]           rrow;
  logic [ROW_SEL_W-1:0]           wrow;
  logic [MACRO_ADDR_W-1:0]        raddr_low;
  logic [MACRO_ADDR_W-1:0]        waddr_low;

  assign wdata_pad = PAD_W'(wdata_i);
  assign wmask_pad = PAD_W'(wmask_i);
  assign raddr_low = MACRO_ADDR_W'(raddr_i);
  assign waddr_low = MACRO_ADDR_W'(waddr_i);

  if (ROWS > 1) begin : g_rows
    assign rrow = ROW_SEL_W'(raddr_i >> MACRO_ADDR_W);
    assign wrow = ROW_SEL_W'(waddr_i >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign rrow = '0;
    assign wrow = '0;
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rrow_q <= rrow;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (MACRO_DEPTH == 64) begin : g_rf64
        fakeregfile_64x64 u_macro (
          .rclk      (clk_i),
          .wclk      (clk_i),
          .ren_in    (re_i && (rrow == row)),
          .raddr_in  (raddr_low),
          .rdata_out (rdata_row[row][col*MACRO_W+:MACRO_W]),
          .wen_in    (we_i && (wrow == row)),
          .waddr_in  (waddr_low),
          .wmask_in  (wmask_pad[col*MACRO_W+:MACRO_W]),
          .wdata_in  (wdata_pad[col*MACRO_W+:MACRO_W])
        );
      end else begin : g_rf128
        fakeregfile_128x64 u_macro (
          .rclk      (clk_i),
          .wclk      (clk_i),
          .ren_in    (re_i && (rrow == row)),
          .raddr_in  (raddr_low),
          .rdata_out (rdata_row[row][col*MACRO_W+:MACRO_W]),
          .wen_in    (we_i && (wrow == row)),
          .waddr_in  (waddr_low),
          .wmask_in  (wmask_pad[col*MACRO_W+:MACRO_W]),
          .wdata_in  (wdata_pad[col*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  assign rdata_o = WIDTH'(rdata_row[rrow_q]);
`else
  // ===========================================================================
  // Simulation model
  // ===========================================================================
  logic [WIDTH-1:0] mem[DEPTH];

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
        rdata_o <= WIDTH'({(WIDTH + 31) / 32{$urandom()}});
`else
        rdata_o <= 'x;
`endif
      end else begin
        rdata_o <= mem[raddr_i];
      end
    end
  end
`endif

endmodule
