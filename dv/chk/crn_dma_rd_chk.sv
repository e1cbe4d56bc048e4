// DMA read engine checker

module crn_dma_rd_chk
  import crn_pkg::*;
#(
    parameter int CLIENTS = RD_CLIENTS,
    parameter int OUTSTANDING = AXI_RD_OUTSTANDING,
    parameter int CREDIT_W = 9,
    // Frame bursts in flight at most, and while a first copy is in flight; the
    // defaults of crn_dma_rd, which every build uses
    parameter int FRAME_CAP = 8,
    parameter int FRAME_CAP_PRIO = 1,
    localparam int OUT_W = $clog2(OUTSTANDING + 1),
    localparam int BURST_BEATS_W = $clog2(AXI_BURST_MAX + 1),
    localparam int PAGE_LSB = 12,
    localparam int PAGE_W = AXI_ADDR_W - PAGE_LSB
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
    input logic                          axi_rlast,
    input logic                          dma_log_valid,
    input fault_event_t                  dma_log_event,
    input logic                          log_dma_ready,
    input logic         [     OUT_W-1:0] rd_outstanding,
    input logic         [   CLIENTS-1:0] arb_grant,
    input logic         [   CLIENTS-1:0] buf_read,
    input logic         [   CLIENTS-1:0][BURST_BEATS_W-1:0] split_burst_beats,
    input logic         [   CLIENTS-1:0][     CREDIT_W-1:0] buf_credit,
    input logic         [   CLIENTS-1:0]                    split_busy,
    input logic         [   CLIENTS-1:0][   AXI_ADDR_W-1:0] split_addr,
    input logic         [   CLIENTS-1:0][       PAGE_W-1:0] split_page_up,
    input logic         [   CLIENTS-1:0]                    split_eligible,
    input logic         [   CLIENTS-1:0]                    burst_fifo_full,
    input logic                                             ar_free,
    input logic         [     OUT_W-1:0]                    other_slots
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

    // The copy of the page plus one is current wherever a burst can be granted
    page_up_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      split_eligible[c] |-> split_page_up[c] == split_addr[c][AXI_ADDR_W-1:PAGE_LSB] + 1'b1);

    // A return buffer error is always an error of the beat
    ecc_is_error :
    assert property (@(posedge clk) disable iff (!rst_n)
      dma_cl_rd_valid[c] && dma_cl_rd_data[c].ecc |-> dma_cl_rd_data[c].error);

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

  // First-copy priority: RD_ARQ wins the address arbitration, keeps its
  // reserved read slots, goes ahead of queued frame bursts, and frame bursts in
  // flight are capped, harder while a first copy is in flight
  localparam int PRIO = int'(RD_ARQ);
  localparam int FRAME = int'(RD_FRAME);

  logic             r_last;
  logic [OUT_W-1:0] prio_flight_q;
  logic [OUT_W-1:0] other_flight_q;
  logic [OUT_W-1:0] frame_flight_q;
  logic             copy_busy;
  logic             copy_ready;

  assign r_last = axi_rvalid && axi_rready && axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_flight_q  <= '0;
      other_flight_q <= '0;
      frame_flight_q <= '0;
    end else begin
      prio_flight_q <= prio_flight_q + OUT_W'(arb_grant[PRIO]) -
          OUT_W'(r_last && 32'(axi_rid) == PRIO);
      other_flight_q <= other_flight_q + OUT_W'(arb_grant != '0 && !arb_grant[PRIO]) -
          OUT_W'(r_last && 32'(axi_rid) != PRIO);
      frame_flight_q <= frame_flight_q + OUT_W'(arb_grant[FRAME]) -
          OUT_W'(r_last && 32'(axi_rid) == FRAME);
    end
  end

  assign copy_busy = split_busy[PRIO] || prio_flight_q != '0;
  assign copy_ready = split_busy[PRIO] && !burst_fifo_full[PRIO] &&
      buf_credit[PRIO] >= CREDIT_W'(split_burst_beats[PRIO]);

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_grant));

  copy_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_grant != '0 && split_eligible[PRIO] |-> arb_grant[PRIO]);

  // A first copy below its reserve is never held for a read slot
  copy_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    split_eligible[PRIO] && ar_free && prio_flight_q < OUT_W'(OUTSTANDING) - other_slots
    |-> arb_grant[PRIO]);

  others_below_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    other_flight_q <= other_slots && other_slots <= OUT_W'(OUTSTANDING));

  other_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_grant != '0 && !arb_grant[PRIO] |-> other_flight_q < other_slots);

  frame_behind_copy :
  assert property (@(posedge clk) disable iff (!rst_n) arb_grant[FRAME] |-> !copy_ready);

  frame_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_grant[FRAME] |-> frame_flight_q < OUT_W'(FRAME_CAP));

  frame_cap_beside_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_grant[FRAME] && copy_busy |-> frame_flight_q < OUT_W'(FRAME_CAP_PRIO));

  // A frame burst beside a first copy in flight, and a first copy granted
  // while the other clients hold every slot they may take
  c_frame_beside_copy :
  cover property (@(posedge clk) disable iff (!rst_n) arb_grant[FRAME] && prio_flight_q != '0);

  c_copy_on_reserve :
  cover property (@(posedge clk) disable iff (!rst_n)
    arb_grant[PRIO] && other_flight_q == other_slots);

  log_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_log_valid && !log_dma_ready |=> dma_log_valid && $stable(
      dma_log_event
  ));


  // Every read burst slot in use
  c_reads_max :
  cover property (@(posedge clk) disable iff (!rst_n) rd_outstanding == OUT_W'(OUTSTANDING));

endmodule
