// Transmit packer checker

module crn_enc_pack_chk
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX,
    localparam int FIFO_COUNT_W = 3,
    localparam int JOB_PTR_W = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pack_core_valid,
    input logic                      core_pack_ready,
    input logic      [    LANES-1:0] pack_core_col,
    input logic                      pack_core_error,
    input logic                      pack_core_ecc,
    input enc_geom_t                 pack_core_geom,
    input logic                      dma_pack_rd_valid,
    input logic                      pack_dma_rd_ready,
    input logic      [FIFO_COUNT_W-1:0] fifo_count_q,
    input logic      [FIFO_COUNT_W-1:0] fifo_pops,
    input logic      [  JOB_PTR_W:0] job_wr_q,
    input logic      [  JOB_PTR_W:0] job_form_q,
    input logic      [  JOB_PTR_W:0] job_cut_q,
    input logic                      form_valid,
    input logic                      cut_valid,
    input enc_pack_t [(1 << JOB_PTR_W)-1:0] job_fifo_q,
    input enc_geom_t                 cut_geom_q,
    input logic      [ ENC_BANK_W-1:0] cut_bank_q,
    input logic      [      COL_W-1:0] cut_last_col_q,
    input logic      [    LANES-1:0] lane_mask_q
);

  enc_pack_t cut_job;
  logic [LANES-1:0] cut_mask;

  assign cut_job = job_fifo_q[job_cut_q[JOB_PTR_W-1:0]];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_cut_mask
    assign cut_mask[lane] = Z_W'(lane) < cut_job.geom.z;
  end

  // Columns hold until taken
  a_column_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_core_valid && !core_pack_ready |=> pack_core_valid && $stable(
      pack_core_col
  ) && $stable(
      pack_core_geom
  ));

  // Payload beats are taken only when offered and only for a formed job
  a_beat_offered :
  assert property (@(posedge clk) disable iff (!rst_n) pack_dma_rd_ready |-> dma_pack_rd_valid);

  a_beat_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) pack_dma_rd_ready |-> form_valid);

  // Beat queue
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q <= FIFO_COUNT_W'(4));

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pops <= fifo_count_q);

  // The former never runs ahead of the queue nor falls behind the cutter
  a_job_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_form_q - job_cut_q) <= (job_wr_q - job_cut_q) &&
      (job_wr_q - job_cut_q) <= (JOB_PTR_W + 1)'(4));

  // A return buffer error is always an error of the column
  a_ecc_is_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_core_valid && pack_core_ecc |-> pack_core_error);

  // The cutter's registered job is the queue's job at the cut pointer
  a_cut_job_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_valid |-> cut_geom_q == cut_job.geom && cut_bank_q == cut_job.bank &&
      cut_last_col_q == cut_job.geom.k_b - 1'b1 && lane_mask_q == cut_mask);

  a_beats_need_job :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q != '0 |-> cut_valid);

endmodule

bind crn_enc_pack crn_enc_pack_chk #(.LANES(LANES)) u_enc_pack_chk (.*);
