// Memory frame source checker

module crn_mem_src_chk
  import crn_pkg::*;
#(
    parameter  int DEPTH = 2,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic       [PTR_W:0] held_count_q,
    input logic       [PTR_W:0] issued_count_q,
    input logic                 mem_dma_rd_req_valid,
    input logic                 dma_mem_rd_req_ready,
    input dma_req_t             mem_dma_rd_req,
    input logic                 mem_load_valid,
    input logic                 load_mem_ready,
    input load_beat_t           mem_load_beat
);

  // Frame queue bounds
  assert property (@(posedge clk) disable iff (!rst_n) held_count_q <= (PTR_W + 1)'(DEPTH))
  else $error("frame queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) issued_count_q <= held_count_q)
  else $error("more frames requested than queued");

  // Requests and column words held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dma_rd_req_valid && !dma_mem_rd_req_ready |=>
      mem_dma_rd_req_valid && $stable(
      mem_dma_rd_req
  ))
  else $error("frame read request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_load_valid && !load_mem_ready |=> mem_load_valid && $stable(
      mem_load_beat
  ))
  else $error("memory column word changed before it was taken");

endmodule

bind crn_mem_src crn_mem_src_chk #(
    .DEPTH(DEPTH)
) u_mem_src_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .held_count_q        (held_count_q),
    .issued_count_q      (issued_count_q),
    .mem_dma_rd_req_valid(mem_dma_rd_req_valid),
    .dma_mem_rd_req_ready(dma_mem_rd_req_ready),
    .mem_dma_rd_req      (mem_dma_rd_req),
    .mem_load_valid      (mem_load_valid),
    .load_mem_ready      (load_mem_ready),
    .mem_load_beat       (mem_load_beat)
);
