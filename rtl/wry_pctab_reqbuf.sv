// =============================================================================
// wry_pctab_reqbuf.sv : request queue and new-key budget of the PC table
// =============================================================================

module wry_pctab_reqbuf
  import wry_pkg::*;
#(
    parameter int unsigned DEPTH      = 8,
    parameter int unsigned CNT_W      = $clog2(DEPTH + 1),
    parameter int unsigned OWED_LIMIT = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [         1:0] in_valid_i,
    input  wry_md_req_t [         1:0] in_req_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output wry_md_req_t                out_o,
    output logic        [   CNT_W-1:0] count_o,
    output logic        [NUM_PART-1:0] part_busy_o,
    input  logic        [         3:0] hist_i,
    input  logic                       access_valid_i,
    input  logic        [PC_IDX_W-1:0] access_idx_i,
    input  logic                       access_alloc_i,
    input  logic                       access_new_key_i,
    input  logic                       new_train_i,
    input  logic        [PC_IDX_W-1:0] new_train_idx_i,
    output logic                       withhold_o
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
  // New-key budget
  // ===========================================================================
  // Each PC entry counts the new keys it made whose training has not yet
  // entered the queue. Those trainings can never be shed, so a new key is
  // withheld while the owed trainings and the queued requests reach the
  // limit. A count that may have gone stale is cleared rather than kept,
  // because an undercount only risks a wait for queue room while an
  // overcount would starve learning.
  localparam int unsigned OWED_W = 4;
  localparam int unsigned OWED_MAX = (1 << OWED_W) - 1;
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned NUM_GROUPS = PC_ENTRIES / GROUP_SIZE;
  localparam int unsigned GROUP_W = OWED_W + $clog2(GROUP_SIZE);
  localparam int unsigned OWED_SUM_W = GROUP_W + $clog2(NUM_GROUPS);
  localparam int unsigned AGE_W = 11;

  logic [    OWED_W-1:0] owed_q      [PC_ENTRIES];
  logic [    OWED_W-1:0] owed_d      [PC_ENTRIES];
  logic [PC_ENTRIES-1:0] touched_q;
  logic [PC_ENTRIES-1:0] touched_d;
  logic [     AGE_W-1:0] age_q;
  logic                  age_tick;
  logic [           3:0] hist_q;
  logic                  hist_valid;
  logic                  hist_change;
  logic [   GROUP_W-1:0] group_sum_q [NUM_GROUPS];
  logic [   GROUP_W-1:0] group_sum_d [NUM_GROUPS];
  logic [OWED_SUM_W-1:0] owed_sum_q;
  logic [OWED_SUM_W-1:0] owed_sum_d;
  logic                  withhold_q;

  assign age_tick    = age_q == '0;
  assign hist_valid  = (hist_i != '0) && (hist_i <= 4'(MAX_HIST));
  assign hist_change = hist_i != hist_q;

  always_comb begin
    for (int e = 0; e < PC_ENTRIES; e++) begin
      logic access_here;
      access_here  = access_valid_i && (access_idx_i == PC_IDX_W'(e));
      owed_d[e]    = owed_q[e];
      touched_d[e] = (touched_q[e] & ~age_tick) | access_here;
      if (age_tick && !touched_q[e]) begin
        owed_d[e] = '0;
      end
      if (new_train_i && (new_train_idx_i == PC_IDX_W'(e)) && (owed_d[e] != '0)) begin
        owed_d[e] = owed_d[e] - 1'b1;
      end
      if (access_here && access_alloc_i) begin
        owed_d[e] = '0;
      end
      if (access_here && access_new_key_i && hist_valid && (owed_d[e] != OWED_W'(OWED_MAX))) begin
        owed_d[e] = owed_d[e] + 1'b1;
      end
      if (hist_change) begin
        owed_d[e] = '0;
      end
    end
  end

  // The sum is taken in two registered steps and the decision a cycle later,
  // so the key decision sees owed counts three cycles old.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_sum_d[g] = '0;
      for (int m = 0; m < GROUP_SIZE; m++) begin
        group_sum_d[g] = group_sum_d[g] + GROUP_W'(owed_q[g*GROUP_SIZE+m]);
      end
    end
    owed_sum_d = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      owed_sum_d = owed_sum_d + OWED_SUM_W'(group_sum_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < PC_ENTRIES; e++) begin
        owed_q[e] <= '0;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_sum_q[g] <= '0;
      end
      touched_q  <= '0;
      age_q      <= '0;
      hist_q     <= '0;
      owed_sum_q <= '0;
      withhold_q <= 1'b0;
    end else begin
      for (int e = 0; e < PC_ENTRIES; e++) begin
        owed_q[e] <= owed_d[e];
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_sum_q[g] <= group_sum_d[g];
      end
      owed_sum_q <= owed_sum_d;
      touched_q  <= touched_d;
      age_q      <= age_q + 1'b1;
      hist_q     <= hist_i;
      withhold_q <= (owed_sum_q + OWED_SUM_W'(count_q)) >= OWED_SUM_W'(OWED_LIMIT);
    end
  end

  assign withhold_o = withhold_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_in_order, in_valid_i[1] |-> in_valid_i[0])
  `WRY_ASSERT(a_no_overflow, (32'(count_q) + 32'(push_count) - 32'(pop)) <= DEPTH)
  `WRY_ASSERT(a_valid_count, out_valid_q == (count_q != '0))
  `WRY_ASSERT(a_count, $countones(slot_valid_q) == 32'(count_q))
  `WRY_ASSUME_STABLE(a_out_stable, out_valid_o, out_ready_i, out_o)
  `WRY_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `WRY_ASSERT_KNOWN(a_withhold_known, withhold_o)
  `WRY_ASSERT(a_owed_bound, owed_q[new_train_idx_i] <= OWED_W'(MAX_HIST + 1))

endmodule
