// =============================================================================
// wry_pfq_recent.sv : set-indexed filter of recently issued lines
// =============================================================================

module wry_pfq_recent
  import wry_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  wry_pf_t [PFQ_LANES-1:0] lookup_i,
    output logic    [PFQ_LANES-1:0] hit_o,
    input  logic                    insert_valid_i,
    input  wry_pf_t                 insert_i
);

  `include "wry_assert.svh"

  localparam int unsigned SET_W = $clog2(RECENT_SETS);
  localparam int unsigned WAY_W = $clog2(RECENT_WAYS);

  function automatic logic [SET_W-1:0] set_of(logic [15:0] low);
    set_of = '0;
    for (int i = 0; i < 16 / SET_W; i++) begin
      set_of = set_of ^ low[i*SET_W+:SET_W];
    end
  endfunction

  wry_pf_t [RECENT_SETS-1:0][RECENT_WAYS-1:0] entry_q;
  logic    [RECENT_SETS-1:0][RECENT_WAYS-1:0] valid_q;
  logic    [RECENT_SETS-1:0][      WAY_W-1:0] oldest_q;

  // ===========================================================================
  // Lookups
  // ===========================================================================
  always_comb begin
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      logic [SET_W-1:0] set;
      set         = set_of(lookup_i[lane].line[15:0]);
      hit_o[lane] = 1'b0;
      for (int way = 0; way < RECENT_WAYS; way++) begin
        if (valid_q[set][way] && (entry_q[set][way] == lookup_i[lane])) begin
          hit_o[lane] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Insertion over the oldest way of the set
  // ===========================================================================
  logic [SET_W-1:0] insert_set;

  assign insert_set = set_of(insert_i.line[15:0]);

  always_ff @(posedge clk_i) begin
    if (insert_valid_i) begin
      entry_q[insert_set][oldest_q[insert_set]] <= insert_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      oldest_q <= '0;
    end else if (insert_valid_i) begin
      valid_q[insert_set][oldest_q[insert_set]] <= 1'b1;
      oldest_q[insert_set]                      <= oldest_q[insert_set] + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // A line is never inserted twice, because the queue drops it as recent
  for (genvar way = 0; way < RECENT_WAYS; way++) begin : g_assert_way
    `WRY_ASSERT(
        recent_no_duplicate,
        insert_valid_i |-> !(valid_q[insert_set][way] && (entry_q[insert_set][way] == insert_i)))
  end
  `WRY_ASSERT_KNOWN(recent_insert_known, insert_valid_i)

endmodule
