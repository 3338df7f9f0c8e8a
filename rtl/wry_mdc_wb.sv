// =============================================================================
// wry_mdc_wb.sv : metadata cache writeback buffer
// =============================================================================

module wry_mdc_wb
  import wry_pkg::*;
#(
  localparam int unsigned KEY_W = PART_W + ROW_IDX_W
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic [NUM_PART-1:0] part_drop_i,

  // Lookups from the lookup stage
  input  logic [KEY_W-1:0] miss_key_i,
  output logic             miss_hit_o,
  output logic [ WB_W-1:0] miss_idx_o,
  input  logic [KEY_W-1:0] vic_key_i,
  output logic             vic_hit_o,
  output logic [ WB_W-1:0] vic_idx_o,
  output logic             vic_open_o,
  output logic             free_valid_o,
  output logic [ WB_W-1:0] free_idx_o,

  // Entry updates
  input  logic                 alloc_valid_i,
  input  logic     [ WB_W-1:0] alloc_idx_i,
  input  logic     [KEY_W-1:0] alloc_key_i,
  input  logic                 replace_valid_i,
  input  logic     [ WB_W-1:0] replace_idx_i,
  input  logic                 cap_valid_i,
  input  logic     [ WB_W-1:0] cap_idx_i,
  input  wry_row_t             cap_data_i,
  input  logic                 pin_valid_i,
  input  logic     [ WB_W-1:0] pin_idx_i,
  input  logic                 unpin_valid_i,
  input  logic     [ WB_W-1:0] unpin_idx_i,
  input  logic     [ WB_W-1:0] rd_idx_i,
  output wry_row_t             rd_data_o,

  // Write port to wry_mdmem
  output logic        wb_req_valid_o,
  input  logic        wb_req_ready_i,
  output wry_wb_req_t wb_req_o,
  input  logic        wb_rsp_valid_i,
  input  wry_wb_rsp_t wb_rsp_i,

  output logic [NUM_PART-1:0] part_busy_o,
  output logic                writeback_o,
  output logic                discard_o
);

  `include "wry_assert.svh"

  typedef enum logic [1:0] {
    WB_FREE    = 2'd0,
    WB_PENDING = 2'd1,
    WB_ISSUED  = 2'd2,
    WB_DONE    = 2'd3
  } wb_state_e;

  wb_state_e   [NUM_WB-1:0]            state_q;
  wb_state_e   [NUM_WB-1:0]            state_d;
  logic        [NUM_WB-1:0][KEY_W-1:0] key_q;
  logic        [NUM_WB-1:0]            data_ok_q;
  logic        [NUM_WB-1:0]            pinned_q;
  logic        [NUM_WB-1:0]            pinned_d;
  logic        [NUM_WB-1:0]            refilled_q;
  logic        [NUM_WB-1:0]            counted_q;
  wry_row_t    [NUM_WB-1:0]            data_q;

  logic                                out_valid_q;
  wry_wb_req_t                         out_q;
  logic                                out_load;
  logic                                out_drop;
  logic                                out_free;
  logic                                drop_found;
  logic        [  WB_W-1:0]            drop_idx;
  logic                                drop_any;
  logic        [  WB_W-1:0]            drop_sel;
  logic        [NUM_WB-1:0]            drop_entry;
  logic                                issue_found;
  logic        [  WB_W-1:0]            issue_idx;
  logic        [  WB_W-1:0]            issue_slot;

  // ===========================================================================
  // Lookups
  // ===========================================================================
  always_comb begin
    miss_hit_o   = 1'b0;
    miss_idx_o   = '0;
    vic_hit_o    = 1'b0;
    vic_idx_o    = '0;
    free_valid_o = 1'b0;
    free_idx_o   = '0;
    for (int i = NUM_WB - 1; i >= 0; i--) begin
      if (state_q[i] != WB_FREE && key_q[i] == miss_key_i) begin
        miss_hit_o = 1'b1;
        miss_idx_o = WB_W'(i);
      end
      if (state_q[i] != WB_FREE && key_q[i] == vic_key_i) begin
        vic_hit_o = 1'b1;
        vic_idx_o = WB_W'(i);
      end
      if (state_q[i] == WB_FREE) begin
        free_valid_o = 1'b1;
        free_idx_o   = WB_W'(i);
      end
    end
  end

  // A buffered row can still take newer data until it is copied to the port
  assign vic_open_o = (state_q[vic_idx_o] == WB_PENDING);

  assign rd_data_o  = data_q[rd_idx_i];

  // ===========================================================================
  // Issue selection
  // ===========================================================================
  // The entries are read through an unsigned index of the entry width, so
  // that no bound of the loop can read past the last entry and leave the
  // choice to the synthesis tool. A size cast of the loop variable alone would
  // stay signed and read out of range for the upper half.
  always_comb begin
    issue_found = 1'b0;
    issue_idx   = '0;
    issue_slot  = '0;
    for (int i = NUM_WB - 1; i >= 0; i--) begin
      issue_slot = WB_W'(i);
      if (state_q[issue_slot] == WB_PENDING && data_ok_q[issue_slot]
          && !part_drop_i[key_q[issue_slot][KEY_W-1:ROW_IDX_W]]
          && !(replace_valid_i && replace_idx_i == issue_slot)) begin
        issue_found = 1'b1;
        issue_idx   = issue_slot;
      end
    end
  end

  // ===========================================================================
  // Discard of a dropped partition
  // ===========================================================================
  // A write in the request register is withdrawn in the cycle its partition
  // is dropped, because it has not been handed over yet. Pending entries go
  // one per cycle after it, once their data has been captured.
  // An entry that takes newer data in this cycle waits for its capture, since
  // evictions of a dropped partition still come here to be counted.
  assign out_drop = out_valid_q && part_drop_i[out_q.part];
  assign out_free = !out_valid_q || wb_req_ready_i || out_drop;
  assign out_load = issue_found && out_free;

  always_comb begin
    drop_found = 1'b0;
    drop_idx   = '0;
    for (int i = NUM_WB - 1; i >= 0; i--) begin
      if (state_q[i] == WB_PENDING && data_ok_q[i] && part_drop_i[key_q[i][KEY_W-1:ROW_IDX_W]]
          && !(replace_valid_i && replace_idx_i == WB_W'(i))) begin
        drop_found = 1'b1;
        drop_idx   = WB_W'(i);
      end
    end
  end

  assign drop_any = out_drop || drop_found;
  assign drop_sel = out_drop ? out_q.id : drop_idx;

  always_comb begin
    drop_entry = '0;
    if (drop_any) begin
      drop_entry[drop_sel] = 1'b1;
    end
  end

  // ===========================================================================
  // Discard count
  // ===========================================================================
  // A row refilled from its entry can be cached dirty while the entry waits,
  // so it can be discarded from the buffer and again as an eviction of the
  // cached copy. The row of a discarded refilled entry is kept per partition
  // and entry until the drop of that partition ends, and its eviction is not
  // counted again. A single slot per entry would be overwritten when the
  // entry is refilled and discarded again by an overlapping drop of another
  // partition.
  logic [NUM_PART-1:0][NUM_WB-1:0]                gone_valid_q;
  logic [NUM_PART-1:0][NUM_WB-1:0][ROW_IDX_W-1:0] gone_row_q;
  logic                                           gone_hit;
  logic [  PART_W-1:0]                            vic_part;
  logic [  NUM_WB-1:0][PART_W-1:0]                entry_part;
  logic [  NUM_WB-1:0]                            gone_set;

  assign vic_part = vic_key_i[KEY_W-1:ROW_IDX_W];

  always_comb begin
    gone_hit = 1'b0;
    for (int i = 0; i < NUM_WB; i++) begin
      entry_part[i] = key_q[i][KEY_W-1:ROW_IDX_W];
      gone_set[i]   = drop_entry[i] && (refilled_q[i] || (pin_valid_i && pin_idx_i == WB_W'(i)));
      if (gone_valid_q[vic_part][i] && gone_row_q[vic_part][i] == vic_key_i[ROW_IDX_W-1:0]) begin
        gone_hit = 1'b1;
      end
    end
  end

  assign discard_o = drop_any && !counted_q[drop_sel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refilled_q   <= '0;
      counted_q    <= '0;
      gone_valid_q <= '0;
      gone_row_q   <= '0;
    end else begin
      for (int p = 0; p < NUM_PART; p++) begin
        if (!part_drop_i[p]) begin
          gone_valid_q[p] <= '0;
        end
      end

      for (int i = 0; i < NUM_WB; i++) begin
        if (pin_valid_i && pin_idx_i == WB_W'(i)) begin
          refilled_q[i] <= 1'b1;
        end
        if (alloc_valid_i && alloc_idx_i == WB_W'(i)) begin
          refilled_q[i] <= 1'b0;
          counted_q[i]  <= gone_hit;
        end
        if (gone_set[i]) begin
          gone_valid_q[entry_part[i]][i] <= 1'b1;
          gone_row_q[entry_part[i]][i]   <= key_q[i][ROW_IDX_W-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================
  always_comb begin
    state_d  = state_q;
    pinned_d = pinned_q;
    for (int i = 0; i < NUM_WB; i++) begin
      if (pin_valid_i && pin_idx_i == WB_W'(i)) begin
        pinned_d[i] = 1'b1;
      end
      if (unpin_valid_i && unpin_idx_i == WB_W'(i)) begin
        pinned_d[i] = 1'b0;
      end
    end
    for (int i = 0; i < NUM_WB; i++) begin
      if (alloc_valid_i && alloc_idx_i == WB_W'(i)) begin
        state_d[i] = WB_PENDING;
      end
      if (out_load && issue_idx == WB_W'(i)) begin
        state_d[i] = WB_ISSUED;
      end
      // The data stays while a miss that was served from it has not copied it.
      // A write dropped before its AW goes back to pending, where the drop
      // scan discards and counts it as it does a write never handed over.
      if (wb_rsp_valid_i && wb_rsp_i.id == WB_W'(i)) begin
        if (wb_rsp_i.dropped) begin
          state_d[i] = WB_PENDING;
        end else begin
          state_d[i] = pinned_d[i] ? WB_DONE : WB_FREE;
        end
      end
      if (drop_entry[i]) begin
        state_d[i] = pinned_d[i] ? WB_DONE : WB_FREE;
      end
      if (state_q[i] == WB_DONE && !pinned_d[i]) begin
        state_d[i] = WB_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= {NUM_WB{WB_FREE}};
      key_q     <= '0;
      data_ok_q <= '0;
      pinned_q  <= '0;
    end else begin
      state_q  <= state_d;
      pinned_q <= pinned_d;
      for (int i = 0; i < NUM_WB; i++) begin
        if (alloc_valid_i && alloc_idx_i == WB_W'(i)) begin
          key_q[i]     <= alloc_key_i;
          data_ok_q[i] <= 1'b0;
        end
        if (cap_valid_i && cap_idx_i == WB_W'(i)) begin
          data_ok_q[i] <= 1'b1;
        end
        if (replace_valid_i && replace_idx_i == WB_W'(i)) begin
          data_ok_q[i] <= 1'b0;
        end
      end
    end
  end

  // Row data has no reset
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_WB; i++) begin
      if (cap_valid_i && cap_idx_i == WB_W'(i)) begin
        data_q[i] <= cap_data_i;
      end
    end
  end

  // ===========================================================================
  // Write request register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
      out_q.id    <= issue_idx;
      out_q.part  <= key_q[issue_idx][KEY_W-1:ROW_IDX_W];
      out_q.row   <= key_q[issue_idx][ROW_IDX_W-1:0];
      out_q.data  <= data_q[issue_idx];
    end else if (wb_req_ready_i || out_drop) begin
      out_valid_q <= 1'b0;
    end
  end

  // A write counts as written at its response, since a write handed over can
  // still be dropped before its AW
  assign wb_req_valid_o = out_valid_q && !out_drop;
  assign wb_req_o       = out_q;
  assign writeback_o    = wb_rsp_valid_i && !wb_rsp_i.dropped;

  // A failed write frees its entry like any other; the partition is disabled
  // and invalidated elsewhere.
  logic unused;

  assign unused = wb_rsp_i.err;

  always_comb begin
    part_busy_o = '0;
    for (int i = 0; i < NUM_WB; i++) begin
      if (state_q[i] != WB_FREE) begin
        part_busy_o[key_q[i][KEY_W-1:ROW_IDX_W]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_wb_req_stable, (wb_req_valid_o && !wb_req_ready_i) |=> ((wb_req_valid_o && $stable
                               (wb_req_o)) || out_drop))
  `WRY_ASSERT(a_wb_req_not_dropped, wb_req_valid_o |-> !part_drop_i[wb_req_o.part])
  `WRY_ASSERT(a_wb_alloc_free, alloc_valid_i |-> state_q[alloc_idx_i] == WB_FREE)
  `WRY_ASSERT(a_wb_replace_open, replace_valid_i |-> state_q[replace_idx_i] == WB_PENDING)
  `WRY_ASSERT(a_wb_rsp_issued, wb_rsp_valid_i |-> state_q[wb_rsp_i.id] == WB_ISSUED)
  `WRY_ASSERT(a_wb_rsp_drop_fenced,
              (wb_rsp_valid_i && wb_rsp_i.dropped) |->
              (part_drop_i[key_q[wb_rsp_i.id][KEY_W-1:ROW_IDX_W]] && data_ok_q[wb_rsp_i.id]))
  `WRY_ASSERT(a_wb_cap_pending, cap_valid_i |-> state_q[cap_idx_i] == WB_PENDING)
  `WRY_ASSERT(a_wb_done_pinned, state_q[vic_idx_o] == WB_DONE |-> pinned_q[vic_idx_o])

  // A kept row is never overwritten within the drop of its partition
  for (genvar i = 0; i < NUM_WB; i++) begin : g_gone
    `WRY_ASSERT(a_wb_gone_once, gone_set[i] |-> !gone_valid_q[entry_part[i]][i])
  end

  // One buffered write per row
  for (genvar i = 0; i < NUM_WB; i++) begin : g_uniq
    for (genvar j = i + 1; j < NUM_WB; j++) begin : g_pair
      `WRY_ASSERT(a_wb_one_per_row,
                  !(state_q[i] != WB_FREE && state_q[j] != WB_FREE && key_q[i] == key_q[j]))
`ifdef FORMAL
      f_wb_one_per_row :
      assert property (@(posedge clk_i) !rst_ni || !(state_q[i] != WB_FREE
                                         && state_q[j] != WB_FREE && key_q[i] == key_q[j]));
`endif
    end
  end

endmodule
