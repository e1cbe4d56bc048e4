// Unload output queue control

module crn_unload_queue
  import crn_pkg::*;
#(
    parameter  int DEPTH   = 16,
    localparam int BEAT_W  = AXI_DATA_W,
    localparam int SLICE_W = 64,
    localparam int SLICES  = BEAT_W / SLICE_W,
    localparam int CHECK_W = 8,
    localparam int WORD_W  = SLICES * (SLICE_W + CHECK_W),
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Beats from the unload control
    input  logic                  unld_queue_push,
    input  logic [    RING_W-1:0] unld_queue_ring,
    input  logic [RING_IDX_W-1:0] unld_queue_desc_index,
    output logic                  queue_unld_pop,
    output logic                  queue_unld_uncorrectable,

    // Queue RAM
    output logic              queue_ram_rd_en,
    output logic [ PTR_W-1:0] queue_ram_rd_addr,
    input  logic [WORD_W-1:0] ram_queue_rdata,
    output logic              queue_ram_wr_en,
    output logic [ PTR_W-1:0] queue_ram_wr_addr,

    // DMA write beats
    output logic              unld_dma_wr_valid,
    input  logic              dma_unld_wr_ready,
    output logic [BEAT_W-1:0] unld_dma_wr_data,

    // Fault log
    output logic         unld_log_valid,
    output fault_event_t unld_log_event,
    input  logic         log_unld_ready,
    output logic         unld_log_lost
);

  localparam int STAGE_DEPTH = 2;
  localparam int STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);

  logic pop;

  assign pop = unld_dma_wr_valid && dma_unld_wr_ready;
  assign queue_unld_pop = pop;

  // Write pointer
  logic [PTR_W-1:0] wr_ptr_q;

  assign queue_ram_wr_en   = unld_queue_push;
  assign queue_ram_wr_addr = wr_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_ptr_q <= '0;
    else if (unld_queue_push) wr_ptr_q <= wr_ptr_q + 1'b1;
  end

  // Prefetch into the output stage
  // A read is issued while the stage will have a free entry when its word arrives, counting the
  // read in flight and the beat leaving this cycle. Two entries then keep one beat a cycle going.
  logic [    COUNT_W-1:0] ram_count_q;
  logic [      PTR_W-1:0] rd_ptr_q;
  logic                   read_s1_q;
  logic [      PTR_W-1:0] read_addr_s1_q;
  logic [STAGE_CNT_W-1:0] stage_count_q;
  logic                   stage_room;

  assign stage_room = 32'(stage_count_q) + 32'(read_s1_q) <= 32'(pop) + 1;
  assign queue_ram_rd_en = (ram_count_q != '0) && stage_room;
  assign queue_ram_rd_addr = rd_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q    <= '0;
      rd_ptr_q       <= '0;
      read_s1_q      <= 1'b0;
      read_addr_s1_q <= '0;
    end else begin
      if (unld_queue_push != queue_ram_rd_en)
        ram_count_q <= unld_queue_push ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      if (queue_ram_rd_en) rd_ptr_q <= rd_ptr_q + 1'b1;
      read_s1_q <= queue_ram_rd_en;
      if (queue_ram_rd_en) read_addr_s1_q <= rd_ptr_q;
    end
  end

  // Correct each slice
  logic [BEAT_W-1:0] read_fixed;
  logic [SLICES-1:0] slice_corrected;
  logic [SLICES-1:0] slice_uncorrectable;

  for (genvar s = 0; s < SLICES; s++) begin : g_decode
    localparam int BASE = s * (SLICE_W + CHECK_W);

    crn_secded_dec #(
        .DATA_W(SLICE_W)
    ) u_dec (
        .secded_data_in      (ram_queue_rdata[BASE+:SLICE_W]),
        .secded_check_in     (ram_queue_rdata[BASE+SLICE_W+:CHECK_W]),
        .secded_data_out     (read_fixed[s*SLICE_W+:SLICE_W]),
        .secded_corrected    (slice_corrected[s]),
        .secded_uncorrectable(slice_uncorrectable[s])
    );
  end

  // Output stage
  logic [BEAT_W-1:0] stage_mem  [STAGE_DEPTH];
  logic              stage_wr_q;
  logic              stage_rd_q;

  assign unld_dma_wr_valid = stage_count_q != '0;
  assign unld_dma_wr_data  = stage_mem[stage_rd_q];

  always_ff @(posedge clk) begin
    if (read_s1_q) stage_mem[stage_wr_q] <= read_fixed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr_q    <= 1'b0;
      stage_rd_q    <= 1'b0;
      stage_count_q <= '0;
    end else begin
      if (read_s1_q) stage_wr_q <= !stage_wr_q;
      if (pop) stage_rd_q <= !stage_rd_q;
      if (read_s1_q != pop)
        stage_count_q <= read_s1_q ? stage_count_q + 1'b1 : stage_count_q - 1'b1;
    end
  end

  // Event stage
  logic             event_valid_q;
  logic             event_uncorrectable_q;
  logic [PTR_W-1:0] event_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q         <= 1'b0;
      event_uncorrectable_q <= 1'b0;
      event_addr_q          <= '0;
    end else begin
      event_valid_q <= read_s1_q && ((slice_corrected != '0) || (slice_uncorrectable != '0));
      if (read_s1_q) begin
        event_uncorrectable_q <= slice_uncorrectable != '0;
        event_addr_q          <= read_addr_s1_q;
      end
    end
  end

  // The job's status takes the uncorrectable word, and the beat still goes out
  assign queue_unld_uncorrectable = event_valid_q && event_uncorrectable_q;

  // Log one event at a time, later ones dropped while it waits
  logic         log_take;
  fault_event_t log_next;

  always_comb begin
    log_next            = '0;
    log_next.kind       = event_uncorrectable_q ? FK_RAM_UNCORR : FK_RAM_CORRECTED;
    log_next.source     = MEM_STAGE;
    log_next.addr       = 16'(event_addr_q);
    log_next.ring       = unld_queue_ring;
    log_next.desc_index = unld_queue_desc_index;
  end

  assign log_take = event_valid_q && (!unld_log_valid || log_unld_ready);
  assign unld_log_lost = event_valid_q && !log_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unld_log_valid <= 1'b0;
      unld_log_event <= '0;
    end else if (log_take) begin
      unld_log_valid <= 1'b1;
      unld_log_event <= log_next;
    end else if (log_unld_ready) begin
      unld_log_valid <= 1'b0;
    end
  end

endmodule
