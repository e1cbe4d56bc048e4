// Unload output queue checker

module crn_unload_queue_chk #(
    parameter  int DEPTH       = 16,
    parameter  int STAGE_DEPTH = 2,
    localparam int COUNT_W     = $clog2(DEPTH + 1),
    localparam int STAGE_CNT_W = $clog2(STAGE_DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   unld_queue_push,
    input logic                   queue_ram_rd_en,
    input logic                   unld_dma_wr_valid,
    input logic                   dma_unld_wr_ready,
    input logic [    COUNT_W-1:0] ram_count_q,
    input logic                   read_s1_q,
    input logic [STAGE_CNT_W-1:0] stage_count_q
);

  logic               pop;
  logic [COUNT_W-1:0] count_q;

  assign pop = unld_dma_wr_valid && dma_unld_wr_ready;

  // Beats pushed and not yet taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (unld_queue_push != pop) count_q <= unld_queue_push ? count_q + 1'b1 : count_q - 1'b1;
  end

  // No push into a full queue, no pop or read of an empty one
  push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    unld_queue_push |-> 32'(count_q) < 32'(DEPTH));

  pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);

  read_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ram_rd_en |-> ram_count_q != '0);

  // A word read from the RAM always finds a free stage entry
  stage_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_s1_q |-> 32'(stage_count_q) - 32'(pop) < 32'(STAGE_DEPTH));

  // Every beat is in the RAM, in the read, or in the stage
  count_split :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(count_q) == 32'(ram_count_q) + 32'(read_s1_q) + 32'(stage_count_q));

endmodule

bind crn_unload_queue crn_unload_queue_chk #(
    .DEPTH      (DEPTH),
    .STAGE_DEPTH(STAGE_DEPTH)
) u_unload_queue_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .unld_queue_push  (unld_queue_push),
    .queue_ram_rd_en  (queue_ram_rd_en),
    .unld_dma_wr_valid(unld_dma_wr_valid),
    .dma_unld_wr_ready(dma_unld_wr_ready),
    .ram_count_q      (ram_count_q),
    .read_s1_q        (read_s1_q),
    .stage_count_q    (stage_count_q)
);
