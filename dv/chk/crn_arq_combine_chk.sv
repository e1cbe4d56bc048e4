// ARQ combiner checker

module crn_arq_combine_chk
  import crn_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         ingr_arq_start,
    input logic         ingr_arq_combine,
    input logic         ingr_arq_flush,
    input logic         arq_ingr_error,
    input logic         arq_ingr_ecc,
    input logic         derate_arq_valid,
    input logic         arq_derate_ready,
    input logic         arq_load_valid,
    input logic         load_arq_ready,
    input load_beat_t   arq_load_beat,
    input logic         arq_dma_rd_req_valid,
    input logic         dma_arq_rd_req_ready,
    input dma_req_t     arq_dma_rd_req,
    input logic         combine_q,
    input logic         own_req_waiting,
    input logic         first_valid_q,
    input logic         beat_keep,
    input logic [  8:0] expect_left_q,
    input logic [  9:0] discard_left_q,
    input logic [  9:0] discard_add
);

  // Column words held until taken, unless the frame is flushed
  assert property (@(posedge clk) disable iff (!rst_n)
      arq_load_valid && !load_arq_ready && !ingr_arq_flush |=> arq_load_valid && $stable(
      arq_load_beat
  ))
  else $error("combined column word changed before it was taken");

  // A request is held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      arq_dma_rd_req_valid && !dma_arq_rd_req_ready |=> arq_dma_rd_req_valid && $stable(
      arq_dma_rd_req
  ))
  else $error("first-copy request changed before it was taken");

  // A frame starts only after the previous one was loaded or flushed
  assert property (@(posedge clk) disable iff (!rst_n)
      ingr_arq_start && ingr_arq_combine |-> !own_req_waiting)
  else $error("combined frame started while the previous frame's request waits");

  // A frame is never started and flushed in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(ingr_arq_start && ingr_arq_flush))
  else $error("start and flush together");

  // Every kept beat belongs to the frame being combined
  assert property (@(posedge clk) disable iff (!rst_n) beat_keep |-> expect_left_q != '0)
  else $error("first-copy beat arrived with no frame expecting it");

  // The discard count never wraps
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, discard_left_q} + {1'b0, discard_add} < 11'd1024)
  else $error("discard count overflow");

  // A return buffer error is always a read error of the frame
  assert property (@(posedge clk) disable iff (!rst_n) arq_ingr_ecc |-> arq_ingr_error)
  else $error("return buffer error flag without the read error flag");

  // A line column is merged only with its first copy present
  assert property (@(posedge clk) disable iff (!rst_n)
      combine_q && derate_arq_valid && arq_derate_ready |-> first_valid_q)
  else $error("line column taken without its first copy");

endmodule

bind crn_arq_combine crn_arq_combine_chk u_arq_combine_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ingr_arq_start      (ingr_arq_start),
    .arq_ingr_error      (arq_ingr_error),
    .arq_ingr_ecc        (arq_ingr_ecc),
    .ingr_arq_combine    (ingr_arq_combine),
    .ingr_arq_flush      (ingr_arq_flush),
    .derate_arq_valid    (derate_arq_valid),
    .arq_derate_ready    (arq_derate_ready),
    .arq_load_valid      (arq_load_valid),
    .load_arq_ready      (load_arq_ready),
    .arq_load_beat       (arq_load_beat),
    .arq_dma_rd_req_valid(arq_dma_rd_req_valid),
    .dma_arq_rd_req_ready(dma_arq_rd_req_ready),
    .arq_dma_rd_req      (arq_dma_rd_req),
    .combine_q           (combine_q),
    .own_req_waiting     (own_req_waiting),
    .first_valid_q       (first_valid_q),
    .beat_keep           (beat_keep),
    .expect_left_q       (expect_left_q),
    .discard_left_q      (discard_left_q),
    .discard_add         (discard_add)
);
