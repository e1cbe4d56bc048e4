// AXI4 write engine

module crn_dma_wr
  import crn_pkg::*;
#(
    parameter int CLIENTS = WR_CLIENTS,
    parameter int STAGE_BEATS = 64,
    parameter int CLIENT_BURSTS = 16,
    parameter int OUTSTANDING = AXI_WR_OUTSTANDING
) (
    input logic clk,
    input logic rst_n,

    // Client requests
    input  logic     [CLIENTS-1:0] cl_dma_wr_req_valid,
    output logic     [CLIENTS-1:0] dma_cl_wr_req_ready,
    input  dma_req_t               cl_dma_wr_req      [CLIENTS],

    // Client beats
    input  logic [CLIENTS-1:0]                 cl_dma_wr_valid,
    output logic [CLIENTS-1:0]                 dma_cl_wr_ready,
    input  logic [CLIENTS-1:0][AXI_DATA_W-1:0] cl_dma_wr_data,

    // One response per request
    output logic [CLIENTS-1:0] dma_cl_wr_rsp_valid,
    output logic [CLIENTS-1:0] dma_cl_wr_rsp_error,
    output logic [CLIENTS-1:0] dma_cl_wr_rsp_ecc,

    // AXI4 write address
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [ AXI_LEN_W-1:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic [           3:0] axi_awcache,
    output logic [           2:0] axi_awprot,
    output logic                  axi_awvalid,
    input  logic                  axi_awready,

    // AXI4 write data
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,

    // AXI4 write response
    input  logic [AXI_ID_W-1:0] axi_bid,
    input  logic [         1:0] axi_bresp,
    input  logic                axi_bvalid,
    output logic                axi_bready,

    // Staging buffer ECC events
    output logic         dma_log_valid,
    output fault_event_t dma_log_event,
    input  logic         log_dma_ready,
    output logic         dma_log_lost
);

  localparam int CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam int STAGE_W = $clog2(STAGE_BEATS);
  localparam int CREDIT_W = $clog2(STAGE_BEATS + 1);
  localparam int BURST_PTR_W = $clog2(CLIENT_BURSTS);
  localparam int BURST_BEATS_W = $clog2(AXI_BURST_MAX + 1);
  localparam int BEAT_IDX_W = $clog2(AXI_BURST_MAX);
  localparam int OUT_W = $clog2(OUTSTANDING + 1);
  localparam int ORDER_PTR_W = $clog2(OUTSTANDING);
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int PAGE_LSB = 12;
  localparam int BEAT_LSB = 5;
  localparam int OFFSET_W = PAGE_LSB - BEAT_LSB;
  localparam int PAGE_W = AXI_ADDR_W - PAGE_LSB;
  localparam int SLICE_W = 64;
  localparam int SLICES = AXI_DATA_W / SLICE_W;
  localparam int CHECK_W = 8;
  localparam int ECC_WORD_W = SLICES * (SLICE_W + CHECK_W);
  localparam int W_DEPTH = 3;
  localparam int W_PTR_W = $clog2(W_DEPTH);
  localparam int W_CNT_W = $clog2(W_DEPTH + 1);

  // Burst in AW order, waiting for or sending its data
  typedef struct packed {
    logic [CLIENT_W-1:0]      client;
    logic [BURST_PTR_W-1:0]   slot;
    logic [BURST_BEATS_W-1:0] beats;
  } order_entry_t;

  // Leave reset before accepting anything
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // Per-client request splitting and staging
  logic [    CLIENTS-1:0]                    split_eligible;
  logic [    CLIENTS-1:0]                    split_burst_last;
  logic [    CLIENTS-1:0][BURST_BEATS_W-1:0] split_burst_beats;
  logic [    CLIENTS-1:0][   AXI_ADDR_W-1:0] split_addr;
  logic [    CLIENTS-1:0][       PAGE_W-1:0] split_page_up;
  logic [    CLIENTS-1:0][  BURST_PTR_W-1:0] burst_issue_slot;
  logic [    CLIENTS-1:0]                    arb_grant;
  logic [    CLIENTS-1:0]                    stage_read;
  logic [    CLIENTS-1:0][   ECC_WORD_W-1:0] stage_rdata;
  logic                                      order_full;

  // W engine read of a staging buffer
  logic                                      w_read;
  logic [   CLIENT_W-1:0]                    w_read_client;

  // Burst error marks from the W path and B responses
  logic                                      ecc_mark_valid;
  logic [   CLIENT_W-1:0]                    ecc_mark_client;
  logic [BURST_PTR_W-1:0]                    ecc_mark_slot;
  logic                                      b_valid_s1;
  logic [   CLIENT_W-1:0]                    b_client_s1;
  logic                                      b_error_s1;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    logic                     split_busy;
    logic [      BEATS_W-1:0] split_left;
    logic [     OFFSET_W-1:0] page_offset;
    logic [       OFFSET_W:0] page_room;
    logic [BURST_BEATS_W-1:0] burst_beats;
    logic [       OFFSET_W:0] offset_next;
    logic [       PAGE_W-1:0] page;
    logic                     req_take;

    // Next burst of the split, registered from the split state
    logic                     plan_valid_q;
    logic [BURST_BEATS_W-1:0] plan_beats_q;
    logic                     plan_last_q;
    logic [     OFFSET_W-1:0] plan_offset_q;
    logic                     plan_cross_q;
    logic [      BEATS_W-1:0] plan_left_q;

    assign page_offset = split_addr[c][PAGE_LSB-1:BEAT_LSB];
    assign page_room   = (OFFSET_W + 1)'(PAGE_BEATS) - {1'b0, page_offset};

    // Burst length is the least of the beats left, the burst limit and the page room
    always_comb begin
      burst_beats = BURST_BEATS_W'(AXI_BURST_MAX);
      if (split_left < BEATS_W'(burst_beats)) burst_beats = BURST_BEATS_W'(split_left);
      if (page_room < (OFFSET_W + 1)'(burst_beats)) burst_beats = BURST_BEATS_W'(page_room);
    end

    // Add the burst to the page offset, keeping the page carry
    assign offset_next = {1'b0, page_offset} + (OFFSET_W + 1)'(burst_beats);

    // Plan the next burst a cycle ahead
    // A plan is valid in the cycle after the split state held still, so a
    // client can win the AW grant at most every second cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) plan_valid_q <= 1'b0;
      else plan_valid_q <= split_busy && !arb_grant[c];
    end

    always_ff @(posedge clk) begin
      plan_beats_q  <= burst_beats;
      plan_last_q   <= split_left == BEATS_W'(burst_beats);
      plan_offset_q <= offset_next[OFFSET_W-1:0];
      plan_cross_q  <= offset_next[OFFSET_W];
      plan_left_q   <= split_left - BEATS_W'(burst_beats);
    end

    // Keep the page plus one, a cycle behind the split address
    // The grant takes its next page from this copy, which is current there
    // because a plan is only valid after the split state held still. A page
    // select by the carry in the plan cycle was folded by synthesis into the
    // 36-bit increment, behind the burst length.
    assign page = split_addr[c][AXI_ADDR_W-1:PAGE_LSB];

    always_ff @(posedge clk) begin
      split_page_up[c] <= page + 1'b1;
    end

    assign split_burst_beats[c] = plan_beats_q;
    assign split_burst_last[c] = plan_last_q;
    assign dma_cl_wr_req_ready[c] = running_q && !split_busy;
    assign req_take = cl_dma_wr_req_valid[c] && dma_cl_wr_req_ready[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        split_busy    <= 1'b0;
        split_addr[c] <= '0;
        split_left    <= '0;
      end else if (req_take) begin
        split_busy    <= 1'b1;
        split_addr[c] <= cl_dma_wr_req[c].addr;
        split_left    <= cl_dma_wr_req[c].beats;
      end else if (arb_grant[c]) begin
        split_busy <= !plan_last_q;
        split_addr[c] <= {
          plan_cross_q ? split_page_up[c] : page, plan_offset_q, split_addr[c][BEAT_LSB-1:0]
        };
        split_left <= plan_left_q;
      end
    end

    // Take client beats while staging has room
    logic [  CREDIT_W-1:0] stage_credit;
    logic [  CREDIT_W-1:0] stage_avail;
    logic                  beat_take;
    logic                  stage_valid_s1;
    logic [AXI_DATA_W-1:0] stage_data_s1;
    logic [ECC_WORD_W-1:0] stage_ecc_word;
    logic [   STAGE_W-1:0] stage_wr_ptr;
    logic [   STAGE_W-1:0] stage_rd_ptr;

    assign dma_cl_wr_ready[c] = running_q && (stage_credit != '0);
    assign beat_take = cl_dma_wr_valid[c] && dma_cl_wr_ready[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) stage_credit <= CREDIT_W'(STAGE_BEATS);
      else if (beat_take != stage_read[c])
        stage_credit <= beat_take ? stage_credit - 1'b1 : stage_credit + 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) stage_valid_s1 <= 1'b0;
      else stage_valid_s1 <= beat_take;
    end

    always_ff @(posedge clk) begin
      if (beat_take) stage_data_s1 <= cl_dma_wr_data[c];
    end

    // Encode each 64-bit slice
    for (genvar s = 0; s < SLICES; s++) begin : g_encode
      logic [CHECK_W-1:0] slice_check;

      crn_secded_enc #(
          .DATA_W(SLICE_W)
      ) u_enc (
          .secded_data_in  (stage_data_s1[s*SLICE_W+:SLICE_W]),
          .secded_check_out(slice_check)
      );

      assign stage_ecc_word[s*(SLICE_W+CHECK_W)+:SLICE_W+CHECK_W] = {
        slice_check, stage_data_s1[s*SLICE_W+:SLICE_W]
      };
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_wr_ptr <= '0;
        stage_rd_ptr <= '0;
      end else begin
        if (stage_valid_s1) stage_wr_ptr <= stage_wr_ptr + 1'b1;
        if (stage_read[c]) stage_rd_ptr <= stage_rd_ptr + 1'b1;
      end
    end

    assign stage_read[c] = w_read && (w_read_client == CLIENT_W'(c));

    crn_ram_1r1w #(
        .DEPTH(STAGE_BEATS),
        .WIDTH(ECC_WORD_W)
    ) u_stage (
        .clk          (clk),
        .ram_rd_en    (stage_read[c]),
        .ram_rd_addr  (stage_rd_ptr),
        .ram_rdata    (stage_rdata[c]),
        .ram_wr_en    (stage_valid_s1),
        .ram_wr_addr  (stage_wr_ptr),
        .ram_wdata    (stage_ecc_word),
        .ram_flip_en  (1'b0),
        .ram_flip_addr('0),
        .ram_flip_mask('0)
    );

    // Staged beats not yet given to a burst
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) stage_avail <= '0;
      else if (stage_valid_s1 || arb_grant[c])
        stage_avail <= stage_avail + CREDIT_W'(stage_valid_s1) -
            (arb_grant[c] ? CREDIT_W'(plan_beats_q) : '0);
    end

    // Bursts in flight, in AW order, for matching B responses
    logic [BURST_PTR_W:0] burst_issue_ptr;
    logic [BURST_PTR_W:0] burst_resp_ptr;
    logic                 burst_fifo_full;
    logic                 burst_last_mem  [CLIENT_BURSTS];
    logic                 burst_ecc_mem   [CLIENT_BURSTS];
    logic                 b_take;
    logic                 b_burst_ecc;
    logic                 rsp_error_acc;
    logic                 rsp_ecc_acc;

    assign burst_fifo_full = (burst_issue_ptr[BURST_PTR_W] != burst_resp_ptr[BURST_PTR_W]) &&
        (burst_issue_ptr[BURST_PTR_W-1:0] == burst_resp_ptr[BURST_PTR_W-1:0]);
    assign burst_issue_slot[c] = burst_issue_ptr[BURST_PTR_W-1:0];
    assign split_eligible[c] = plan_valid_q && !burst_fifo_full &&
        (stage_avail >= CREDIT_W'(plan_beats_q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) burst_issue_ptr <= '0;
      else if (arb_grant[c]) burst_issue_ptr <= burst_issue_ptr + 1'b1;
    end

    always_ff @(posedge clk) begin
      if (arb_grant[c]) begin
        burst_last_mem[burst_issue_ptr[BURST_PTR_W-1:0]] <= split_burst_last[c];
        burst_ecc_mem[burst_issue_ptr[BURST_PTR_W-1:0]]  <= 1'b0;
      end
      if (ecc_mark_valid && (ecc_mark_client == CLIENT_W'(c))) burst_ecc_mem[ecc_mark_slot] <= 1'b1;
    end

    // Answer the request after the B response of its last burst
    assign b_take = b_valid_s1 && (b_client_s1 == CLIENT_W'(c));
    assign b_burst_ecc = burst_ecc_mem[burst_resp_ptr[BURST_PTR_W-1:0]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        burst_resp_ptr         <= '0;
        rsp_error_acc          <= 1'b0;
        rsp_ecc_acc            <= 1'b0;
        dma_cl_wr_rsp_valid[c] <= 1'b0;
        dma_cl_wr_rsp_error[c] <= 1'b0;
        dma_cl_wr_rsp_ecc[c]   <= 1'b0;
      end else begin
        dma_cl_wr_rsp_valid[c] <= b_take && burst_last_mem[burst_resp_ptr[BURST_PTR_W-1:0]];
        if (b_take) begin
          burst_resp_ptr <= burst_resp_ptr + 1'b1;
          if (burst_last_mem[burst_resp_ptr[BURST_PTR_W-1:0]]) begin
            rsp_error_acc          <= 1'b0;
            rsp_ecc_acc            <= 1'b0;
            dma_cl_wr_rsp_error[c] <= rsp_error_acc || b_error_s1;
            dma_cl_wr_rsp_ecc[c]   <= rsp_ecc_acc || b_burst_ecc;
          end else begin
            rsp_error_acc <= rsp_error_acc || b_error_s1;
            rsp_ecc_acc   <= rsp_ecc_acc || b_burst_ecc;
          end
        end
      end
    end
  end

  // Rotate the AW grant among clients with a whole burst staged
  logic [CLIENT_W-1:0] arb_next;
  logic [CLIENT_W-1:0] arb_winner;
  logic                arb_any;
  logic                aw_free;
  logic                aw_load;
  logic [   OUT_W-1:0] wr_outstanding;
  logic                b_take_axi;

  always_comb begin
    arb_any    = 1'b0;
    arb_winner = '0;
    for (int k = CLIENTS - 1; k >= 0; k--) begin
      logic [CLIENT_W:0] candidate;
      candidate = (CLIENT_W + 1)'(arb_next) + (CLIENT_W + 1)'(k);
      if (candidate >= (CLIENT_W + 1)'(CLIENTS)) candidate = candidate - (CLIENT_W + 1)'(CLIENTS);
      if (split_eligible[CLIENT_W'(candidate)]) begin
        arb_any    = 1'b1;
        arb_winner = CLIENT_W'(candidate);
      end
    end
  end

  assign aw_free = !axi_awvalid || axi_awready;
  assign aw_load = arb_any && aw_free && !order_full && (wr_outstanding < OUT_W'(OUTSTANDING));
  assign b_take_axi = axi_bvalid && axi_bready;

  always_comb begin
    arb_grant = '0;
    if (aw_load) arb_grant[arb_winner] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_next <= '0;
    else if (aw_load) arb_next <= (int'(arb_winner) == CLIENTS - 1) ? '0 : arb_winner + 1'b1;
  end

  // Address channel register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awvalid <= 1'b0;
      axi_awid    <= '0;
      axi_awaddr  <= '0;
      axi_awlen   <= '0;
    end else if (aw_free) begin
      axi_awvalid <= aw_load;
      if (aw_load) begin
        axi_awid   <= AXI_ID_W'(arb_winner);
        axi_awaddr <= split_addr[arb_winner];
        axi_awlen  <= AXI_LEN_W'(split_burst_beats[arb_winner] - 1'b1);
      end
    end
  end

  assign axi_awsize  = 3'd5;
  assign axi_awburst = 2'b01;
  assign axi_awcache = 4'b0011;
  assign axi_awprot  = 3'b000;
  assign axi_wstrb   = '1;

  // Count bursts from grant to B response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_outstanding <= '0;
    else if (aw_load != b_take_axi)
      wr_outstanding <= aw_load ? wr_outstanding + 1'b1 : wr_outstanding - 1'b1;
  end

  // W order queue, pushed with every AW
  order_entry_t                 order_mem        [OUTSTANDING];
  logic         [ORDER_PTR_W:0] order_wr_ptr;
  logic         [ORDER_PTR_W:0] order_rd_ptr;
  order_entry_t                 order_head;
  logic                         order_empty;
  logic                         order_pop;
  order_entry_t                 order_push_entry;

  assign order_empty = order_wr_ptr == order_rd_ptr;
  assign order_full = (order_wr_ptr[ORDER_PTR_W] != order_rd_ptr[ORDER_PTR_W]) &&
      (order_wr_ptr[ORDER_PTR_W-1:0] == order_rd_ptr[ORDER_PTR_W-1:0]);
  assign order_head = order_mem[order_rd_ptr[ORDER_PTR_W-1:0]];
  assign order_push_entry.client = arb_winner;
  assign order_push_entry.slot = burst_issue_slot[arb_winner];
  assign order_push_entry.beats = split_burst_beats[arb_winner];

  always_ff @(posedge clk) begin
    if (aw_load) order_mem[order_wr_ptr[ORDER_PTR_W-1:0]] <= order_push_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_ptr <= '0;
      order_rd_ptr <= '0;
    end else begin
      if (aw_load) order_wr_ptr <= order_wr_ptr + 1'b1;
      if (order_pop) order_rd_ptr <= order_rd_ptr + 1'b1;
    end
  end

  // Read the head burst's beats from staging while W has room
  logic [BEAT_IDX_W-1:0] w_beat;
  logic                  w_final;
  logic [   W_CNT_W-1:0] w_reserved;
  logic                  w_pop;

  assign w_read = !order_empty && (w_reserved < W_CNT_W'(W_DEPTH));
  assign w_read_client = order_head.client;
  assign w_final = w_beat == BEAT_IDX_W'(order_head.beats - 1'b1);
  assign order_pop = w_read && w_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_beat <= '0;
    else if (w_read) w_beat <= w_final ? '0 : w_beat + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_reserved <= '0;
    else if (w_read != w_pop) w_reserved <= w_read ? w_reserved + 1'b1 : w_reserved - 1'b1;
  end

  // RAM output stage
  logic                   w_valid_s1;
  logic                   w_last_s1;
  logic [   CLIENT_W-1:0] w_client_s1;
  logic [BURST_PTR_W-1:0] w_slot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_s1  <= 1'b0;
      w_last_s1   <= 1'b0;
      w_client_s1 <= '0;
      w_slot_s1   <= '0;
    end else begin
      w_valid_s1 <= w_read;
      if (w_read) begin
        w_last_s1   <= w_final;
        w_client_s1 <= order_head.client;
        w_slot_s1   <= order_head.slot;
      end
    end
  end

  // Correct each slice
  logic [ECC_WORD_W-1:0] w_rdata;
  logic [AXI_DATA_W-1:0] w_data_fixed;
  logic [    SLICES-1:0] slice_corrected;
  logic [    SLICES-1:0] slice_uncorr;

  assign w_rdata = stage_rdata[w_client_s1];

  for (genvar s = 0; s < SLICES; s++) begin : g_decode
    localparam int BASE = s * (SLICE_W + CHECK_W);

    crn_secded_dec #(
        .DATA_W(SLICE_W)
    ) u_dec (
        .secded_data_in      (w_rdata[BASE+:SLICE_W]),
        .secded_check_in     (w_rdata[BASE+SLICE_W+:CHECK_W]),
        .secded_data_out     (w_data_fixed[s*SLICE_W+:SLICE_W]),
        .secded_corrected    (slice_corrected[s]),
        .secded_uncorrectable(slice_uncorr[s])
    );
  end

  // Event stage, for the burst marks and the fault log
  logic                   w_valid_s2;
  logic                   w_corrected_s2;
  logic                   w_uncorr_s2;
  logic [   CLIENT_W-1:0] w_client_s2;
  logic [BURST_PTR_W-1:0] w_slot_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_s2     <= 1'b0;
      w_corrected_s2 <= 1'b0;
      w_uncorr_s2    <= 1'b0;
      w_client_s2    <= '0;
      w_slot_s2      <= '0;
    end else begin
      w_valid_s2 <= w_valid_s1;
      if (w_valid_s1) begin
        w_corrected_s2 <= |slice_corrected && !(|slice_uncorr);
        w_uncorr_s2    <= |slice_uncorr;
        w_client_s2    <= w_client_s1;
        w_slot_s2      <= w_slot_s1;
      end
    end
  end

  // An uncorrectable beat still goes out, and its request answers with the ECC flag
  assign ecc_mark_valid  = w_valid_s2 && w_uncorr_s2;
  assign ecc_mark_client = w_client_s2;
  assign ecc_mark_slot   = w_slot_s2;

  // W output queue, never full because space was reserved
  // The corrected beat is written straight from the RAM output cycle, so a
  // beat holds its entry for three cycles from the read to the pop and three
  // entries keep one beat a cycle going.
  logic [AXI_DATA_W:0] w_mem    [W_DEPTH];
  logic [ W_PTR_W-1:0] w_wr_ptr;
  logic [ W_PTR_W-1:0] w_rd_ptr;
  logic [ W_CNT_W-1:0] w_count;

  assign w_pop = axi_wvalid && axi_wready;
  assign axi_wvalid = running_q && (w_count != '0);
  // Gate WDATA and WLAST with WVALID, because queue entries have no reset and
  // every port must be known from the first cycle after reset
  assign axi_wdata = axi_wvalid ? w_mem[w_rd_ptr][AXI_DATA_W-1:0] : '0;
  assign axi_wlast = axi_wvalid && w_mem[w_rd_ptr][AXI_DATA_W];

  always_ff @(posedge clk) begin
    if (w_valid_s1) w_mem[w_wr_ptr] <= {w_last_s1, w_data_fixed};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_wr_ptr <= '0;
      w_rd_ptr <= '0;
      w_count  <= '0;
    end else begin
      if (w_valid_s1) w_wr_ptr <= (w_wr_ptr == W_PTR_W'(W_DEPTH - 1)) ? '0 : w_wr_ptr + 1'b1;
      if (w_pop) w_rd_ptr <= (w_rd_ptr == W_PTR_W'(W_DEPTH - 1)) ? '0 : w_rd_ptr + 1'b1;
      if (w_valid_s1 != w_pop) w_count <= w_valid_s1 ? w_count + 1'b1 : w_count - 1'b1;
    end
  end

  // Register write responses
  logic unused_b_fields;

  assign unused_b_fields = ^{axi_bid, axi_bresp[0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) axi_bready <= 1'b0;
    else axi_bready <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_s1  <= 1'b0;
      b_client_s1 <= '0;
      b_error_s1  <= 1'b0;
    end else begin
      b_valid_s1 <= b_take_axi;
      if (b_take_axi) begin
        b_client_s1 <= CLIENT_W'(axi_bid);
        b_error_s1  <= axi_bresp[1];
      end
    end
  end

  // Log one ECC event at a time, later ones dropped while it waits
  logic         log_take;
  fault_event_t log_next;

  always_comb begin
    log_next        = '0;
    log_next.kind   = w_uncorr_s2 ? FK_RAM_UNCORR : FK_RAM_CORRECTED;
    log_next.source = MEM_DMA;
    log_next.addr   = 16'({w_client_s2, w_slot_s2});
  end

  assign log_take = w_valid_s2 && (w_corrected_s2 || w_uncorr_s2) &&
      (!dma_log_valid || log_dma_ready);
  assign dma_log_lost = w_valid_s2 && (w_corrected_s2 || w_uncorr_s2) && !log_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_log_valid <= 1'b0;
      dma_log_event <= '0;
    end else if (log_take) begin
      dma_log_valid <= 1'b1;
      dma_log_event <= log_next;
    end else if (log_dma_ready) begin
      dma_log_valid <= 1'b0;
    end
  end

endmodule
