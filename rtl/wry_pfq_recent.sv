// =============================================================================
// wry_pfq_recent.sv : set-indexed filter of recently issued lines
// =============================================================================

module wry_pfq_recent
  import wry_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  wry_pf_t  [PFQ_LANES-1:0]                lookup_i,
    input  logic     [PFQ_LANES-1:0]                lookup_xlat_i,
    input  logic     [PFQ_LANES-1:0][PC_HASH_W-1:0] lookup_ctx_i,
    output logic     [PFQ_LANES-1:0]                hit_o,
    input  logic                                    insert_valid_i,
    input  wry_pf_t                                 insert_i,
    input  logic                                    xlat_insert_valid_i,
    input  wry_xpf_t                                xlat_insert_i
);

  `include "wry_assert.svh"

  localparam int unsigned SET_W = $clog2(RECENT_SETS);
  localparam int unsigned WAY_W = $clog2(RECENT_WAYS);

  // Data lines are held with a zero context, so one compare serves both
  // classes.
  typedef struct packed {
    logic                 xlat;
    logic [PC_HASH_W-1:0] ctx;
    wry_pf_t              pf;
  } entry_t;

  function automatic logic [SET_W-1:0] set_of(logic [15:0] low);
    set_of = '0;
    for (int i = 0; i < 16 / SET_W; i++) begin
      set_of = set_of ^ low[i*SET_W+:SET_W];
    end
  endfunction

  entry_t [RECENT_SETS-1:0][RECENT_WAYS-1:0] entry_q;
  logic   [RECENT_SETS-1:0][RECENT_WAYS-1:0] valid_q;
  logic   [RECENT_SETS-1:0][      WAY_W-1:0] oldest_q;

  // ===========================================================================
  // Lookups
  // ===========================================================================
  always_comb begin
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      logic   [SET_W-1:0] set;
      entry_t             key;
      set = set_of(lookup_i[lane].line[15:0]);
      key = '{
          xlat: lookup_xlat_i[lane],
          ctx: lookup_xlat_i[lane] ? lookup_ctx_i[lane] : '0,
          pf: lookup_i[lane]
      };
      hit_o[lane] = 1'b0;
      for (int way = 0; way < RECENT_WAYS; way++) begin
        if (valid_q[set][way] && (entry_q[set][way] == key)) begin
          hit_o[lane] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Insertion over the oldest ways of the set
  // ===========================================================================
  // When both lines fall in one set the data line takes the oldest way and
  // the translation line the next one.
  logic   [SET_W-1:0] data_set;
  logic   [SET_W-1:0] xlat_set;
  logic               same_set;
  logic   [WAY_W-1:0] xlat_way;
  entry_t             data_entry;
  entry_t             xlat_entry;

  assign data_set = set_of(insert_i.line[15:0]);
  assign xlat_set = set_of(xlat_insert_i.vpn[15:0]);
  assign same_set = insert_valid_i && (data_set == xlat_set);
  assign xlat_way = oldest_q[xlat_set] + WAY_W'(same_set);
  assign data_entry = '{xlat: 1'b0, ctx: '0, pf: insert_i};
  assign xlat_entry = '{
          xlat: 1'b1,
          ctx: xlat_insert_i.ctx,
          pf: '{line: xlat_insert_i.vpn, part: xlat_insert_i.part, ns: xlat_insert_i.ns}
      };

  always_ff @(posedge clk_i) begin
    if (insert_valid_i) begin
      entry_q[data_set][oldest_q[data_set]] <= data_entry;
    end
    if (xlat_insert_valid_i) begin
      entry_q[xlat_set][xlat_way] <= xlat_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      oldest_q <= '0;
    end else begin
      for (int set = 0; set < RECENT_SETS; set++) begin
        logic data_here;
        logic xlat_here;
        data_here = insert_valid_i && (data_set == SET_W'(set));
        xlat_here = xlat_insert_valid_i && (xlat_set == SET_W'(set));
        oldest_q[set] <= oldest_q[set] + WAY_W'(data_here) + WAY_W'(xlat_here);
      end
      if (insert_valid_i) begin
        valid_q[data_set][oldest_q[data_set]] <= 1'b1;
      end
      if (xlat_insert_valid_i) begin
        valid_q[xlat_set][xlat_way] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // A line is never inserted twice, because the queues drop it as recent
  for (genvar way = 0; way < RECENT_WAYS; way++) begin : g_assert_way
    `WRY_ASSERT(
        recent_no_duplicate,
        insert_valid_i |-> !(valid_q[data_set][way] && (entry_q[data_set][way] == data_entry)))
    `WRY_ASSERT(
        recent_no_duplicate_xlat,
        xlat_insert_valid_i |-> !(valid_q[xlat_set][way] && (entry_q[xlat_set][way] == xlat_entry)))
  end
  `WRY_ASSERT_KNOWN(recent_insert_known, insert_valid_i)
  `WRY_ASSERT_KNOWN(recent_xlat_insert_known, xlat_insert_valid_i)

endmodule
