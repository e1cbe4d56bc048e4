// Column-ordered code table for the encoder

module crn_enc_table
  import crn_pkg::*;
  import crn_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Build requests from the intake
    input  logic                          in_tbl_build_valid,
    input  logic         [ENC_BANK_W-1:0] in_tbl_build_bank,
    input  code_params_t                  in_tbl_build_code,
    output logic         tbl_in_build_done,
    output logic         tbl_in_build_ecc,

    // Code pool
    output logic                        enc_code_req_valid,
    output logic      [POOL_WORD_W-1:0] enc_code_req_word,
    input  logic                        code_enc_req_ready,
    input  logic                        code_enc_rsp_valid,
    input  code_rsp_t                   code_enc_rsp,

    // Core reads
    input  logic                      core_tbl_rd_en,
    input  logic      [    COL_W-1:0] core_tbl_rd_col,
    input  logic      [ENC_BANK_W-1:0] pack_tbl_rd_bank,
    output enc_slot_t [ENC_SLOTS-1:0] tbl_core_slots
);

  localparam int RSP_DEPTH = 2;
  localparam int RSP_PTR_W = $clog2(RSP_DEPTH);
  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int FILL_W = $clog2(ENC_SLOTS + 1);
  localparam int SLOT_DATA_W = LAYER_W + SHIFT_W;
  localparam int WORD_IDX_W = $clog2(ENTRIES_PER_WORD);
  localparam int WORDS_W = ENTRY_CNT_W - WORD_IDX_W + 1;
  localparam int TABLE_DEPTH = ENC_BANKS * COL_MAX;

  // Build state
  logic                                           busy_q;
  logic        [ ENC_BANK_W-1:0]                  bank_q;
  logic        [      COL_W-1:0]                  k_b_q;
  logic        [POOL_WORD_W-1:0]                  req_word_q;
  logic        [    WORDS_W-1:0]                  req_left_q;
  logic        [ENTRY_CNT_W-1:0]                  entries_left_q;
  logic        [ WORD_IDX_W-1:0]                  entry_pos_q;
  logic        [    LAYER_W-1:0]                  layer_q;
  logic                                           ecc_q;
  logic        [RSP_COUNT_W-1:0]                  credit_used_q;
  logic                                           req_take;

  // Response queue
  code_rsp_t   [  RSP_DEPTH-1:0]                  rsp_q;
  logic        [  RSP_PTR_W-1:0]                  rsp_wr_q;
  logic        [  RSP_PTR_W-1:0]                  rsp_rd_q;
  logic        [RSP_COUNT_W-1:0]                  rsp_count_q;
  logic                                           rsp_pop;

  // Entry being placed
  logic                                           entry_valid;
  code_entry_t                                    entry;
  logic                                           entry_bad;
  logic                                           entry_last;
  logic                                           entry_info;
  logic        [  ENC_BANKS-1:0][COL_MAX-1:0][FILL_W-1:0] fill_q;
  logic        [     FILL_W-1:0]                  entry_slot;
  logic        [  ENC_SLOTS-1:0]                  slot_wr_en;
  logic        [SLOT_DATA_W-1:0]                  slot_wdata;

  logic                                           unused_fields;

  // Core read side
  logic        [  ENC_SLOTS-1:0][SLOT_DATA_W-1:0] slot_rdata;
  logic        [  ENC_SLOTS-1:0]                  slot_valid_s1;

  // Start a build
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      req_left_q     <= '0;
      entries_left_q <= '0;
      entry_pos_q    <= '0;
      layer_q        <= '0;
      ecc_q          <= 1'b0;
      fill_q         <= '0;
      bank_q         <= '0;
    end else if (in_tbl_build_valid && !busy_q) begin
      busy_q <= 1'b1;
      req_left_q     <= WORDS_W'(({1'b0, in_tbl_build_code.count} + (ENTRY_CNT_W + 1)'(ENTRIES_PER_WORD - 1)) >>
          WORD_IDX_W);
      entries_left_q <= in_tbl_build_code.count;
      entry_pos_q <= '0;
      layer_q <= '0;
      ecc_q <= 1'b0;
      bank_q <= in_tbl_build_bank;
      fill_q[in_tbl_build_bank] <= '0;
    end else begin
      if (req_take) req_left_q <= req_left_q - 1'b1;
      if (entry_valid) begin
        entries_left_q <= entries_left_q - 1'b1;
        entry_pos_q    <= entry_pos_q + 1'b1;
        if (entry.eol) layer_q <= layer_q + 1'b1;
        if (entry_bad) ecc_q <= 1'b1;
        if (entry_info && !entry_bad) fill_q[bank_q][entry.col] <= entry_slot + 1'b1;
        if (entry_last) busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_tbl_build_valid && !busy_q) begin
      k_b_q      <= COL_W'(in_tbl_build_code.n_b - NB_W'(in_tbl_build_code.m_b));
      req_word_q <= in_tbl_build_code.base[POOL_ENTRY_W-1:WORD_IDX_W];
    end else if (req_take) begin
      req_word_q <= req_word_q + 1'b1;
    end
  end

  // Request pool words while the response queue has room for them
  assign enc_code_req_valid = busy_q && req_left_q != '0 && credit_used_q < RSP_COUNT_W'(RSP_DEPTH);
  assign enc_code_req_word = req_word_q;
  assign req_take = enc_code_req_valid && code_enc_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_used_q <= '0;
    end else begin
      credit_used_q <= credit_used_q + RSP_COUNT_W'(req_take) - RSP_COUNT_W'(rsp_pop);
    end
  end

  // Queue responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_wr_q    <= '0;
      rsp_rd_q    <= '0;
      rsp_count_q <= '0;
    end else begin
      if (code_enc_rsp_valid) rsp_wr_q <= rsp_wr_q + 1'b1;
      if (rsp_pop) rsp_rd_q <= rsp_rd_q + 1'b1;
      rsp_count_q <= rsp_count_q + RSP_COUNT_W'(code_enc_rsp_valid) - RSP_COUNT_W'(rsp_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (code_enc_rsp_valid) rsp_q[rsp_wr_q] <= code_enc_rsp;
  end

  // Place one entry per cycle into the next free slot of its column
  assign entry_valid = busy_q && rsp_count_q != '0;
  assign entry = rsp_q[rsp_rd_q].entry[entry_pos_q];
  assign entry_bad = rsp_q[rsp_rd_q].uncorrectable[entry_pos_q];
  assign entry_last = entries_left_q == ENTRY_CNT_W'(1);
  assign entry_info = entry.col < k_b_q;
  assign entry_slot = fill_q[bank_q][entry.col];
  assign rsp_pop = entry_valid && (entry_pos_q == '1 || entry_last);
  assign slot_wdata = {layer_q, entry.shift};

  for (genvar k = 0; k < ENC_SLOTS; k++) begin : g_slot
    assign slot_wr_en[k] = entry_valid && entry_info && !entry_bad && entry_slot == FILL_W'(k);

    crn_ram_1r1w #(
        .DEPTH(TABLE_DEPTH),
        .WIDTH(SLOT_DATA_W)
    ) u_slot_ram (
        .clk          (clk),
        .ram_rd_en    (core_tbl_rd_en),
        .ram_rd_addr  ({pack_tbl_rd_bank, core_tbl_rd_col}),
        .ram_rdata    (slot_rdata[k]),
        .ram_wr_en    (slot_wr_en[k]),
        .ram_wr_addr  ({bank_q, entry.col}),
        .ram_wdata    (slot_wdata),
        .ram_flip_en  (1'b0),
        .ram_flip_addr('0),
        .ram_flip_mask('0)
    );

    // Slots past the column's degree are empty
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) slot_valid_s1[k] <= 1'b0;
      else if (core_tbl_rd_en)
        slot_valid_s1[k] <= fill_q[pack_tbl_rd_bank][core_tbl_rd_col] > FILL_W'(k);
    end

    assign tbl_core_slots[k].valid = slot_valid_s1[k];
    assign tbl_core_slots[k].row   = slot_rdata[k][SHIFT_W+:LAYER_W];
    assign tbl_core_slots[k].shift = slot_rdata[k][SHIFT_W-1:0];
  end

  assign unused_fields = ^{in_tbl_build_code, entry.reserved};

  // Report the end of the build
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_in_build_done <= 1'b0;
      tbl_in_build_ecc  <= 1'b0;
    end else begin
      tbl_in_build_done <= entry_valid && entry_last;
      tbl_in_build_ecc  <= entry_valid && entry_last && (ecc_q || entry_bad);
    end
  end

endmodule
