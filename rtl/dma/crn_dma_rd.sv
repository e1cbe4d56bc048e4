// AXI4 read engine

module crn_dma_rd
  import crn_pkg::*;
#(
    parameter int CLIENTS = RD_CLIENTS,
    parameter int BUF_BEATS = 64,
    parameter int FRAME_BUF_BEATS = 128,
    parameter int ARQ_BUF_BEATS = 256,
    parameter int CLIENT_BURSTS = 16,
    parameter int OUTSTANDING = AXI_RD_OUTSTANDING,
    // Read slots kept for the first-copy client: as many as its buffer holds
    // whole bursts, so that a first copy can have its whole buffer in flight
    parameter int PRIO_RESERVE = (ARQ_BUF_BEATS / AXI_BURST_MAX < CLIENT_BURSTS) ?
        ARQ_BUF_BEATS / AXI_BURST_MAX : CLIENT_BURSTS,
    // Frame bursts in flight at most, and at most while a first copy is in flight
    parameter int FRAME_CAP = 8,
    parameter int FRAME_CAP_PRIO = 1
) (
    input logic clk,
    input logic rst_n,

    // Client requests
    input  logic     [CLIENTS-1:0] cl_dma_rd_req_valid,
    output logic     [CLIENTS-1:0] dma_cl_rd_req_ready,
    input  dma_req_t               cl_dma_rd_req      [CLIENTS],

    // Returned beats
    output logic         [CLIENTS-1:0] dma_cl_rd_valid,
    input  logic         [CLIENTS-1:0] cl_dma_rd_ready,
    output dma_rd_data_t               dma_cl_rd_data [CLIENTS],

    // AXI4 read address
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [ AXI_LEN_W-1:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    output logic                  axi_arvalid,
    input  logic                  axi_arready,

    // AXI4 read data
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,

    // Return buffer ECC events
    output logic               dma_log_valid,
    output fault_event_t       dma_log_event,
    input  logic               log_dma_ready,
    output logic         [2:0] dma_log_lost
);

  // Return buffer depth of each client
  function automatic int client_buf_beats(input int client);
    if (client == int'(RD_FRAME)) return FRAME_BUF_BEATS;
    if (client == int'(RD_ARQ)) return ARQ_BUF_BEATS;
    return BUF_BEATS;
  endfunction

  function automatic int deepest_buf_beats();
    int deepest;
    deepest = 1;
    for (int client = 0; client < CLIENTS; client++) begin
      if (client_buf_beats(client) > deepest) deepest = client_buf_beats(client);
    end
    return deepest;
  endfunction

  localparam int CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam int BUF_BEATS_MAX = deepest_buf_beats();
  localparam int BUF_ADDR_W = $clog2(BUF_BEATS_MAX);
  localparam int CREDIT_W = $clog2(BUF_BEATS_MAX + 1);
  localparam int BURST_PTR_W = $clog2(CLIENT_BURSTS);
  localparam int BURST_BEATS_W = $clog2(AXI_BURST_MAX + 1);
  localparam int BEAT_IDX_W = $clog2(AXI_BURST_MAX);
  localparam int OUT_W = $clog2(OUTSTANDING + 1);
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int PAGE_LSB = 12;
  localparam int BEAT_LSB = 5;
  localparam int OFFSET_W = PAGE_LSB - BEAT_LSB;
  localparam int PAGE_W = AXI_ADDR_W - PAGE_LSB;
  localparam int SLICE_W = 64;
  localparam int SLICES = AXI_DATA_W / SLICE_W;
  localparam int CHECK_W = 8;
  localparam int ECC_WORD_W = SLICES * (SLICE_W + CHECK_W);
  localparam int OUT_DEPTH = 3;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // Leave reset before accepting anything
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // Burst candidates, one per client
  logic [CLIENTS-1:0]                    split_busy;
  logic [CLIENTS-1:0][   AXI_ADDR_W-1:0] split_addr;
  logic [CLIENTS-1:0][       PAGE_W-1:0] split_page_up;
  logic [CLIENTS-1:0][BURST_BEATS_W-1:0] split_burst_beats;
  logic [CLIENTS-1:0]                    split_burst_last;
  logic [CLIENTS-1:0]                    split_eligible;
  logic [CLIENTS-1:0]                    arb_grant;
  logic [CLIENTS-1:0]                    buf_read;
  logic [CLIENTS-1:0]                    burst_fifo_full;
  logic [CLIENTS-1:0][     CREDIT_W-1:0] buf_credit;

  // Address register and bursts in flight
  logic                                  ar_load;
  logic                                  ar_free;
  logic [  OUT_W-1:0]                    rd_outstanding;
  logic                                  r_last_beat;

  assign ar_free = !axi_arvalid || axi_arready;
  assign r_last_beat = axi_rvalid && axi_rready && axi_rlast;

  // First-copy priority
  // The combiner's first copies (RD_ARQ) must keep up with the line, so they
  // go ahead of frame reads: their bursts win the address arbitration, they
  // have PRIO_RESERVE read slots that no other client may take, a queued frame
  // burst waits while a first-copy burst is ready to go, and frame bursts in
  // flight are capped, to FRAME_CAP_PRIO while a first copy is in flight.
  localparam int PRIO = int'(RD_ARQ);
  localparam int FRAME = int'(RD_FRAME);

  if (PRIO >= CLIENTS || FRAME >= CLIENTS || PRIO_RESERVE > OUTSTANDING || FRAME_CAP < 1)
  begin : g_bad_params
    $error("crn_dma_rd: first-copy reserve or frame cap out of range");
  end

  logic               [OUT_W-1:0] other_slots;
  logic               [OUT_W-1:0] other_outstanding;
  logic               [OUT_W-1:0] prio_outstanding;
  logic               [OUT_W-1:0] frame_outstanding;
  logic                           r_last_prio;
  logic                           r_last_frame;
  logic                           prio_ready;
  logic                           prio_busy;
  logic               [OUT_W-1:0] frame_cap;
  logic                           other_room;
  logic [CLIENTS-1:0]             slot_ok;

  assign other_slots = OUT_W'(OUTSTANDING - PRIO_RESERVE);
  assign r_last_prio = r_last_beat && CLIENT_W'(axi_rid) == CLIENT_W'(PRIO);
  assign r_last_frame = r_last_beat && CLIENT_W'(axi_rid) == CLIENT_W'(FRAME);

  // Bursts in flight from grant to last beat, of the first-copy client, of
  // every other client together and of the frame client
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_outstanding  <= '0;
      other_outstanding <= '0;
      frame_outstanding <= '0;
    end else begin
      if (arb_grant[PRIO] != r_last_prio)
        prio_outstanding <= arb_grant[PRIO] ? prio_outstanding + 1'b1 : prio_outstanding - 1'b1;
      if ((ar_load && !arb_grant[PRIO]) != (r_last_beat && !r_last_prio))
        other_outstanding <= (ar_load && !arb_grant[PRIO]) ? other_outstanding + 1'b1 :
            other_outstanding - 1'b1;
      if (arb_grant[FRAME] != r_last_frame)
        frame_outstanding <= arb_grant[FRAME] ? frame_outstanding + 1'b1 : frame_outstanding - 1'b1;
    end
  end

  // A first-copy burst is ready when its credit and burst slot are there; the
  // plan register only makes it wait a cycle between bursts
  assign prio_ready = split_busy[PRIO] && !burst_fifo_full[PRIO] &&
      (buf_credit[PRIO] >= CREDIT_W'(split_burst_beats[PRIO]));
  assign prio_busy = split_busy[PRIO] || prio_outstanding != '0;
  assign frame_cap = prio_busy ? OUT_W'(FRAME_CAP_PRIO) : OUT_W'(FRAME_CAP);
  assign other_room = other_outstanding < other_slots;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) slot_ok[c] = other_room;
    slot_ok[PRIO]  = 1'b1;
    slot_ok[FRAME] = other_room && !prio_ready && frame_outstanding < frame_cap;
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_split
    localparam int DEPTH = client_buf_beats(c);

    logic [      BEATS_W-1:0] split_left;
    logic [     OFFSET_W-1:0] page_offset;
    logic [       OFFSET_W:0] page_room;
    logic [BURST_BEATS_W-1:0] burst_beats;
    logic [       OFFSET_W:0] offset_next;
    logic [       PAGE_W-1:0] page;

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
    // client can win the AR grant at most every second cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) plan_valid_q <= 1'b0;
      else plan_valid_q <= split_busy[c] && !arb_grant[c];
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
    assign dma_cl_rd_req_ready[c] = running_q && !split_busy[c];
    assign split_eligible[c] = plan_valid_q && !burst_fifo_full[c] && slot_ok[c] &&
        (buf_credit[c] >= CREDIT_W'(plan_beats_q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        split_busy[c] <= 1'b0;
        split_addr[c] <= '0;
        split_left    <= '0;
      end else if (cl_dma_rd_req_valid[c] && dma_cl_rd_req_ready[c]) begin
        split_busy[c] <= 1'b1;
        split_addr[c] <= cl_dma_rd_req[c].addr;
        split_left    <= cl_dma_rd_req[c].beats;
      end else if (arb_grant[c]) begin
        split_busy[c] <= !plan_last_q;
        split_addr[c] <= {
          plan_cross_q ? split_page_up[c] : page, plan_offset_q, split_addr[c][BEAT_LSB-1:0]
        };
        split_left <= plan_left_q;
      end
    end

    // Return buffer space, reserved at issue and freed as beats leave
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) buf_credit[c] <= CREDIT_W'(DEPTH);
      else if (arb_grant[c] || buf_read[c])
        buf_credit[c] <= buf_credit[c] - (arb_grant[c] ? CREDIT_W'(plan_beats_q) : '0) +
            CREDIT_W'(buf_read[c]);
    end
  end

  // A ready first-copy burst wins; the grant rotates among the other clients
  logic [CLIENT_W-1:0] arb_next;
  logic [CLIENT_W-1:0] arb_winner;
  logic                arb_any;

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
    if (split_eligible[PRIO]) arb_winner = CLIENT_W'(PRIO);
  end

  // The reserve keeps the other clients below the limit, so the limit only
  // ever holds back a first-copy burst beyond the reserved slots
  assign ar_load = arb_any && ar_free && (rd_outstanding < OUT_W'(OUTSTANDING));

  always_comb begin
    arb_grant = '0;
    if (ar_load) arb_grant[arb_winner] = 1'b1;
  end

  // The rotation moves on only past a client it served
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_next <= '0;
    else if (ar_load && !arb_grant[PRIO])
      arb_next <= (int'(arb_winner) == CLIENTS - 1) ? '0 : arb_winner + 1'b1;
  end

  // Address channel register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arvalid <= 1'b0;
      axi_arid    <= '0;
      axi_araddr  <= '0;
      axi_arlen   <= '0;
    end else if (ar_free) begin
      axi_arvalid <= ar_load;
      if (ar_load) begin
        axi_arid   <= AXI_ID_W'(arb_winner);
        axi_araddr <= split_addr[arb_winner];
        axi_arlen  <= AXI_LEN_W'(split_burst_beats[arb_winner] - 1'b1);
      end
    end
  end

  assign axi_arsize  = 3'd5;
  assign axi_arburst = 2'b01;
  assign axi_arcache = 4'b0011;
  assign axi_arprot  = 3'b000;

  // Count bursts from grant to last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_outstanding <= '0;
    else if (ar_load != r_last_beat)
      rd_outstanding <= ar_load ? rd_outstanding + 1'b1 : rd_outstanding - 1'b1;
  end

  // Read data is always taken once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) axi_rready <= 1'b0;
    else axi_rready <= 1'b1;
  end

  // IDs above the client count and the low response bit carry nothing here
  logic unused_r_fields;

  assign unused_r_fields = ^{axi_rid, axi_rresp[0]};

  // Register the read data channel
  logic                  r_valid_s1;
  logic [  CLIENT_W-1:0] r_client_s1;
  logic                  r_error_s1;
  logic                  r_last_s1;
  logic [AXI_DATA_W-1:0] r_data_s1;
  logic [ECC_WORD_W-1:0] r_ecc_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1  <= 1'b0;
      r_client_s1 <= '0;
      r_error_s1  <= 1'b0;
      r_last_s1   <= 1'b0;
    end else begin
      r_valid_s1 <= axi_rvalid && axi_rready;
      if (axi_rvalid && axi_rready) begin
        r_client_s1 <= CLIENT_W'(axi_rid);
        r_error_s1  <= axi_rresp[1];
        r_last_s1   <= axi_rlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axi_rvalid && axi_rready) r_data_s1 <= axi_rdata;
  end

  // Encode each 64-bit slice
  for (genvar s = 0; s < SLICES; s++) begin : g_encode
    logic [CHECK_W-1:0] slice_check;

    crn_secded_enc #(
        .DATA_W(SLICE_W)
    ) u_enc (
        .secded_data_in  (r_data_s1[s*SLICE_W+:SLICE_W]),
        .secded_check_out(slice_check)
    );

    assign r_ecc_word[s*(SLICE_W+CHECK_W)+:SLICE_W+CHECK_W] = {
      slice_check, r_data_s1[s*SLICE_W+:SLICE_W]
    };
  end

  // Per-client return buffer and delivery
  logic [CLIENTS-1:0]                 ecc_event_corrected;
  logic [CLIENTS-1:0]                 ecc_event_uncorr;
  logic [CLIENTS-1:0][BUF_ADDR_W-1:0] ecc_event_addr;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    localparam int DEPTH = client_buf_beats(c);
    localparam int BUF_W = $clog2(DEPTH);

    logic                     r_write;
    logic [        BUF_W-1:0] buf_wr_ptr;
    logic [        BUF_W-1:0] buf_rd_ptr;
    logic                     burst_err_acc;
    logic [    BURST_PTR_W:0] burst_issue_ptr;
    logic [    BURST_PTR_W:0] burst_done_ptr;
    logic [    BURST_PTR_W:0] burst_read_ptr;
    logic [BURST_BEATS_W-1:0] burst_beats_mem [CLIENT_BURSTS];
    logic                     burst_last_mem  [CLIENT_BURSTS];
    logic                     burst_err_mem   [CLIENT_BURSTS];
    logic [   BEAT_IDX_W-1:0] read_beat;
    logic                     burst_ready;
    logic                     read_final;
    logic [    OUT_CNT_W-1:0] out_reserved;
    logic                     out_pop;

    assign r_write = r_valid_s1 && (r_client_s1 == CLIENT_W'(c));
    assign burst_fifo_full[c] = (burst_issue_ptr[BURST_PTR_W] != burst_read_ptr[BURST_PTR_W]) &&
        (burst_issue_ptr[BURST_PTR_W-1:0] == burst_read_ptr[BURST_PTR_W-1:0]);

    // Record each burst at issue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) burst_issue_ptr <= '0;
      else if (arb_grant[c]) burst_issue_ptr <= burst_issue_ptr + 1'b1;
    end

    always_ff @(posedge clk) begin
      if (arb_grant[c]) begin
        burst_beats_mem[burst_issue_ptr[BURST_PTR_W-1:0]] <= split_burst_beats[c];
        burst_last_mem[burst_issue_ptr[BURST_PTR_W-1:0]]  <= split_burst_last[c];
      end
    end

    // Store beats and close each burst on its last beat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_wr_ptr     <= '0;
        burst_err_acc  <= 1'b0;
        burst_done_ptr <= '0;
      end else if (r_write) begin
        buf_wr_ptr    <= buf_wr_ptr + 1'b1;
        burst_err_acc <= r_last_s1 ? 1'b0 : (burst_err_acc || r_error_s1);
        if (r_last_s1) burst_done_ptr <= burst_done_ptr + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (r_write && r_last_s1)
        burst_err_mem[burst_done_ptr[BURST_PTR_W-1:0]] <= burst_err_acc || r_error_s1;
    end

    // Read whole bursts only, so that every beat carries its burst's error
    assign burst_ready = burst_read_ptr != burst_done_ptr;
    assign buf_read[c] = burst_ready && (out_reserved < OUT_CNT_W'(OUT_DEPTH));
    assign read_final = read_beat == BEAT_IDX_W'(burst_beats_mem[burst_read_ptr[BURST_PTR_W-1:0]] - 1'b1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_rd_ptr     <= '0;
        read_beat      <= '0;
        burst_read_ptr <= '0;
      end else if (buf_read[c]) begin
        buf_rd_ptr <= buf_rd_ptr + 1'b1;
        read_beat  <= read_final ? '0 : read_beat + 1'b1;
        if (read_final) burst_read_ptr <= burst_read_ptr + 1'b1;
      end
    end

    // Reserve output space at the RAM read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) out_reserved <= '0;
      else if (buf_read[c] != out_pop)
        out_reserved <= buf_read[c] ? out_reserved + 1'b1 : out_reserved - 1'b1;
    end

    logic [ECC_WORD_W-1:0] buf_rdata;

    crn_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(ECC_WORD_W)
    ) u_buf (
        .clk          (clk),
        .ram_rd_en    (buf_read[c]),
        .ram_rd_addr  (buf_rd_ptr),
        .ram_rdata    (buf_rdata),
        .ram_wr_en    (r_write),
        .ram_wr_addr  (buf_wr_ptr),
        .ram_wdata    (r_ecc_word),
        .ram_flip_en  (1'b0),
        .ram_flip_addr('0),
        .ram_flip_mask('0)
    );

    // RAM output stage
    logic             rd_valid_s1;
    logic             rd_last_s1;
    logic             rd_error_s1;
    logic [BUF_W-1:0] rd_addr_s1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid_s1 <= 1'b0;
        rd_last_s1  <= 1'b0;
        rd_error_s1 <= 1'b0;
        rd_addr_s1  <= '0;
      end else begin
        rd_valid_s1 <= buf_read[c];
        if (buf_read[c]) begin
          rd_last_s1  <= read_final && burst_last_mem[burst_read_ptr[BURST_PTR_W-1:0]];
          rd_error_s1 <= burst_err_mem[burst_read_ptr[BURST_PTR_W-1:0]];
          rd_addr_s1  <= buf_rd_ptr;
        end
      end
    end

    // Correct each slice
    logic [AXI_DATA_W-1:0] rd_data_fixed;
    logic [    SLICES-1:0] slice_corrected;
    logic [    SLICES-1:0] slice_uncorr;

    for (genvar s = 0; s < SLICES; s++) begin : g_decode
      localparam int BASE = s * (SLICE_W + CHECK_W);

      crn_secded_dec #(
          .DATA_W(SLICE_W)
      ) u_dec (
          .secded_data_in      (buf_rdata[BASE+:SLICE_W]),
          .secded_check_in     (buf_rdata[BASE+SLICE_W+:CHECK_W]),
          .secded_data_out     (rd_data_fixed[s*SLICE_W+:SLICE_W]),
          .secded_corrected    (slice_corrected[s]),
          .secded_uncorrectable(slice_uncorr[s])
      );
    end

    // Event stage, for the fault log only
    logic             event_valid_s2;
    logic             event_corrected_s2;
    logic             event_uncorr_s2;
    logic [BUF_W-1:0] event_addr_s2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_valid_s2     <= 1'b0;
        event_corrected_s2 <= 1'b0;
        event_uncorr_s2    <= 1'b0;
        event_addr_s2      <= '0;
      end else begin
        event_valid_s2 <= rd_valid_s1;
        if (rd_valid_s1) begin
          event_corrected_s2 <= |slice_corrected && !(|slice_uncorr);
          event_uncorr_s2    <= |slice_uncorr;
          event_addr_s2      <= rd_addr_s1;
        end
      end
    end

    assign ecc_event_corrected[c] = event_valid_s2 && event_corrected_s2;
    assign ecc_event_uncorr[c] = event_valid_s2 && event_uncorr_s2;
    assign ecc_event_addr[c] = BUF_ADDR_W'(event_addr_s2);

    // Output queue, never full because space was reserved
    // The corrected beat is written straight from the RAM output cycle, so a
    // beat holds its entry for three cycles from the read to the pop and
    // three entries keep one beat a cycle going.
    dma_rd_data_t                 out_mem    [OUT_DEPTH];
    logic         [OUT_PTR_W-1:0] out_wr_ptr;
    logic         [OUT_PTR_W-1:0] out_rd_ptr;
    logic         [OUT_CNT_W-1:0] out_count;
    dma_rd_data_t                 out_entry;

    assign out_entry.data = rd_data_fixed;
    assign out_entry.last = rd_last_s1;
    assign out_entry.error = rd_error_s1 || (|slice_uncorr);
    assign out_entry.ecc = !rd_error_s1 && (|slice_uncorr);
    assign out_pop = dma_cl_rd_valid[c] && cl_dma_rd_ready[c];
    assign dma_cl_rd_valid[c] = out_count != '0;
    assign dma_cl_rd_data[c] = out_mem[out_rd_ptr];

    always_ff @(posedge clk) begin
      if (rd_valid_s1) out_mem[out_wr_ptr] <= out_entry;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_wr_ptr <= '0;
        out_rd_ptr <= '0;
        out_count  <= '0;
      end else begin
        if (rd_valid_s1)
          out_wr_ptr <= (out_wr_ptr == OUT_PTR_W'(OUT_DEPTH - 1)) ? '0 : out_wr_ptr + 1'b1;
        if (out_pop)
          out_rd_ptr <= (out_rd_ptr == OUT_PTR_W'(OUT_DEPTH - 1)) ? '0 : out_rd_ptr + 1'b1;
        if (rd_valid_s1 != out_pop) out_count <= rd_valid_s1 ? out_count + 1'b1 : out_count - 1'b1;
      end
    end
  end

  // Log one ECC event at a time, uncorrectable ones first. Events that meet a
  // pending one are not held but counted as lost by the fault log.
  logic         log_take;
  logic         log_found;
  fault_event_t log_next;

  always_comb begin
    log_found = 1'b0;
    log_next  = '0;
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      if (ecc_event_corrected[c]) begin
        log_found     = 1'b1;
        log_next.kind = FK_RAM_CORRECTED;
        log_next.addr = 16'({CLIENT_W'(c), ecc_event_addr[c]});
      end
    end
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      if (ecc_event_uncorr[c]) begin
        log_found     = 1'b1;
        log_next.kind = FK_RAM_UNCORR;
        log_next.addr = 16'({CLIENT_W'(c), ecc_event_addr[c]});
      end
    end
    log_next.source = MEM_DMA;
  end

  assign log_take = log_found && (!dma_log_valid || log_dma_ready);

  // Count the events left behind
  always_comb begin
    dma_log_lost = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      dma_log_lost = dma_log_lost + 3'(ecc_event_corrected[c] || ecc_event_uncorr[c]);
    end
    dma_log_lost = dma_log_lost - 3'(log_take);
  end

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
