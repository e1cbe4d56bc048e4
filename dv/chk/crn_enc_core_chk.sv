// Encoder core checker

module crn_enc_core_chk
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX,
    parameter int OUT_DEPTH = 4,
    localparam int ROWS = LAYER_MAX,
    localparam int COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_core_valid,
    input logic                                 core_in_ready,
    input enc_geom_t                            in_core_geom,
    input logic      [    LANES-1:0]            in_core_col,
    input logic                                 core_out_valid,
    input logic                                 out_core_ready,
    input logic      [    LANES-1:0]            core_out_col,
    input logic                                 core_out_last,
    input logic                                 core_out_error,
    input logic      [  COUNT_W-1:0]            queue_count_q,
    input logic                                 queue_push,
    input logic                                 p0_take,
    input logic                                 info_valid_s1,
    input logic                                 chain_push,
    input logic                                 chain_last,
    input logic      [    LANES-1:0]            chain_col,
    input logic      [     ROWS-1:0][LANES-1:0] lambda_q,
    input logic                                 p0_rot_s3,
    input logic      [ENC_SLOTS-1:0][LANES-1:0] rot_out_s3,
    input enc_geom_t                            geom_q
);

  logic [LANES-1:0] last_row;
  logic [LANES-1:0] rotated_p0_q;

  // Keep P^x p_0 as it leaves rotator 0
  always_ff @(posedge clk) begin
    if (p0_rot_s3) rotated_p0_q <= rot_out_s3[0];
  end
  logic [LANES-1:0] lane_mask;

  // The last block row closes over P^x p_0 and p_(m_b-1)
  assign last_row = lambda_q[geom_q.m_b-1'b1] ^ rotated_p0_q ^ chain_col;

  a_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) chain_push && chain_last |-> last_row == '0);

  // Lanes at or above Z stay zero
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) lane_mask[lane] = Z_W'(lane) >= geom_q.z;
  end

  a_parity_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) chain_push |-> (chain_col & lane_mask) == '0);

  // Output queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= COUNT_W'(OUT_DEPTH));

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> queue_count_q < COUNT_W'(OUT_DEPTH));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_out_valid && !out_core_ready |=> core_out_valid && $stable(
      core_out_col
  ) && $stable(
      core_out_last
  ) && $stable(
      core_out_error
  ));

  // Rotator 0 is free when p_0 borrows it
  a_p0_rotator_free :
  assert property (@(posedge clk) disable iff (!rst_n) p0_take |-> !info_valid_s1);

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
    .OUT_DEPTH(OUT_DEPTH)
) u_enc_core_chk (.*);
