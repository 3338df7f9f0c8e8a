// =============================================================================
// wry_mdc_data.sv : metadata cache data array, four banks
// =============================================================================

module wry_mdc_data
  import wry_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      ls_allow_i,
  input  logic                      ce_i,
  input  logic                      we_i,
  input  logic     [MDC_SLOT_W-1:0] slot_i,
  input  wry_row_t                  wdata_i,
  output wry_row_t                  rdata_o
);

  // A bank is never made shallower than the macro, because the RAM wrapper
  // has no macro of a smaller depth. Sets of a reduced size set leave the
  // upper rows unused.
  localparam int unsigned MACRO_ROWS = 256;
  localparam int unsigned BANKS = MDC_WAYS / 2;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_ROWS = (2 * MDC_SETS > MACRO_ROWS) ? 2 * MDC_SETS : MACRO_ROWS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ROWS);
  localparam int unsigned HALF_W = ROW_BITS / 2;

  logic [  MDC_SET_W-1:0]               set;
  logic [  MDC_WAY_W-1:0]               way;
  logic [     BANK_W-1:0]               bank;
  logic [BANK_ADDR_W-1:0]               addr;
  logic [     BANK_W-1:0]               rd_bank_q;
  logic [      BANKS-1:0][ROW_BITS-1:0] bank_rdata;

  // Slot is {set, way}; ways 2b and 2b+1 share bank b
  assign set  = slot_i[MDC_SLOT_W-1:MDC_WAY_W];
  assign way  = slot_i[MDC_WAY_W-1:0];
  assign bank = way[MDC_WAY_W-1:1];
  assign addr = BANK_ADDR_W'({way[0], set});

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_ce;

    assign bank_ce = ce_i && (bank == BANK_W'(b));

    wry_ram_1p #(
        .DEPTH(BANK_ROWS),
        .WIDTH(HALF_W)
    ) u_lo (
        .clk_i  (clk_i),
        .ce_i   (bank_ce),
        .we_i   (we_i),
        .ls_i   (ls_allow_i && !bank_ce),
        .addr_i (addr),
        .wdata_i(wdata_i[HALF_W-1:0]),
        .rdata_o(bank_rdata[b][HALF_W-1:0])
    );

    wry_ram_1p #(
        .DEPTH(BANK_ROWS),
        .WIDTH(HALF_W)
    ) u_hi (
        .clk_i  (clk_i),
        .ce_i   (bank_ce),
        .we_i   (we_i),
        .ls_i   (ls_allow_i && !bank_ce),
        .addr_i (addr),
        .wdata_i(wdata_i[ROW_BITS-1:HALF_W]),
        .rdata_o(bank_rdata[b][ROW_BITS-1:HALF_W])
    );
  end

  // Read bank select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (ce_i && !we_i) begin
      rd_bank_q <= bank;
    end
  end

  assign rdata_o = wry_row_t'(bank_rdata[rd_bank_q]);

endmodule
