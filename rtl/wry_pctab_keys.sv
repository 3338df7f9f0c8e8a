// =============================================================================
// wry_pctab_keys.sv : key list arrays of the PC table
// =============================================================================

module wry_pctab_keys
  import wry_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             we_i,
    input  logic            [  PC_IDX_W-1:0] widx_i,
    input  logic            [KEY_SLOT_W-1:0] wslot_i,
    input  logic            [    LINE_W-1:0] wline_i,
    input  logic            [     ACC_W-1:0] wacc_i,
    input  logic            [  PC_IDX_W-1:0] rd_idx_i,
    output logic            [  PC_IDX_W-1:0] rd_idx_o,
    output wry_key_slot_t   [ KEY_SLOTS-1:0] rd_data_o
);

  `include "wry_assert.svh"

  typedef struct packed {
    logic [ACC_W-1:0]  acc;
    logic [LINE_W-1:0] line;
  } key_rec_t;

  localparam int unsigned KEY_REC_W = $bits(key_rec_t);

  // One array per slot, so a write meets a read of the same entry only in the
  // slot it writes, and that slot is forwarded.
  key_rec_t                  wr_rec;
  key_rec_t [ KEY_SLOTS-1:0] rdata;
  logic     [  PC_IDX_W-1:0] rd_idx_q;
  logic                      fwd_valid_q;
  logic     [  PC_IDX_W-1:0] fwd_idx_q;
  logic     [KEY_SLOT_W-1:0] fwd_slot_q;
  key_rec_t                  fwd_rec_q;

  assign wr_rec.acc  = wacc_i;
  assign wr_rec.line = wline_i;

  for (genvar s = 0; s < KEY_SLOTS; s++) begin : g_slot
    wry_ram_1r1w #(
        .DEPTH(PC_ENTRIES),
        .WIDTH(KEY_REC_W)
    ) u_keys (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(rd_idx_i),
        .rdata_o(rdata[s]),
        .we_i   (we_i && (wslot_i == KEY_SLOT_W'(s))),
        .waddr_i(widx_i),
        .wmask_i({KEY_REC_W{1'b1}}),
        .wdata_i(wr_rec)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_idx_q    <= '0;
      fwd_valid_q <= 1'b0;
      fwd_idx_q   <= '0;
      fwd_slot_q  <= '0;
      fwd_rec_q   <= '0;
    end else begin
      rd_idx_q    <= rd_idx_i;
      fwd_valid_q <= we_i;
      if (we_i) begin
        fwd_idx_q  <= widx_i;
        fwd_slot_q <= wslot_i;
        fwd_rec_q  <= wr_rec;
      end
    end
  end

  // Valid bits are the PC table's flops; only line and index come from here.
  always_comb begin
    for (int s = 0; s < KEY_SLOTS; s++) begin
      key_rec_t rec;
      rec = rdata[s];
      if (fwd_valid_q && (fwd_idx_q == rd_idx_q) && (fwd_slot_q == KEY_SLOT_W'(s))) begin
        rec = fwd_rec_q;
      end
      rd_data_o[s].valid = 1'b0;
      rd_data_o[s].line  = rec.line;
      rd_data_o[s].acc   = rec.acc;
    end
  end

  assign rd_idx_o = rd_idx_q;

  `WRY_ASSERT_KNOWN(a_we_known, we_i)

endmodule
