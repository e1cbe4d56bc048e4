// Iteration control and early termination

module crn_iter_ctrl
  import crn_pkg::*;
#(
    parameter int LANES = 256
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               core_iter_start,
    input  logic               core_iter_early_term,
    input  logic [ ITER_W-1:0] core_iter_max_iter,
    input  logic               pipe_iter_unsat_valid,
    input  logic [  LANES-1:0] pipe_iter_unsat_lanes,
    input  logic [ ITER_W-1:0] pipe_iter_unsat_iter,
    input  logic               pipe_iter_unsat_first,
    input  logic               pipe_iter_change_valid,
    input  logic [  LANES-1:0] pipe_iter_change_lanes,
    input  logic [ ITER_W-1:0] pipe_iter_change_iter,
    input  logic               pipe_iter_change_first,
    input  logic               pipe_iter_change_last,
    output logic [ ITER_W-1:0] iter_pipe_commit,
    output logic               iter_pipe_stop,
    output logic               iter_core_busy,
    output logic [ ITER_W-1:0] iter_core_iterations,
    output logic               iter_core_converged,
    output logic [UNSAT_W-1:0] iter_core_unsat
);

  localparam int BANKS = 2;
  localparam int COUNT_W = $clog2(LANES + 1);

  logic [BANKS-1:0] unsat_any_q;
  logic [BANKS-1:0] changed_any_q;
  logic [UNSAT_W-1:0] unsat_count_q[BANKS];
  logic [ITER_W-1:0] commit_q;
  logic stop_q;
  logic [ITER_W-1:0] stop_iter_q;
  logic converged_q;

  logic unsat_bank;
  logic unsat_lane_any;
  logic change_bank;
  logic change_lane_any;
  logic changed_total;
  logic iteration_clean;
  logic limit_reached;
  logic decide_stop;

  logic [1:0] count_bank_s1;
  logic [1:0] count_first_s1;
  logic count_out_valid;
  logic count_busy;
  logic [COUNT_W-1:0] count_out_value;

  // Iterations t and t + 1 can be open at once, so the low bit picks the bank
  logic unused_iter_bits;

  assign unused_iter_bits = ^pipe_iter_unsat_iter[ITER_W-1:1];
  assign unsat_bank = pipe_iter_unsat_iter[0];
  assign unsat_lane_any = |pipe_iter_unsat_lanes;
  assign change_bank = pipe_iter_change_iter[0];
  assign change_lane_any = |pipe_iter_change_lanes;

  // Stop decision at the last entry of an iteration
  assign changed_total = change_lane_any || (!pipe_iter_change_first && changed_any_q[change_bank]);
  assign iteration_clean = !changed_total && !unsat_any_q[change_bank];
  assign limit_reached = (9'(pipe_iter_change_iter) + 9'd1) >= 9'(core_iter_max_iter);
  assign decide_stop = limit_reached || (core_iter_early_term && iteration_clean);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsat_any_q <= '0;
      changed_any_q <= '0;
      commit_q <= '0;
      stop_q <= 1'b0;
      stop_iter_q <= '0;
      converged_q <= 1'b0;
    end else if (core_iter_start) begin
      unsat_any_q <= '0;
      changed_any_q <= '0;
      commit_q <= '0;
      stop_q <= 1'b0;
      stop_iter_q <= '0;
      converged_q <= 1'b0;
    end else begin
      // Unsatisfied checks per layer
      if (pipe_iter_unsat_valid) begin
        unsat_any_q[unsat_bank] <= unsat_lane_any ||
            (!pipe_iter_unsat_first && unsat_any_q[unsat_bank]);
      end

      // Changed decisions per entry
      if (pipe_iter_change_valid && !stop_q) begin
        changed_any_q[change_bank] <= changed_total;
        if (pipe_iter_change_last) begin
          if (decide_stop) begin
            stop_q <= 1'b1;
            stop_iter_q <= pipe_iter_change_iter;
            converged_q <= iteration_clean;
          end else begin
            commit_q <= pipe_iter_change_iter + ITER_W'(1);
          end
        end
      end
    end
  end

  // Unsatisfied-check count
  crn_popcount #(
      .WIDTH(LANES)
  ) u_unsat_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .count_in_valid (pipe_iter_unsat_valid),
      .count_in_bits  (pipe_iter_unsat_lanes),
      .count_out_valid(count_out_valid),
      .count_out_value(count_out_value),
      .count_busy     (count_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_bank_s1  <= '0;
      count_first_s1 <= '0;
    end else begin
      count_bank_s1  <= {count_bank_s1[0], unsat_bank};
      count_first_s1 <= {count_first_s1[0], pipe_iter_unsat_first};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsat_count_q[0] <= '0;
      unsat_count_q[1] <= '0;
    end else if (count_out_valid) begin
      unsat_count_q[count_bank_s1[1]] <= UNSAT_W'(count_out_value) +
          (count_first_s1[1] ? '0 : unsat_count_q[count_bank_s1[1]]);
    end
  end

  assign iter_pipe_commit = commit_q;
  assign iter_pipe_stop = stop_q;
  assign iter_core_busy = pipe_iter_unsat_valid || count_busy;
  assign iter_core_iterations = stop_iter_q + ITER_W'(1);
  assign iter_core_converged = converged_q;
  assign iter_core_unsat = unsat_count_q[stop_iter_q[0]];

endmodule
