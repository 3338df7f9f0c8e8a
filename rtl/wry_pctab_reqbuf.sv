// =============================================================================
// wry_pctab_reqbuf.sv : request queue of the PC table
// =============================================================================

module wry_pctab_reqbuf
  import wry_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [         1:0] in_valid_i,
    input  wry_md_req_t [         1:0] in_req_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output wry_md_req_t                out_o,
    output logic        [   CNT_W-1:0] count_o,
    output logic        [NUM_PART-1:0] part_busy_o
);

  `include "wry_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);

  wry_md_req_t [DEPTH-1:0] req_q;
  logic        [DEPTH-1:0] slot_valid_q;
  logic        [PTR_W-1:0] rd_ptr_q;
  logic        [PTR_W-1:0] wr_ptr_q;
  logic        [CNT_W-1:0] count_q;
  logic                    out_valid_q;
  logic                    pop;
  logic        [      1:0] push_count;
  logic        [CNT_W-1:0] count_d;

  // ===========================================================================
  // Output
  // ===========================================================================
  // Requests enter at the clock edge only, so the valid and the payload seen
  // by the metadata cache come from flops.
  assign out_valid_o = out_valid_q;
  assign out_o       = req_q[rd_ptr_q];
  assign pop         = out_valid_q & out_ready_i;
  assign push_count  = 2'(in_valid_i[0]) + 2'(in_valid_i[1]);
  assign count_d     = count_q + CNT_W'(push_count) - CNT_W'(pop);

  // ===========================================================================
  // Storage
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q        <= '0;
      slot_valid_q <= '0;
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      count_q      <= '0;
      out_valid_q  <= 1'b0;
    end else begin
      if (pop) begin
        slot_valid_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q               <= rd_ptr_q + 1'b1;
      end
      if (in_valid_i[0]) begin
        req_q[wr_ptr_q]        <= in_req_i[0];
        slot_valid_q[wr_ptr_q] <= 1'b1;
      end
      if (in_valid_i[1]) begin
        req_q[wr_ptr_q+1'b1]        <= in_req_i[1];
        slot_valid_q[wr_ptr_q+1'b1] <= 1'b1;
      end
      wr_ptr_q    <= wr_ptr_q + PTR_W'(push_count);
      count_q     <= count_d;
      out_valid_q <= count_d != '0;
    end
  end

  assign count_o = count_q;

  always_comb begin
    part_busy_o = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (slot_valid_q[i]) begin
        part_busy_o[req_q[i].part] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_in_order, in_valid_i[1] |-> in_valid_i[0])
  `WRY_ASSERT(a_no_overflow, (32'(count_q) + 32'(push_count) - 32'(pop)) <= DEPTH)
  `WRY_ASSERT(a_valid_count, out_valid_q == (count_q != '0))
  `WRY_ASSERT(a_count, $countones(slot_valid_q) == 32'(count_q))
  `WRY_ASSUME_STABLE(a_out_stable, out_valid_o, out_ready_i, out_o)
  `WRY_ASSERT_KNOWN(a_out_valid_known, out_valid_o)

endmodule
