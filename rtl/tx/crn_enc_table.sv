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
    output logic                          tbl_in_build_done,
    output logic                          tbl_in_build_ecc,

    // Code pool
    output logic                        enc_code_req_valid,
    output logic      [POOL_WORD_W-1:0] enc_code_req_word,
    input  logic                        code_enc_req_ready,
    input  logic                        code_enc_rsp_valid,
    input  code_rsp_t                   code_enc_rsp,

    // Core reads
    input  logic                       core_tbl_rd_en,
    input  logic      [     COL_W-1:0] core_tbl_rd_col,
    input  logic      [ENC_BANK_W-1:0] pack_tbl_rd_bank,
    output enc_slot_t [ ENC_SLOTS-1:0] tbl_core_slots
);

  localparam int RSP_DEPTH = 4;
  localparam int RSP_PTR_W = $clog2(RSP_DEPTH);
  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int FILL_W = $clog2(ENC_SLOTS + 1);
  localparam int SLOT_W = $clog2(ENC_SLOTS);
  localparam int SLOT_DATA_W = LAYER_W + SHIFT_W;
  localparam int WORD_IDX_W = $clog2(ENTRIES_PER_WORD);
  localparam int WORDS_W = ENTRY_CNT_W - WORD_IDX_W + 1;
  localparam int RAM_W = ENC_BANKS * SLOT_DATA_W;

  // Build state
  logic                                                          busy_q;
  logic                                                          build_start;
  logic      [       ENC_BANKS-1:0]                              build_bank;
  logic      [       ENC_BANKS-1:0]                              build_bank_q;
  logic      [           COL_W-1:0]                              k_b_q;
  logic      [     POOL_WORD_W-1:0]                              req_word_q;
  logic      [         WORDS_W-1:0]                              req_left_q;
  logic      [     ENTRY_CNT_W-1:0]                              entries_left_q;
  logic      [         LAYER_W-1:0]                              layer_q;
  logic                                                          ecc_q;
  logic      [     RSP_COUNT_W-1:0]                              credit_used_q;
  logic                                                          req_take;

  // Response queue
  code_rsp_t [       RSP_DEPTH-1:0]                              rsp_q;
  logic      [       RSP_PTR_W-1:0]                              rsp_wr_q;
  logic      [       RSP_PTR_W-1:0]                              rsp_rd_q;
  logic      [     RSP_COUNT_W-1:0]                              rsp_count_q;
  logic                                                          rsp_pop;
  code_rsp_t                                                     head_q;
  code_rsp_t                                                     head_stay;
  code_rsp_t                                                     head_step;

  // Entries of the head word, resolved in the first stage
  code_rsp_t                                                     word;
  logic                                                          word_valid;
  logic                                                          word_last;
  logic      [ENTRIES_PER_WORD-1:0]                              entry_real;
  logic      [ENTRIES_PER_WORD-1:0]                              entry_place;
  logic      [ENTRIES_PER_WORD-1:0][ENTRIES_PER_WORD-1:0]       entry_ahead;
  logic      [ENTRIES_PER_WORD-1:0][     SLOT_W-1:0]             entry_ram;
  logic      [ENTRIES_PER_WORD-1:0][    LAYER_W-1:0]             entry_layer;
  logic                                                          word_bad;
  logic      [         LAYER_W-1:0]                              word_layers;

  // Resolved word in the second stage, whose entries wait for their RAMs
  logic                                                          place_valid_q;
  logic                                                          place_last_q;
  logic      [ENTRIES_PER_WORD-1:0]                              place_q;
  logic      [ENTRIES_PER_WORD-1:0][     SLOT_W-1:0]             place_ram_q;
  logic      [ENTRIES_PER_WORD-1:0][      COL_W-1:0]             place_col_q;
  logic      [ENTRIES_PER_WORD-1:0][SLOT_DATA_W-1:0]             place_data_q;
  logic                                                          place_pop;
  logic                                                          place_done;
  logic      [ENTRIES_PER_WORD-1:0]                              entry_grant;
  logic      [ENTRIES_PER_WORD-1:0]                              placed_q;
  logic      [ENTRIES_PER_WORD-1:0]                              placed_next;

  // Fill counts: one set under construction, one per bank for the core
  logic      [         COL_MAX-1:0][     FILL_W-1:0]             build_fill_q;
  logic      [         COL_MAX-1:0][     FILL_W-1:0]             build_fill_next;
  logic      [         COL_MAX-1:0][ENTRIES_PER_WORD-1:0]       column_hits;
  logic      [       ENC_BANKS-1:0][    COL_MAX-1:0][FILL_W-1:0] fill_q;
  logic      [       ENC_BANKS-1:0]                              fill_copy_q;

  // Slot RAM writes
  logic      [       ENC_SLOTS-1:0]                              ram_wr_en;
  logic      [       ENC_SLOTS-1:0][      COL_W-1:0]             ram_wr_col;
  logic      [       ENC_SLOTS-1:0][SLOT_DATA_W-1:0]             ram_wdata;

  // Core read side
  logic      [       ENC_SLOTS-1:0][      RAM_W-1:0]             ram_rdata;
  logic      [       ENC_SLOTS-1:0][SLOT_DATA_W-1:0]             ram_field;
  logic      [          SLOT_W-1:0]                              rd_turn_s1;
  logic      [      ENC_BANK_W-1:0]                              rd_bank_s1;
  logic      [       ENC_SLOTS-1:0]                              slot_valid_s1;

  logic                                                          unused_fields;

  // Count the set bits of a word's entry flags as a tree of adds
  function automatic logic [FILL_W-1:0] count_hits(input logic [ENTRIES_PER_WORD-1:0] hits);
    logic [FILL_W-1:0] sum[ENTRIES_PER_WORD];
    for (int i = 0; i < ENTRIES_PER_WORD; i++) sum[i] = FILL_W'(hits[i]);
    for (int span = 1; span < ENTRIES_PER_WORD; span = 2 * span) begin
      for (int i = 0; i + span < ENTRIES_PER_WORD; i = i + 2 * span) sum[i] = sum[i] + sum[i+span];
    end
    return sum[0];
  endfunction

  // Start a build
  assign build_start = in_tbl_build_valid && !busy_q;
  assign build_bank  = ENC_BANKS'(1) << in_tbl_build_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      req_left_q     <= '0;
      entries_left_q <= '0;
      layer_q        <= '0;
      ecc_q          <= 1'b0;
    end else if (build_start) begin
      busy_q <= 1'b1;
      req_left_q <= WORDS_W'(({1'b0, in_tbl_build_code.count} +
                              (ENTRY_CNT_W + 1)'(ENTRIES_PER_WORD - 1)) >> WORD_IDX_W);
      entries_left_q <= in_tbl_build_code.count;
      layer_q <= '0;
      ecc_q <= 1'b0;
    end else begin
      if (req_take) req_left_q <= req_left_q - 1'b1;
      if (rsp_pop) begin
        entries_left_q <= word_last ? '0 : entries_left_q - ENTRY_CNT_W'(ENTRIES_PER_WORD);
        layer_q        <= layer_q + word_layers;
        if (word_bad) ecc_q <= 1'b1;
      end
      if (place_done) busy_q <= 1'b0;
    end
  end

  // Hold the bank one-hot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) build_bank_q <= '0;
    else if (build_start) build_bank_q <= build_bank;
  end

  // Hold the data column count, which every entry's placement compares against
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) k_b_q <= '0;
    else if (build_start) k_b_q <= COL_W'(in_tbl_build_code.n_b - NB_W'(in_tbl_build_code.m_b));
  end

  always_ff @(posedge clk) begin
    if (build_start) req_word_q <= in_tbl_build_code.base[POOL_ENTRY_W-1:WORD_IDX_W];
    else if (req_take) req_word_q <= req_word_q + 1'b1;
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

  // Hold the head word in a register, zero while the queue is empty. An
  // empty queue's slot may never have been written, and the synthesized fill
  // count update does not mask an unknown word behind the build start the
  // way the RTL does.
  always_comb begin
    head_stay = head_q;
    if (rsp_count_q == '0) head_stay = code_enc_rsp_valid ? code_enc_rsp : '0;
    head_step = '0;
    if (rsp_count_q > RSP_COUNT_W'(1)) head_step = rsp_q[rsp_rd_q+1'b1];
    else if (code_enc_rsp_valid) head_step = code_enc_rsp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_q <= '0;
    else head_q <= rsp_pop ? head_step : head_stay;
  end

  // First stage: work out slot, layer and target RAM of every entry of the
  // head word. Slot f of column j lives in RAM (f + j) mod 8, so that the
  // first circulants of neighbouring columns land in different RAMs. The
  // fill counts move on as the word leaves this stage, so the next word is
  // resolved while this one waits for its RAMs in the second stage.
  assign word_valid = busy_q && rsp_count_q != '0;
  assign word = head_q;
  assign word_last = entries_left_q <= ENTRY_CNT_W'(ENTRIES_PER_WORD);

  always_comb begin
    logic [LAYER_W-1:0] layer;
    layer       = layer_q;
    word_bad    = 1'b0;
    entry_real  = '0;
    entry_place = '0;
    for (int j = 0; j < ENTRIES_PER_WORD; j++) begin
      entry_real[j]  = word_last ? ENTRY_CNT_W'(j) < entries_left_q : 1'b1;
      entry_place[j] = entry_real[j] && !word.uncorrectable[j] && word.entry[j].col < k_b_q;
      if (entry_real[j] && word.uncorrectable[j]) word_bad = 1'b1;
      entry_layer[j] = layer;
      if (entry_real[j] && word.entry[j].eol) layer = layer + 1'b1;
      entry_ahead[j] = '0;
      for (int i = 0; i < j; i++) begin
        entry_ahead[j][i] = entry_place[i] && word.entry[i].col == word.entry[j].col;
      end
      entry_ram[j] = SLOT_W'(build_fill_q[word.entry[j].col]) + SLOT_W'(count_hits(entry_ahead[j])) +
          SLOT_W'(word.entry[j].col);
    end
    word_layers = layer - layer_q;
  end

  // The head word moves on when the second stage is empty or empties now
  assign rsp_pop = word_valid && (!place_valid_q || place_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q <= 1'b0;
      place_last_q  <= 1'b0;
    end else if (rsp_pop) begin
      place_valid_q <= 1'b1;
      place_last_q  <= word_last;
    end else if (place_pop) begin
      place_valid_q <= 1'b0;
      place_last_q  <= 1'b0;
    end
  end

  // Reset what the RAM grant compares, so that it is known before the first word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q     <= '0;
      place_ram_q <= '0;
    end else if (rsp_pop) begin
      place_q     <= entry_place;
      place_ram_q <= entry_ram;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_pop) begin
      for (int j = 0; j < ENTRIES_PER_WORD; j++) begin
        place_col_q[j]  <= word.entry[j].col;
        place_data_q[j] <= {entry_layer[j], word.entry[j].shift};
      end
    end
  end

  // Second stage: place every waiting entry whose RAM no earlier waiting entry claims
  always_comb begin
    for (int j = 0; j < ENTRIES_PER_WORD; j++) begin
      entry_grant[j] = place_valid_q && place_q[j] && !placed_q[j];
      for (int i = 0; i < j; i++) begin
        if (place_q[i] && !placed_q[i] && place_ram_q[i] == place_ram_q[j]) entry_grant[j] = 1'b0;
      end
    end
    placed_next = placed_q | entry_grant;
  end

  assign place_pop  = place_valid_q && (placed_next & place_q) == place_q;
  assign place_done = place_pop && place_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) placed_q <= '0;
    else if (place_pop) placed_q <= '0;
    else if (place_valid_q) placed_q <= placed_next;
  end

  always_comb begin
    ram_wr_en  = '0;
    ram_wr_col = '0;
    ram_wdata  = '0;
    for (int j = 0; j < ENTRIES_PER_WORD; j++) begin
      if (entry_grant[j]) begin
        ram_wr_en[place_ram_q[j]]  = 1'b1;
        ram_wr_col[place_ram_q[j]] = place_col_q[j];
        ram_wdata[place_ram_q[j]]  = place_data_q[j];
      end
    end
  end

  // Count the circulants of each column as its word leaves the first stage.
  // Every column adds its own hits, so that no count waits on another
  // entry's read of the counts.
  always_comb begin
    for (int c = 0; c < COL_MAX; c++) begin
      for (int j = 0; j < ENTRIES_PER_WORD; j++) begin
        column_hits[c][j] = entry_place[j] && word.entry[j].col == COL_W'(c);
      end
      build_fill_next[c] = build_fill_q[c] + count_hits(column_hits[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_fill_q <= '0;
    end else if (build_start) begin
      build_fill_q <= '0;
    end else if (rsp_pop) begin
      build_fill_q <= build_fill_next;
    end
  end

  // Copy the fill counts into the bank once the last word leaves the first
  // stage, from a registered enable per bank. The copy lands no later than
  // the end of the build, because the last word spends at least one cycle in
  // the second stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_copy_q <= '0;
    else fill_copy_q <= (rsp_pop && word_last) ? build_bank_q : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else begin
      for (int b = 0; b < ENC_BANKS; b++) begin
        for (int c = 0; c < COL_MAX; c++) begin
          if (fill_copy_q[b]) fill_q[b][c] <= build_fill_q[c];
        end
      end
    end
  end

  // Slot RAMs, one word per column with a field per bank. A build writes
  // only its own bank's field, through the write mask.
  for (genvar k = 0; k < ENC_SLOTS; k++) begin : g_slot
    logic [RAM_W-1:0] bank_mask;

    // Mask the bank's field only while this RAM is written, so that every
    // RAM's mask has its own driver
    for (genvar b = 0; b < ENC_BANKS; b++) begin : g_mask
      assign bank_mask[b*SLOT_DATA_W+:SLOT_DATA_W] = {SLOT_DATA_W{ram_wr_en[k] && build_bank_q[b]}};
    end

    crn_ram_1r1w #(
        .DEPTH(COL_MAX),
        .WIDTH(RAM_W)
    ) u_slot_ram (
        .clk          (clk),
        .ram_rd_en    (core_tbl_rd_en),
        .ram_rd_addr  (core_tbl_rd_col),
        .ram_rdata    (ram_rdata[k]),
        .ram_wr_en    (ram_wr_en[k]),
        .ram_wr_addr  (ram_wr_col[k]),
        .ram_wdata    ({ENC_BANKS{ram_wdata[k]}}),
        .ram_wr_mask  (bank_mask),
        .ram_flip_en  (1'b0),
        .ram_flip_addr('0),
        .ram_flip_mask('0)
    );
  end

  // Slots past the column's degree are empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_turn_s1    <= '0;
      rd_bank_s1    <= '0;
      slot_valid_s1 <= '0;
    end else if (core_tbl_rd_en) begin
      rd_turn_s1 <= SLOT_W'(core_tbl_rd_col);
      rd_bank_s1 <= pack_tbl_rd_bank;
      for (int k = 0; k < ENC_SLOTS; k++) begin
        slot_valid_s1[k] <= fill_q[pack_tbl_rd_bank][core_tbl_rd_col] > FILL_W'(k);
      end
    end
  end

  // Pick the bank's field of every RAM ahead of the turn, which then moves
  // fields instead of whole words
  for (genvar k = 0; k < ENC_SLOTS; k++) begin : g_field
    assign ram_field[k] = ram_rdata[k][SLOT_DATA_W*rd_bank_s1+:SLOT_DATA_W];
  end

  // Turn RAM order back into slot order
  for (genvar k = 0; k < ENC_SLOTS; k++) begin : g_unturn
    logic [SLOT_DATA_W-1:0] slot_data;

    assign slot_data = ram_field[SLOT_W'(k)+rd_turn_s1];
    assign tbl_core_slots[k].valid = slot_valid_s1[k];

    // Zero empty slots, whose RAM words may never have been written
    assign tbl_core_slots[k].row = slot_data[SHIFT_W+:LAYER_W] & {LAYER_W{slot_valid_s1[k]}};
    assign tbl_core_slots[k].shift = slot_data[SHIFT_W-1:0] & {SHIFT_W{slot_valid_s1[k]}};
  end

  assign unused_fields = ^{in_tbl_build_code, word};

  // Report the end of the build
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_in_build_done <= 1'b0;
      tbl_in_build_ecc  <= 1'b0;
    end else begin
      tbl_in_build_done <= place_done;
      tbl_in_build_ecc  <= place_done && ecc_q;
    end
  end

endmodule
