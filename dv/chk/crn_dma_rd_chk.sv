// DMA read engine checker

module crn_dma_rd_chk
  import crn_pkg::*;
#(
    parameter int CLIENTS = RD_CLIENTS,
    parameter int OUTSTANDING = AXI_RD_OUTSTANDING,
    parameter int CREDIT_W = 9,
    localparam int OUT_W = $clog2(OUTSTANDING + 1),
    localparam int BURST_BEATS_W = $clog2(AXI_BURST_MAX + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic         [   CLIENTS-1:0] cl_dma_rd_req_valid,
    input logic         [   CLIENTS-1:0] dma_cl_rd_req_ready,
    input dma_req_t                      cl_dma_rd_req      [CLIENTS],
    input logic         [   CLIENTS-1:0] dma_cl_rd_valid,
    input logic         [   CLIENTS-1:0] cl_dma_rd_ready,
    input dma_rd_data_t                  dma_cl_rd_data     [CLIENTS],
    input logic         [  AXI_ID_W-1:0] axi_arid,
    input logic         [AXI_ADDR_W-1:0] axi_araddr,
    input logic         [ AXI_LEN_W-1:0] axi_arlen,
    input logic                          axi_arvalid,
    input logic                          axi_arready,
    input logic         [  AXI_ID_W-1:0] axi_rid,
    input logic                          axi_rvalid,
    input logic                          axi_rready,
    input logic                          dma_log_valid,
    input fault_event_t                  dma_log_event,
    input logic                          log_dma_ready,
    input logic         [     OUT_W-1:0] rd_outstanding,
    input logic         [   CLIENTS-1:0] arb_grant,
    input logic         [   CLIENTS-1:0] buf_read,
    input logic         [   CLIENTS-1:0][BURST_BEATS_W-1:0] split_burst_beats,
    input logic         [   CLIENTS-1:0][     CREDIT_W-1:0] buf_credit
);

  localparam int PAGE_BYTES = 4096;

  // Address channel
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen}
  ));

  ar_len_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> axi_arlen < AXI_LEN_W'(AXI_BURST_MAX));

  ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> 32'(axi_araddr[11:0]) + (32'(axi_arlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> axi_araddr[4:0] == '0);

  ar_id_client :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> 32'(axi_arid) < CLIENTS);

  // Bursts in flight
  outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_outstanding <= OUT_W'(OUTSTANDING));

  r_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rvalid && axi_rready |-> rd_outstanding != '0 && 32'(axi_rid) < CLIENTS);

  // Quiet in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !axi_arvalid && !axi_rready &&
    dma_cl_rd_req_ready == '0 && dma_cl_rd_valid == '0 && !dma_log_valid);

  // Client handshakes, held values kept in flops because Verilator mishandles
  // $stable on elements of unpacked array ports
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    logic         req_hold_q;
    logic         data_hold_q;
    dma_req_t     req_q;
    dma_rd_data_t data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_hold_q  <= 1'b0;
        data_hold_q <= 1'b0;
      end else begin
        req_hold_q  <= cl_dma_rd_req_valid[c] && !dma_cl_rd_req_ready[c];
        data_hold_q <= dma_cl_rd_valid[c] && !cl_dma_rd_ready[c];
      end
    end

    always_ff @(posedge clk) begin
      req_q  <= cl_dma_rd_req[c];
      data_q <= dma_cl_rd_data[c];
    end

    req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_hold_q |-> cl_dma_rd_req_valid[c] && cl_dma_rd_req[c] == req_q);

    req_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
      cl_dma_rd_req_valid[c] |-> cl_dma_rd_req[c].beats != '0 && cl_dma_rd_req[c].addr[4:0] == '0);

    data_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      data_hold_q |-> dma_cl_rd_valid[c] && dma_cl_rd_data[c] == data_q);

    // Count the beats granted and not yet read from the return buffer
    logic [CREDIT_W:0] reserved_q;
    logic [CREDIT_W:0] budget_q;
    logic              budget_known_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserved_q     <= '0;
        budget_q       <= '0;
        budget_known_q <= 1'b0;
      end else begin
        reserved_q <= reserved_q + (arb_grant[c] ? (CREDIT_W + 1)'(split_burst_beats[c]) : '0) -
            (CREDIT_W + 1)'(buf_read[c]);
        budget_q <= (CREDIT_W + 1)'(buf_credit[c]) + reserved_q;
        budget_known_q <= 1'b1;
      end
    end

    credit_covers_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
      arb_grant[c] |-> buf_credit[c] >= CREDIT_W'(split_burst_beats[c]));

    // Credit and reserved beats always add up to the buffer depth
    credit_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
      budget_known_q |-> (CREDIT_W + 1)'(buf_credit[c]) + reserved_q == budget_q);

    read_has_beat :
    assert property (@(posedge clk) disable iff (!rst_n) buf_read[c] |-> reserved_q != '0);
  end

  log_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_log_valid && !log_dma_ready |=> dma_log_valid && $stable(
      dma_log_event
  ));


  // Every read burst slot in use
  c_reads_max :
  cover property (@(posedge clk) disable iff (!rst_n) rd_outstanding == OUT_W'(OUTSTANDING));

endmodule
