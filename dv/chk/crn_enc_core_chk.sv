// Encoder core checker

module crn_enc_core_chk
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX,
    parameter int INFO_DEPTH = 8,
    parameter int OUT_DEPTH = 2,
    localparam int ROWS = LAYER_MAX,
    localparam int INFO_COUNT_W = $clog2(INFO_DEPTH + 1),
    localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    in_core_valid,
    input logic                                    core_in_ready,
    input enc_geom_t                               in_core_geom,
    input logic      [       LANES-1:0]            in_core_col,
    input logic                                    core_out_valid,
    input logic                                    out_core_ready,
    input logic      [       LANES-1:0]            core_out_col,
    input logic      [         Z_W-1:0]            core_out_keep,
    input logic                                    core_out_last,
    input logic                                    core_out_error,
    input logic                                    core_out_ecc,
    input logic      [ OUT_COUNT_W-1:0]            out_count_q,
    input logic                                    out_push,
    input logic      [INFO_COUNT_W-1:0]            info_count_q,
    input logic                                    info_push,
    input logic                                    info_pop,
    input logic                                    par_push,
    input logic                                    par_step,
    input logic                                    par_final,
    input logic                                    par_turn,
    input logic                                    par_valid_q,
    input logic                                    handoff,
    input logic      [       LANES-1:0]            chain_col,
    input logic      [     LAYER_W-1:0]            par_index_q,
    input logic      [            ROWS-1:0][LANES-1:0] lambda_par_q,
    input logic                                    p0_rot_s3,
    input logic      [       LANES-1:0]            p0_rotated_s3,
    input logic      [$bits(enc_geom_t)+2:0]      par_job_q
);

  logic [LANES-1:0] last_row;
  logic [LANES-1:0] rotated_p0_q;
  logic [LANES-1:0] lane_mask;
  enc_geom_t        par_geom;

  assign par_geom = par_job_q[$bits(enc_geom_t)-1:0];

  // Keep P^x p_0 as it leaves its rotator
  always_ff @(posedge clk) begin
    if (p0_rot_s3) rotated_p0_q <= p0_rotated_s3;
  end

  // The last block row closes over P^x p_0 and p_(m_b-1), sent or punctured
  assign last_row = lambda_par_q[par_index_q] ^ rotated_p0_q ^ chain_col;

  a_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      par_step && par_final && par_index_q != '0 |-> last_row == '0);

  // Lanes at or above Z stay zero
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) lane_mask[lane] = Z_W'(lane) >= par_geom.z;
  end

  a_parity_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      par_step && par_index_q != '0 |-> (chain_col & lane_mask) == '0);

  // Queues
  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_count_q <= OUT_COUNT_W'(OUT_DEPTH));

  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push |-> out_count_q < OUT_COUNT_W'(OUT_DEPTH));

  a_info_bound :
  assert property (@(posedge clk) disable iff (!rst_n) info_count_q <= INFO_COUNT_W'(INFO_DEPTH));

  a_info_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_push |-> info_count_q < INFO_COUNT_W'(INFO_DEPTH) || info_pop);

  // One source feeds the output at a time, and parity waits for its own columns
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(par_push && info_pop));

  a_parity_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) par_push |-> par_turn);

  // A new parity job only after the previous one has finished
  a_handoff_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff |-> par_valid_q && !(par_step && par_final));

  // Every sent column keeps at least one lane
  a_keep_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) core_out_valid |-> core_out_keep != '0);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_out_valid && !out_core_ready |=> core_out_valid && $stable(
      core_out_col
  ) && $stable(
      core_out_keep
  ) && $stable(
      core_out_last
  ) && $stable(
      core_out_error
  ) && $stable(
      core_out_ecc
  ));

  // A return buffer error is always an error of the column
  a_ecc_is_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_out_valid && core_out_ecc |-> core_out_error);

  // Geometry of a job
  a_geometry :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_core_valid |-> in_core_geom.k_b != '0 && in_core_geom.m_b >= MB_W'(3) &&
      in_core_geom.parity_row != '0 && in_core_geom.z != '0);

  // Input held until taken
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_core_valid && !core_in_ready |=> in_core_valid && $stable(
      in_core_col
  ));

endmodule

bind crn_enc_core crn_enc_core_chk #(
    .LANES(LANES),
    .INFO_DEPTH(INFO_DEPTH),
    .OUT_DEPTH(OUT_DEPTH)
) u_enc_core_chk (.*);
