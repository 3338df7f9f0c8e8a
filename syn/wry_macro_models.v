// =============================================================================
// wry_macro_models.v : gate-level simulation models of the ASAP7 RAM macros
// =============================================================================

// Read data is unknown after any cycle without a read, because the macros are
// not known to hold it. Logic that uses it later shows up as X.

module fakeram7_256x256 (
    output reg  [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);
  reg [255:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) mem[addr_in] <= wd_in;
      else if (we_in !== 1'b0) mem[addr_in] <= 256'bx;
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 256'bx;
    end
  end
endmodule

module fakeregfile_64x64 (
    output reg  [63:0] rdata_out,
    input  wire        rclk,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
  reg [63:0] mem[0:63];

  always @(posedge wclk) begin
    if (wen_in === 1'b1) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    else if (wen_in !== 1'b0) mem[waddr_in] <= 64'bx;
  end

  always @(posedge rclk) begin
    rdata_out <= (ren_in === 1'b1) ? mem[raddr_in] : 64'bx;
  end
endmodule

module fakeregfile_128x64 (
    output reg  [63:0] rdata_out,
    input  wire        rclk,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
  reg [63:0] mem[0:127];

  always @(posedge wclk) begin
    if (wen_in === 1'b1) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    else if (wen_in !== 1'b0) mem[waddr_in] <= 64'bx;
  end

  always @(posedge rclk) begin
    rdata_out <= (ren_in === 1'b1) ? mem[raddr_in] : 64'bx;
  end
endmodule
