// =============================================================================
// fill_hold_props.sv : fill register release bound
// =============================================================================

module fill_hold_props
  import wry_pkg::*;
#(
  parameter int unsigned RELEASE_BOUND = REPLAY_DEPTH + 2
) (
  input logic clk_i,
  input logic rst_ni,
  input logic fr_closed,
  input logic fr_release,
  input logic s1_valid,
  input logic s1_adv,
  input logic s0_stall
);

  localparam int unsigned COUNT_W = 16;

  // Closed cycles in which the lookup stage can move
  logic               free_cycle;
  logic [COUNT_W-1:0] free_count_q;
  logic [COUNT_W-1:0] worst_q;

  assign free_cycle = !(s1_valid && !s1_adv) && !s0_stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= '0;
      worst_q      <= '0;
    end else begin
      if (!fr_closed || fr_release) begin
        free_count_q <= '0;
      end else if (free_cycle) begin
        free_count_q <= free_count_q + COUNT_W'(1);
      end
      if (free_count_q > worst_q) begin
        worst_q <= free_count_q;
      end
    end
  end

  a_fill_release_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fr_closed || free_count_q <= COUNT_W'(RELEASE_BOUND))
    else $error("assertion a_fill_release_bound failed after %0d free cycles", free_count_q);

  final begin
    $display("fill_hold_props: most free cycles of a closed fill register %0d, bound %0d", worst_q,
             RELEASE_BOUND);
  end

endmodule

bind wry_mdc fill_hold_props u_fill_hold_props (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .fr_closed (fr_closed),
  .fr_release(u_miss.fr_release),
  .s1_valid  (s1_valid),
  .s1_adv    (s1_adv),
  .s0_stall  (s0_stall)
);
