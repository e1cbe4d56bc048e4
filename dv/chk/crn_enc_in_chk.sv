// Transmit intake checker

module crn_enc_in_chk
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    localparam int USERS_W = 3
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic      [NUM_RINGS-1:0]                 enc_ring_pop,
    input logic      [NUM_RINGS-1:0]                 enc_rob_alloc,
    input logic                                      in_dma_rd_req_valid,
    input logic                                      dma_in_rd_req_ready,
    input dma_req_t                                  in_dma_rd_req,
    input logic                                      in_out_job_valid,
    input logic                                      out_in_job_ready,
    input enc_job_t                                  in_out_job,
    input logic                                      in_pack_job_valid,
    input logic                                      pack_in_job_ready,
    input enc_pack_t                                 in_pack_job,
    input logic                                      in_tbl_build_valid,
    input logic      [ENC_BANK_W-1:0]                in_tbl_build_bank,
    input logic                                      tbl_in_build_done,
    input logic                                      pack_in_release_valid,
    input logic      [ENC_BANK_W-1:0]                pack_in_release_bank,
    input logic      [ ENC_BANKS-1:0][USERS_W-1:0]   bank_users_q
);

  // One job at a time, allocated as it is popped
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(enc_ring_pop));

  a_pop_allocates :
  assert property (@(posedge clk) disable iff (!rst_n) enc_ring_pop == enc_rob_alloc);

  // Handshakes hold until taken
  a_dma_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_dma_rd_req_valid && !dma_in_rd_req_ready |=> in_dma_rd_req_valid &&
      $stable(
      in_dma_rd_req
  ));

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_out_job_valid && !out_in_job_ready |=> in_out_job_valid && $stable(
      in_out_job
  ));

  a_pack_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_pack_job_valid && !pack_in_job_ready |=> in_pack_job_valid && $stable(
      in_pack_job
  ));

  // An encoded job enters the packer and the egress queue together
  a_pack_with_egress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_pack_job_valid && pack_in_job_ready) == (in_out_job_valid && out_in_job_ready &&
      in_out_job.encode));

  // A build is never asked for while one runs, and never into a bank in use
  a_build_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) in_tbl_build_valid |-> !tbl_in_build_done);

  a_build_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tbl_build_valid |-> bank_users_q[in_tbl_build_bank] == '0);

  // Releases match claims
  a_release_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_in_release_valid |-> bank_users_q[pack_in_release_bank] != '0);

  for (genvar b = 0; b < ENC_BANKS; b++) begin : g_users
    a_users_bound :
    assert property (@(posedge clk) disable iff (!rst_n) bank_users_q[b] <= USERS_W'(6));
  end

endmodule

bind crn_enc_in crn_enc_in_chk u_enc_in_chk (.*);
