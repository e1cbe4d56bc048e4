// Transmit intake checker

module crn_enc_in_chk
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX,
    localparam int FIFO_COUNT_W = 3
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic     [   NUM_RINGS-1:0] enc_ring_pop,
    input logic     [   NUM_RINGS-1:0] enc_rob_alloc,
    input logic                        in_dma_rd_req_valid,
    input logic                        dma_in_rd_req_ready,
    input dma_req_t                    in_dma_rd_req,
    input logic                        in_out_job_valid,
    input logic                        out_in_job_ready,
    input enc_job_t                    in_out_job,
    input logic                        in_core_valid,
    input logic                        core_in_ready,
    input logic     [       LANES-1:0] in_core_col,
    input logic     [FIFO_COUNT_W-1:0] fifo_count_q,
    input logic     [FIFO_COUNT_W-1:0] fifo_pops,
    input logic                        in_tbl_build_valid,
    input logic                        tbl_in_build_done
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

  a_column_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_core_valid && !core_in_ready |=> in_core_valid && $stable(
      in_core_col
  ));

  // Beat queue
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q <= FIFO_COUNT_W'(4));

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pops <= fifo_count_q);

  // A build is never asked for while one runs
  a_build_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) in_tbl_build_valid |-> !tbl_in_build_done);

endmodule

bind crn_enc_in crn_enc_in_chk #(.LANES(LANES)) u_enc_in_chk (.*);
