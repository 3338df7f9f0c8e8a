// =============================================================================
// wry_mdc_update.sv : metadata cache updates in flight and result writes
// =============================================================================

module wry_mdc_update
  import wry_pkg::*;
#(
  localparam int unsigned KEY_W = PART_W + ROW_IDX_W
) (
  input logic clk_i,
  input logic rst_ni,

  // Trainings leaving the lookup stage
  input logic                  push_i,
  input logic                  push_settled_i,
  input logic                  push_install_i,
  input logic                  push_around_i,
  input logic [MDC_SLOT_W-1:0] push_slot_i,
  input logic [     KEY_W-1:0] push_key_i,

  // Lookup stage queries
  input  logic [ MDC_SET_W-1:0] set_i,
  input  logic [MDC_SLOT_W-1:0] slot_i,
  output logic [  MDC_WAYS-1:0] ways_o,
  output logic [  MDC_WAYS-1:0] settled_ways_o,
  output logic [  MDC_WAYS-1:0] install_ways_o,
  output logic                  slot_busy_o,
  output logic                  settled_slot_busy_o,
  output logic                  full_o,

  // Row check of the translation request head
  input  logic [KEY_W-1:0] row_key_i,
  output logic             row_busy_o,

  // Results of the row update engine
  input logic                  res_valid_i,
  input logic                  res_xlat_i,
  input logic                  res_changed_i,
  input logic [MDC_SLOT_W-1:0] res_slot_i,
  input wry_row_t              res_row_i,
  input logic                  data_lookup_i,

  // Result leaving this cycle
  output logic                  done_xlat_o,
  output logic                  write_o,
  output logic                  changed_o,
  output logic [MDC_SLOT_W-1:0] slot_o,
  output wry_row_t              row_o,
  output logic                  around_done_o,
  output logic                  around_changed_o,

  // Result held back by a yield
  output logic                  held_o,
  output logic [MDC_SLOT_W-1:0] held_slot_o,
  output wry_row_t              held_row_o,

  output logic [NUM_PART-1:0] busy_o
);

  `include "wry_assert.svh"

  localparam int unsigned IFQ_DEPTH = 8;
  localparam int unsigned IFQ_W = $clog2(IFQ_DEPTH);
  localparam int unsigned YIELD_W = $clog2(XWRITE_YIELD + 1);

  // ===========================================================================
  // Updates in flight, from the lookup stage until the result leaves
  // ===========================================================================
  logic [IFQ_DEPTH-1:0]                 ifq_valid_q;
  logic [IFQ_DEPTH-1:0]                 ifq_settled_q;
  logic [IFQ_DEPTH-1:0]                 ifq_install_q;
  logic [IFQ_DEPTH-1:0]                 ifq_around_q;
  logic [IFQ_DEPTH-1:0][MDC_SLOT_W-1:0] ifq_slot_q;
  logic [IFQ_DEPTH-1:0][     KEY_W-1:0] ifq_key_q;
  logic [    IFQ_W-1:0]                 ifq_wptr_q;
  logic [    IFQ_W-1:0]                 ifq_rptr_q;
  logic                                 done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ifq_valid_q   <= '0;
      ifq_settled_q <= '0;
      ifq_install_q <= '0;
      ifq_around_q  <= '0;
      ifq_slot_q    <= '0;
      ifq_key_q     <= '0;
      ifq_wptr_q    <= '0;
      ifq_rptr_q    <= '0;
    end else begin
      if (done) begin
        ifq_valid_q[ifq_rptr_q] <= 1'b0;
        ifq_rptr_q              <= ifq_rptr_q + IFQ_W'(1);
      end
      if (push_i) begin
        ifq_valid_q[ifq_wptr_q]   <= 1'b1;
        ifq_settled_q[ifq_wptr_q] <= push_settled_i;
        ifq_install_q[ifq_wptr_q] <= push_install_i;
        ifq_around_q[ifq_wptr_q]  <= push_around_i;
        ifq_slot_q[ifq_wptr_q]    <= push_slot_i;
        ifq_key_q[ifq_wptr_q]     <= push_key_i;
        ifq_wptr_q                <= ifq_wptr_q + IFQ_W'(1);
      end
    end
  end

  assign full_o = &ifq_valid_q;

  // Ways of the lookup set with an update in flight
  always_comb begin
    ways_o              = '0;
    settled_ways_o      = '0;
    install_ways_o      = '0;
    slot_busy_o         = 1'b0;
    settled_slot_busy_o = 1'b0;
    for (int i = 0; i < IFQ_DEPTH; i++) begin
      if (ifq_valid_q[i] && ifq_slot_q[i][MDC_SLOT_W-1:MDC_WAY_W] == set_i) begin
        ways_o[ifq_slot_q[i][MDC_WAY_W-1:0]] = 1'b1;
        if (ifq_settled_q[i]) begin
          settled_ways_o[ifq_slot_q[i][MDC_WAY_W-1:0]] = 1'b1;
        end
        if (ifq_install_q[i]) begin
          install_ways_o[ifq_slot_q[i][MDC_WAY_W-1:0]] = 1'b1;
        end
      end
      if (ifq_valid_q[i] && ifq_slot_q[i] == slot_i) begin
        slot_busy_o = 1'b1;
        if (ifq_settled_q[i]) begin
          settled_slot_busy_o = 1'b1;
        end
      end
    end
  end

  // Row check and busy partitions
  always_comb begin
    row_busy_o = 1'b0;
    busy_o     = '0;
    for (int i = 0; i < IFQ_DEPTH; i++) begin
      if (ifq_valid_q[i] && ifq_key_q[i] == row_key_i) begin
        row_busy_o = 1'b1;
      end
      if (ifq_valid_q[i]) begin
        busy_o[ifq_key_q[i][KEY_W-1:ROW_IDX_W]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Result write
  // ===========================================================================
  // A translation row yields the data-array port while a data predict or
  // training is in S1, for at most XWRITE_YIELD cycles. The yield is decided
  // from flops and does not wait for the tag compare, so a data lookup that
  // will not read can also be yielded to.
  //
  // One result is held at most. A held result leaves in the cycle the next
  // one arrives, which keeps results in order without a deeper queue.
  logic                  hold_valid_q;
  logic                  hold_xlat_q;
  logic                  hold_changed_q;
  logic [MDC_SLOT_W-1:0] hold_slot_q;
  wry_row_t              hold_row_q;
  logic [   YIELD_W-1:0] yield_count_q;

  logic                  cur_valid;
  logic                  cur_xlat;
  logic                  cur_changed;
  logic                  cur_write;
  logic                  cur_around;
  logic                  yield;

  assign cur_valid   = hold_valid_q || res_valid_i;
  assign cur_xlat    = hold_valid_q ? hold_xlat_q : res_xlat_i;
  assign cur_changed = hold_valid_q ? hold_changed_q : res_changed_i;
  assign slot_o      = hold_valid_q ? hold_slot_q : res_slot_i;
  assign row_o       = hold_valid_q ? hold_row_q : res_row_i;

  // An installing result is written whatever its outcome. A written-around
  // result has no way of its own and goes to the miss handling instead.
  assign cur_around = ifq_around_q[ifq_rptr_q];
  assign cur_write  = cur_valid && !cur_around && (cur_changed || ifq_install_q[ifq_rptr_q]);
  assign yield     = cur_write && cur_xlat && data_lookup_i && (yield_count_q < YIELD_W'(XWRITE_YIELD))
                   && !(hold_valid_q && res_valid_i);

  assign done        = cur_valid && !yield;
  assign done_xlat_o = done && cur_xlat;
  assign write_o     = cur_write && !yield;
  assign changed_o   = write_o && cur_changed;

  assign around_done_o    = done && cur_around;
  assign around_changed_o = cur_changed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q   <= 1'b0;
      hold_xlat_q    <= 1'b0;
      hold_changed_q <= 1'b0;
      hold_slot_q    <= '0;
      yield_count_q  <= '0;
    end else begin
      if (res_valid_i && (yield || hold_valid_q)) begin
        hold_valid_q   <= 1'b1;
        hold_xlat_q    <= res_xlat_i;
        hold_changed_q <= res_changed_i;
        hold_slot_q    <= res_slot_i;
      end else if (done) begin
        hold_valid_q <= 1'b0;
      end
      yield_count_q <= yield ? yield_count_q + YIELD_W'(1) : '0;
    end
  end

  // Row data has no reset
  always_ff @(posedge clk_i) begin
    if (res_valid_i && (yield || hold_valid_q)) begin
      hold_row_q <= res_row_i;
    end
  end

  assign held_o      = hold_valid_q;
  assign held_slot_o = hold_slot_q;
  assign held_row_o  = hold_row_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_ifq_no_overflow, push_i |-> !ifq_valid_q[ifq_wptr_q] || done)
  `WRY_ASSERT(a_ifq_no_underflow, done |-> ifq_valid_q[ifq_rptr_q])
  `WRY_ASSERT(a_ifq_in_order, done |-> slot_o == ifq_slot_q[ifq_rptr_q])
  `WRY_ASSERT(a_result_not_lost, (hold_valid_q && res_valid_i) |-> done)
  `WRY_ASSERT(a_yield_bound, yield |-> yield_count_q < YIELD_W'(XWRITE_YIELD))
  `WRY_ASSERT(a_yield_xlat_only, yield |-> cur_xlat)
  `WRY_ASSERT(a_around_data_only, around_done_o |-> !cur_xlat)
  `WRY_ASSERT(a_around_not_install, push_i |-> !(push_around_i && push_install_i))

endmodule
