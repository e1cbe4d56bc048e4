// Transmit path

module crn_encoder
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = LANES_MAX
) (
    input logic clk,
    input logic rst_n,

    // Rings
    input  logic       [NUM_RINGS-1:0] ring_desc_valid,
    input  job_t       [NUM_RINGS-1:0] ring_desc_job,
    output logic       [NUM_RINGS-1:0] enc_ring_pop,
    input  ring_type_e [NUM_RINGS-1:0] ring_type,
    input  logic       [NUM_RINGS-1:0] ring_accepting,
    input  logic       [NUM_RINGS-1:0] ring_aborting,

    // Reorder buffer
    input  logic     [ NUM_RINGS-1:0]                 rob_free,
    input  logic     [ NUM_RINGS-1:0][ROB_SLOT_W-1:0] rob_tail_slot,
    output logic     [ NUM_RINGS-1:0]                 enc_rob_alloc,
    output logic                                      enc_rob_valid,
    input  logic                                      rob_enc_ready,
    output logic     [ROB_ADDR_W-1:0]                 enc_rob_index,
    output cpl_rec_t                                  enc_rob_rec,

    // Code table and pool
    output logic         [  CODE_ID_W-1:0] enc_code_lookup_id,
    input  logic                           code_enc_valid,
    input  code_params_t                   code_enc_params,
    output logic                           enc_code_job_start,
    output logic         [  CODE_ID_W-1:0] enc_code_job_id,
    output logic         [      GEN_W-1:0] enc_code_job_gen,
    input  logic                           regs_code_commit,
    input  logic                           regs_code_invalidate,
    input  logic         [  CODE_ID_W-1:0] regs_code_sel,
    output logic                           enc_code_req_valid,
    output logic         [POOL_WORD_W-1:0] enc_code_req_word,
    input  logic                           code_enc_req_ready,
    input  logic                           code_enc_rsp_valid,
    input  code_rsp_t                      code_enc_rsp,

    // Payload reads
    output logic         enc_dma_rd_req_valid,
    input  logic         dma_enc_rd_req_ready,
    output dma_req_t     enc_dma_rd_req,
    input  logic         dma_enc_rd_valid,
    output logic         enc_dma_rd_ready,
    input  dma_rd_data_t dma_enc_rd_data,

    // Transmit egress
    output logic                tx_tvalid,
    input  logic                tx_tready,
    output logic [STREAM_W-1:0] tx_tdata,
    output logic                tx_tuser,
    output logic [  RING_W-1:0] tx_tdest,
    output logic                tx_tlast
);

  logic                          in_tbl_build_valid;
  logic         [ENC_BANK_W-1:0] in_tbl_build_bank;
  code_params_t                  in_tbl_build_code;
  logic                          tbl_in_build_done;
  logic                          tbl_in_build_ecc;
  logic                          in_pack_job_valid;
  logic                          pack_in_job_ready;
  enc_pack_t                     in_pack_job;
  logic                          pack_in_release_valid;
  logic         [ENC_BANK_W-1:0] pack_in_release_bank;
  logic                          pack_core_valid;
  logic                          core_pack_ready;
  enc_geom_t                     pack_core_geom;
  logic                          pack_core_error;
  logic                          pack_core_ecc;
  logic         [     LANES-1:0] pack_core_col;
  logic         [ENC_BANK_W-1:0] pack_tbl_rd_bank;
  logic                          core_tbl_rd_en;
  logic         [     COL_W-1:0] core_tbl_rd_col;
  enc_slot_t    [ ENC_SLOTS-1:0] tbl_core_slots;
  logic                          core_out_valid;
  logic                          out_core_ready;
  logic         [     LANES-1:0] core_out_col;
  logic         [       Z_W-1:0] core_out_keep;
  logic                          core_out_last;
  logic                          core_out_error;
  logic                          core_out_ecc;
  logic                          in_out_job_valid;
  logic                          out_in_job_ready;
  enc_job_t                      in_out_job;

  // Job intake, table banks and payload requests
  crn_enc_in u_in (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ring_desc_valid      (ring_desc_valid),
      .ring_desc_job        (ring_desc_job),
      .enc_ring_pop         (enc_ring_pop),
      .ring_type            (ring_type),
      .ring_accepting       (ring_accepting),
      .rob_free             (rob_free),
      .rob_tail_slot        (rob_tail_slot),
      .enc_rob_alloc        (enc_rob_alloc),
      .enc_code_lookup_id   (enc_code_lookup_id),
      .code_enc_valid       (code_enc_valid),
      .code_enc_params      (code_enc_params),
      .enc_code_job_start   (enc_code_job_start),
      .enc_code_job_id      (enc_code_job_id),
      .enc_code_job_gen     (enc_code_job_gen),
      .regs_code_commit     (regs_code_commit),
      .regs_code_invalidate (regs_code_invalidate),
      .regs_code_sel        (regs_code_sel),
      .in_tbl_build_valid   (in_tbl_build_valid),
      .in_tbl_build_bank    (in_tbl_build_bank),
      .in_tbl_build_code    (in_tbl_build_code),
      .tbl_in_build_done    (tbl_in_build_done),
      .tbl_in_build_ecc     (tbl_in_build_ecc),
      .in_dma_rd_req_valid  (enc_dma_rd_req_valid),
      .dma_in_rd_req_ready  (dma_enc_rd_req_ready),
      .in_dma_rd_req        (enc_dma_rd_req),
      .in_pack_job_valid    (in_pack_job_valid),
      .pack_in_job_ready    (pack_in_job_ready),
      .in_pack_job          (in_pack_job),
      .pack_in_release_valid(pack_in_release_valid),
      .pack_in_release_bank (pack_in_release_bank),
      .in_out_job_valid     (in_out_job_valid),
      .out_in_job_ready     (out_in_job_ready),
      .in_out_job           (in_out_job)
  );

  // Payload, CRC and information columns
  crn_enc_pack #(
      .LANES(LANES)
  ) u_pack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .in_pack_job_valid    (in_pack_job_valid),
      .pack_in_job_ready    (pack_in_job_ready),
      .in_pack_job          (in_pack_job),
      .pack_in_release_valid(pack_in_release_valid),
      .pack_in_release_bank (pack_in_release_bank),
      .dma_pack_rd_valid    (dma_enc_rd_valid),
      .pack_dma_rd_ready    (enc_dma_rd_ready),
      .dma_pack_rd_data     (dma_enc_rd_data),
      .pack_core_valid      (pack_core_valid),
      .core_pack_ready      (core_pack_ready),
      .pack_core_geom       (pack_core_geom),
      .pack_core_error      (pack_core_error),
      .pack_core_ecc        (pack_core_ecc),
      .pack_core_col        (pack_core_col),
      .pack_tbl_rd_bank     (pack_tbl_rd_bank)
  );

  // Column-ordered tables, one bank per code in use
  crn_enc_table u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_tbl_build_valid(in_tbl_build_valid),
      .in_tbl_build_bank (in_tbl_build_bank),
      .in_tbl_build_code (in_tbl_build_code),
      .tbl_in_build_done (tbl_in_build_done),
      .tbl_in_build_ecc  (tbl_in_build_ecc),
      .enc_code_req_valid(enc_code_req_valid),
      .enc_code_req_word (enc_code_req_word),
      .code_enc_req_ready(code_enc_req_ready),
      .code_enc_rsp_valid(code_enc_rsp_valid),
      .code_enc_rsp      (code_enc_rsp),
      .core_tbl_rd_en    (core_tbl_rd_en),
      .core_tbl_rd_col   (core_tbl_rd_col),
      .pack_tbl_rd_bank  (pack_tbl_rd_bank),
      .tbl_core_slots    (tbl_core_slots)
  );

  // Parity
  crn_enc_core #(
      .LANES(LANES)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_core_valid  (pack_core_valid),
      .core_in_ready  (core_pack_ready),
      .in_core_geom   (pack_core_geom),
      .in_core_error  (pack_core_error),
      .in_core_ecc    (pack_core_ecc),
      .in_core_col    (pack_core_col),
      .core_tbl_rd_en (core_tbl_rd_en),
      .core_tbl_rd_col(core_tbl_rd_col),
      .tbl_core_slots (tbl_core_slots),
      .core_out_valid (core_out_valid),
      .out_core_ready (out_core_ready),
      .core_out_col   (core_out_col),
      .core_out_keep  (core_out_keep),
      .core_out_last  (core_out_last),
      .core_out_error (core_out_error),
      .core_out_ecc   (core_out_ecc)
  );

  // Rate matching and egress
  crn_enc_out #(
      .LANES(LANES)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_out_job_valid(in_out_job_valid),
      .out_in_job_ready(out_in_job_ready),
      .in_out_job      (in_out_job),
      .core_out_valid  (core_out_valid),
      .out_core_ready  (out_core_ready),
      .core_out_col    (core_out_col),
      .core_out_keep   (core_out_keep),
      .core_out_last   (core_out_last),
      .core_out_error  (core_out_error),
      .core_out_ecc    (core_out_ecc),
      .ring_aborting   (ring_aborting),
      .tx_tvalid       (tx_tvalid),
      .tx_tready       (tx_tready),
      .tx_tdata        (tx_tdata),
      .tx_tuser        (tx_tuser),
      .tx_tdest        (tx_tdest),
      .tx_tlast        (tx_tlast),
      .out_rob_valid   (enc_rob_valid),
      .rob_out_ready   (rob_enc_ready),
      .out_rob_index   (enc_rob_index),
      .out_rob_rec     (enc_rob_rec)
  );

endmodule
