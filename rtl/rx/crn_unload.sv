// Decoded frame unload

module crn_unload
  import crn_pkg::*;
#(
    parameter int NUM_CORES = NUM_CORES_MAX,
    parameter bit ENABLE_STATS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Job from the dispatcher
    input  logic                       disp_unld_valid,
    output logic                       unld_disp_ready,
    input  unld_job_t                  disp_unld_job,
    input  logic                       disp_unld_kill,
    output logic                       unld_disp_kill_ready,
    input  logic      [    CORE_W-1:0] disp_unld_kill_core,
    input  logic      [CHAN_SEL_W-1:0] disp_unld_kill_buffer,
    output logic                       unld_disp_killed,
    output logic      [    CORE_W-1:0] unld_disp_killed_core,
    output logic      [CHAN_SEL_W-1:0] unld_disp_killed_buffer,

    // Core unload ports
    output logic    [NUM_CORES-1:0]                unld_core_start,
    input  logic    [NUM_CORES-1:0]                core_unld_valid,
    output logic    [NUM_CORES-1:0]                unld_core_ready,
    input  logic    [NUM_CORES-1:0][    COL_W-1:0] core_unld_col,
    input  logic    [NUM_CORES-1:0][LANES_MAX-1:0] core_unld_dec,
    input  logic    [NUM_CORES-1:0][LANES_MAX-1:0] core_unld_hard,
    input  logic    [NUM_CORES-1:0][LANES_MAX-1:0] core_unld_erase,
    input  logic    [NUM_CORES-1:0]                core_disp_unld_done,
    input  logic    [NUM_CORES-1:0]                core_disp_unld_fault,
    input  mem_id_e                                core_disp_unld_mem  [NUM_CORES],
    input  logic    [NUM_CORES-1:0][         15:0] core_disp_unld_addr,
    output logic    [NUM_CORES-1:0]                unld_core_release,

    // DMA write client
    output logic                      unld_dma_wr_req_valid,
    input  logic                      dma_unld_wr_req_ready,
    output dma_req_t                  unld_dma_wr_req,
    output logic                      unld_dma_wr_valid,
    input  logic                      dma_unld_wr_ready,
    output logic     [AXI_DATA_W-1:0] unld_dma_wr_data,
    input  logic                      dma_unld_wr_rsp_valid,
    input  logic                      dma_unld_wr_rsp_error,
    input  logic                      dma_unld_wr_rsp_ecc,

    // Reorder buffer write
    output logic                      unld_rob_valid,
    output logic     [ROB_ADDR_W-1:0] unld_rob_index,
    output cpl_rec_t                  unld_rob_rec,
    input  logic                      rob_unld_ready,

    // Job finished
    output logic              unld_disp_done,
    output logic [CORE_W-1:0] unld_disp_core,

    // Fault log
    output logic         unld_log_valid,
    output fault_event_t unld_log_event,
    input  logic         log_unld_ready,
    output logic         unld_log_lost
);


  localparam int BEAT_W = AXI_DATA_W;
  localparam int WIDE_W = 2 * BEAT_W;
  localparam int FILL_W = $clog2(BEAT_W);
  localparam int COL_CNT_W = $clog2(LANES_MAX + 1);
  localparam int CRC_W = 32;
  localparam int CRC_BYTES_W = $clog2(BEAT_BYTES + 1);
  localparam int OUT_DEPTH = 16;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int SLICE_W = 64;
  localparam int CHECK_W = 8;
  localparam int OUT_WORD_W = (BEAT_W / SLICE_W) * (SLICE_W + CHECK_W);

  // Control to the packing pipeline
  logic                   unld_pack_restart;
  logic                   unld_pack_out_start;
  logic                   unld_pack_save;
  logic [        Z_W-1:0] unld_pack_z;
  logic [      LEN_W-1:0] unld_pack_out_len;
  logic [      LEN_W-1:0] unld_pack_info_len;
  logic [      LEN_W-1:0] unld_pack_k_len;
  logic [      LEN_W-1:0] unld_pack_sent_end;
  logic                   unld_pack_take;
  logic                   unld_pack_last;
  logic [  LANES_MAX-1:0] unld_pack_dec;
  logic [  LANES_MAX-1:0] unld_pack_hard;
  logic [  LANES_MAX-1:0] unld_pack_erase;
  logic                   pack_unld_valid_s6;
  logic                   pack_unld_last_s6;
  logic                   pack_unld_emit_s6;
  logic [     FILL_W-1:0] pack_unld_fill_after_s6;
  logic [     WIDE_W-1:0] pack_unld_wide_s6;
  logic [  LANES_MAX-1:0] pack_unld_erase_s6;
  logic [  COL_CNT_W-1:0] pack_unld_fixed_s6;
  logic [  COL_CNT_W-1:0] pack_unld_erased_s6;

  // Control to the CRC
  logic                   unld_crc_valid;
  logic                   unld_crc_first;
  logic                   unld_crc_last;
  logic [CRC_BYTES_W-1:0] unld_crc_bytes;
  logic [     BEAT_W-1:0] unld_crc_data;
  logic                   crc_unld_done;
  logic [      CRC_W-1:0] crc_unld_value;

  // Control to the output queue and its RAM
  logic                   unld_queue_push;
  logic [     RING_W-1:0] unld_queue_ring;
  logic [ RING_IDX_W-1:0] unld_queue_desc_index;
  logic                   queue_unld_pop;
  logic                   queue_unld_uncorrectable;

  // Queue RAM port
  logic                   queue_ram_rd_en;
  logic [  OUT_PTR_W-1:0] queue_ram_rd_addr;
  logic [ OUT_WORD_W-1:0] ram_queue_rdata;
  logic                   queue_ram_wr_en;
  logic [  OUT_PTR_W-1:0] queue_ram_wr_addr;
  logic [ OUT_WORD_W-1:0] queue_ram_wdata;

  crn_unload_ctrl #(
      .NUM_CORES   (NUM_CORES),
      .ENABLE_STATS(ENABLE_STATS),
      .OUT_DEPTH   (OUT_DEPTH)
  ) u_ctrl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .disp_unld_valid         (disp_unld_valid),
      .unld_disp_ready         (unld_disp_ready),
      .disp_unld_job           (disp_unld_job),
      .disp_unld_kill          (disp_unld_kill),
      .unld_disp_kill_ready    (unld_disp_kill_ready),
      .disp_unld_kill_core     (disp_unld_kill_core),
      .disp_unld_kill_buffer   (disp_unld_kill_buffer),
      .unld_disp_killed        (unld_disp_killed),
      .unld_disp_killed_core   (unld_disp_killed_core),
      .unld_disp_killed_buffer (unld_disp_killed_buffer),
      .unld_core_start         (unld_core_start),
      .core_unld_valid         (core_unld_valid),
      .unld_core_ready         (unld_core_ready),
      .core_unld_col           (core_unld_col),
      .core_unld_dec           (core_unld_dec),
      .core_unld_hard          (core_unld_hard),
      .core_unld_erase         (core_unld_erase),
      .core_disp_unld_done     (core_disp_unld_done),
      .core_disp_unld_fault    (core_disp_unld_fault),
      .core_disp_unld_mem      (core_disp_unld_mem),
      .core_disp_unld_addr     (core_disp_unld_addr),
      .unld_core_release       (unld_core_release),
      .unld_dma_wr_req_valid   (unld_dma_wr_req_valid),
      .dma_unld_wr_req_ready   (dma_unld_wr_req_ready),
      .unld_dma_wr_req         (unld_dma_wr_req),
      .dma_unld_wr_rsp_valid   (dma_unld_wr_rsp_valid),
      .dma_unld_wr_rsp_error   (dma_unld_wr_rsp_error),
      .dma_unld_wr_rsp_ecc     (dma_unld_wr_rsp_ecc),
      .unld_rob_valid          (unld_rob_valid),
      .unld_rob_index          (unld_rob_index),
      .unld_rob_rec            (unld_rob_rec),
      .rob_unld_ready          (rob_unld_ready),
      .unld_disp_done          (unld_disp_done),
      .unld_disp_core          (unld_disp_core),
      .unld_pack_restart       (unld_pack_restart),
      .unld_pack_out_start     (unld_pack_out_start),
      .unld_pack_save          (unld_pack_save),
      .unld_pack_z             (unld_pack_z),
      .unld_pack_out_len       (unld_pack_out_len),
      .unld_pack_info_len      (unld_pack_info_len),
      .unld_pack_k_len         (unld_pack_k_len),
      .unld_pack_sent_end      (unld_pack_sent_end),
      .unld_pack_take          (unld_pack_take),
      .unld_pack_last          (unld_pack_last),
      .unld_pack_dec           (unld_pack_dec),
      .unld_pack_hard          (unld_pack_hard),
      .unld_pack_erase         (unld_pack_erase),
      .pack_unld_valid_s6      (pack_unld_valid_s6),
      .pack_unld_last_s6       (pack_unld_last_s6),
      .pack_unld_emit_s6       (pack_unld_emit_s6),
      .pack_unld_fill_after_s6 (pack_unld_fill_after_s6),
      .pack_unld_wide_s6       (pack_unld_wide_s6),
      .pack_unld_erase_s6      (pack_unld_erase_s6),
      .pack_unld_fixed_s6      (pack_unld_fixed_s6),
      .pack_unld_erased_s6     (pack_unld_erased_s6),
      .unld_crc_valid          (unld_crc_valid),
      .unld_crc_first          (unld_crc_first),
      .unld_crc_last           (unld_crc_last),
      .unld_crc_bytes          (unld_crc_bytes),
      .unld_crc_data           (unld_crc_data),
      .crc_unld_done           (crc_unld_done),
      .crc_unld_value          (crc_unld_value),
      .unld_queue_push         (unld_queue_push),
      .unld_queue_wdata        (queue_ram_wdata),
      .unld_queue_ring         (unld_queue_ring),
      .unld_queue_desc_index   (unld_queue_desc_index),
      .queue_unld_pop          (queue_unld_pop),
      .queue_unld_uncorrectable(queue_unld_uncorrectable)
  );

  // Column packing, six stages
  crn_unload_pack u_pack (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .unld_pack_restart      (unld_pack_restart),
      .unld_pack_out_start    (unld_pack_out_start),
      .unld_pack_save         (unld_pack_save),
      .unld_pack_z            (unld_pack_z),
      .unld_pack_out_len      (unld_pack_out_len),
      .unld_pack_info_len     (unld_pack_info_len),
      .unld_pack_k_len        (unld_pack_k_len),
      .unld_pack_sent_end     (unld_pack_sent_end),
      .unld_pack_take         (unld_pack_take),
      .unld_pack_last         (unld_pack_last),
      .unld_pack_dec          (unld_pack_dec),
      .unld_pack_hard         (unld_pack_hard),
      .unld_pack_erase        (unld_pack_erase),
      .pack_unld_valid_s6     (pack_unld_valid_s6),
      .pack_unld_last_s6      (pack_unld_last_s6),
      .pack_unld_emit_s6      (pack_unld_emit_s6),
      .pack_unld_fill_after_s6(pack_unld_fill_after_s6),
      .pack_unld_wide_s6      (pack_unld_wide_s6),
      .pack_unld_erase_s6     (pack_unld_erase_s6),
      .pack_unld_fixed_s6     (pack_unld_fixed_s6),
      .pack_unld_erased_s6    (pack_unld_erased_s6)
  );

  // CRC over the payload beats
  crn_crc32 u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_crc_valid(unld_crc_valid),
      .src_crc_first(unld_crc_first),
      .src_crc_last (unld_crc_last),
      .src_crc_bytes(unld_crc_bytes),
      .src_crc_data (unld_crc_data),
      .crc_src_done (crc_unld_done),
      .crc_src_value(crc_unld_value)
  );

  // Output queue
  crn_unload_queue #(
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .unld_queue_push         (unld_queue_push),
      .unld_queue_ring         (unld_queue_ring),
      .unld_queue_desc_index   (unld_queue_desc_index),
      .queue_unld_pop          (queue_unld_pop),
      .queue_unld_uncorrectable(queue_unld_uncorrectable),
      .queue_ram_rd_en         (queue_ram_rd_en),
      .queue_ram_rd_addr       (queue_ram_rd_addr),
      .ram_queue_rdata         (ram_queue_rdata),
      .queue_ram_wr_en         (queue_ram_wr_en),
      .queue_ram_wr_addr       (queue_ram_wr_addr),
      .unld_dma_wr_valid       (unld_dma_wr_valid),
      .dma_unld_wr_ready       (dma_unld_wr_ready),
      .unld_dma_wr_data        (unld_dma_wr_data),
      .unld_log_valid          (unld_log_valid),
      .unld_log_event          (unld_log_event),
      .log_unld_ready          (log_unld_ready),
      .unld_log_lost           (unld_log_lost)
  );

  crn_ram_1r1w #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_WORD_W)
  ) u_out_ram (
      .clk          (clk),
      .ram_rd_en    (queue_ram_rd_en),
      .ram_rd_addr  (queue_ram_rd_addr),
      .ram_rdata    (ram_queue_rdata),
      .ram_wr_en    (queue_ram_wr_en),
      .ram_wr_addr  (queue_ram_wr_addr),
      .ram_wdata    (queue_ram_wdata),
      .ram_flip_en  (1'b0),
      .ram_flip_addr('0),
      .ram_flip_mask('0)
  );

endmodule
