// =============================================================================
// wry_mdc_walk.sv : partition flush and invalidate walker
// =============================================================================

module wry_mdc_walk
  import wry_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          walk_valid_i,
  input  wry_walk_cmd_t                 walk_cmd_i,
  input  logic          [ NUM_PART-1:0] drain_busy_i,
  input  logic          [ NUM_PART-1:0] part_busy_i,
  input  logic                          step_in_pipe_i,
  output logic                          step_valid_o,
  output logic          [MDC_SET_W-1:0] step_set_o,
  input  logic                          step_take_i,
  input  logic                          step_done_i,
  input  logic                          step_retry_i,
  input  logic                          wb_free_i,
  output wry_walk_cmd_t                 cmd_o,
  output logic                          walk_done_o
);

  `include "wry_assert.svh"

  typedef enum logic [1:0] {
    W_IDLE   = 2'd0,
    W_DRAIN  = 2'd1,
    W_SETS   = 2'd2,
    W_FINISH = 2'd3
  } walk_state_e;

  walk_state_e                   state_q;
  wry_walk_cmd_t                 cmd_q;
  logic          [MDC_SET_W-1:0] set_q;
  logic                          wait_q;
  logic                          done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= W_IDLE;
      cmd_q   <= '0;
      set_q   <= '0;
      wait_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        W_IDLE: begin
          if (walk_valid_i && walk_cmd_i.kind != WALK_NONE) begin
            cmd_q   <= walk_cmd_i;
            state_q <= W_DRAIN;
          end
        end

        // Work of the partition already past admission must land first
        W_DRAIN: begin
          if (!drain_busy_i[cmd_q.part]) begin
            set_q   <= '0;
            wait_q  <= 1'b0;
            state_q <= W_SETS;
          end
        end

        // A step that found no writeback entry has left the lookup stage with
        // its set unfinished. It is issued again once an entry is free, so
        // that requests, fills and replays use the stage in the meantime.
        W_SETS: begin
          if (step_retry_i) begin
            wait_q <= 1'b1;
          end else if (wait_q && wb_free_i) begin
            wait_q <= 1'b0;
          end
          if (step_done_i) begin
            set_q <= set_q + MDC_SET_W'(1);
            if (set_q == MDC_SET_W'(MDC_SETS - 1)) begin
              state_q <= W_FINISH;
            end
          end
        end

        W_FINISH: begin
          if (!step_in_pipe_i && !part_busy_i[cmd_q.part]) begin
            done_q  <= 1'b1;
            state_q <= W_IDLE;
          end
        end

        default: state_q <= W_IDLE;
      endcase
    end
  end

  // One step at a time, so the cycle after each step is open to requests
  assign step_valid_o = (state_q == W_SETS) && !wait_q && !step_in_pipe_i;
  assign step_set_o   = set_q;
  assign walk_done_o  = done_q;

  // The dirty rows of an invalidate are evicted as for a flush. The
  // writeback buffer discards the rows of a dropped partition and counts
  // each row once, which the lookup stage alone cannot do.
  always_comb begin
    cmd_o = cmd_q;
    if (cmd_q.kind == WALK_INVALIDATE) begin
      cmd_o.kind = WALK_FLUSH;
    end
  end

  `WRY_ASSERT(a_walk_one_at_a_time, walk_valid_i |-> state_q == W_IDLE)
  `WRY_ASSERT(a_walk_step_known,
              (step_done_i || step_retry_i) |-> (state_q == W_SETS && step_in_pipe_i))
  `WRY_ASSERT(a_walk_step_single, step_take_i |-> !step_in_pipe_i)

endmodule
