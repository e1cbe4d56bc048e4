// Code pool store

module crn_code_store
  import crn_pkg::*;
#(
    parameter int NUM_CORES = 4,
    parameter int LIVE_REGIONS = 2 * NUM_CODES + 1
) (
    input logic clk,
    input logic rst_n,

    // Layer sequencers
    input  logic      [NUM_CORES-1:0]                  seq_code_req_valid,
    input  logic      [NUM_CORES-1:0][POOL_WORD_W-1:0] seq_code_req_word,
    output logic      [NUM_CORES-1:0]                  code_seq_req_ready,
    output logic      [NUM_CORES-1:0]                  code_seq_rsp_valid,
    output code_rsp_t [NUM_CORES-1:0]                  code_seq_rsp,

    // Validator
    input  logic                        chk_code_req_valid,
    input  logic      [POOL_WORD_W-1:0] chk_code_req_word,
    output logic                        code_chk_req_ready,
    output logic                        code_chk_rsp_valid,
    output code_rsp_t                   code_chk_rsp,

    // Encoder table build
    input  logic                        enc_code_req_valid,
    input  logic      [POOL_WORD_W-1:0] enc_code_req_word,
    output logic                        code_enc_req_ready,
    output logic                        code_enc_rsp_valid,
    output code_rsp_t                   code_enc_rsp,

    // Register window
    input  logic                    regs_pool_req_valid,
    input  logic                    regs_pool_req_write,
    input  logic [POOL_ENTRY_W-1:0] regs_pool_req_addr,
    input  logic [ENTRY_DATA_W-1:0] regs_pool_req_wdata,
    output logic                    pool_regs_rsp_valid,
    output logic [ENTRY_DATA_W-1:0] pool_regs_rsp_rdata,
    output logic                    pool_regs_rsp_refused,
    output logic                    pool_regs_rsp_corrected,
    output logic                    pool_regs_rsp_uncorrectable,
    output logic [            15:0] pool_regs_corrected_count,

    // Live regions from the code table
    input logic [LIVE_REGIONS-1:0]                   table_store_live_valid,
    input logic [LIVE_REGIONS-1:0][POOL_ENTRY_W-1:0] table_store_live_base,
    input logic [LIVE_REGIONS-1:0][  POOL_ENTRY_W:0] table_store_live_end,

    // Fault log
    output logic         code_log_valid,
    output fault_event_t code_log_event,
    input  logic                                 log_code_ready,
    output logic         [$clog2(ENTRIES_PER_WORD):0] code_log_lost
);

  localparam int LANES = ENTRIES_PER_WORD;
  localparam int LANE_W = $clog2(LANES);
  localparam int WORD_W = LANES * ENTRY_W;
  localparam int COUNT_W = 16;
  localparam int LOG_DEPTH = 4;
  localparam int LOG_PTR_W = $clog2(LOG_DEPTH);

  typedef enum logic [2:0] {
    CLIENT_SEQ    = 3'd0,
    CLIENT_CHECK  = 3'd1,
    CLIENT_ENC    = 3'd2,
    CLIENT_WINDOW = 3'd3,
    CLIENT_SCRUB  = 3'd4
  } client_e;

  // One port operation as it moves down the pipeline
  typedef struct packed {
    logic                   valid;
    logic                   write;
    client_e                client;
    logic [CORE_W-1:0]      core;
    logic [POOL_WORD_W-1:0] word;
    logic                   stale;
  } port_tag_t;

  // Read as it moves past the RAM
  typedef struct packed {
    logic                   valid;
    client_e                client;
    logic [CORE_W-1:0]      core;
    logic [POOL_WORD_W-1:0] word;
    logic                   stale;
    logic                   written;
  } read_tag_t;

  // Errors of one word waiting for the fault log
  typedef struct packed {
    logic [POOL_WORD_W-1:0] word;
    logic [CORE_W-1:0]      core;
    logic [LANES-1:0]       corrected;
    logic [LANES-1:0]       uncorrectable;
  } log_word_t;

  // Window request stage
  logic                                            window_armed_q;
  logic                                            window_check_q;
  logic                                            window_pend_q;
  logic                                            window_busy_q;
  logic                                            window_write_q;
  logic        [POOL_ENTRY_W-1:0]                  window_addr_q;
  logic        [ENTRY_DATA_W-1:0]                  window_wdata_q;
  logic        [ ENTRY_ECC_W-1:0]                  window_ecc_q;
  logic        [ ENTRY_ECC_W-1:0]                  window_ecc;
  logic                                            window_accept;
  logic                                            window_active;
  logic        [LIVE_REGIONS-1:0]                  window_region_hit;
  logic                                            window_refuse;
  logic                                            window_grant;

  // Arbitration
  logic        [   NUM_CORES-1:0]                  seq_grant;
  logic        [      CORE_W-1:0]                  seq_grant_core;
  logic        [      CORE_W-1:0]                  seq_last_q;
  logic                                            seq_any;
  logic                                            check_grant;
  logic                                            enc_grant;
  logic                                            scrub_grant;
  logic        [ POOL_WORD_W-1:0]                  scrub_word_q;
  logic        [ POOL_WORD_W-1:0]                  scrub_next_word;
  logic                                            scrub_want_q;
  logic                                            scrub_advance;
  logic        [  POOL_WORDS-1:0]                  word_written_q;
  logic                                            window_write_issue;
  logic                                            writeback_issue;
  port_tag_t                                       port_tag;

  // Pipeline stages
  port_tag_t                                       cmd_tag_s1;
  logic        [      WORD_W-1:0]                  cmd_wdata_s1;
  logic        [      WORD_W-1:0]                  writeback_wdata;
  read_tag_t                                       tag_s2;
  read_tag_t                                       tag_s3;
  logic        [      WORD_W-1:0]                  raw_s3;
  read_tag_t                                       tag_s4;
  code_rsp_t                                       rsp_s4;
  logic        [       LANES-1:0]                  corrected_s4;
  logic        [       LANES-1:0][ENTRY_ECC_W-1:0] ecc_s4;
  logic        [      WORD_W-1:0]                  ram_rdata;

  // Decode stage
  code_entry_t [       LANES-1:0]                  decoded_entry;
  logic        [       LANES-1:0]                  decoded_corrected;
  logic        [       LANES-1:0]                  decoded_uncorrectable;

  // Response stage
  logic        [       LANES-1:0]                  target_lane;
  logic        [       LANES-1:0]                  report_corrected;
  logic        [       LANES-1:0]                  report_uncorrectable;
  logic                                            writeback_needed;
  logic        [       LANES-1:0][ENTRY_ECC_W-1:0] reencoded_ecc;
  logic        [        LANE_W:0]                  corrected_lanes;

  // Fault log queue
  log_word_t   [   LOG_DEPTH-1:0]                  log_queue_q;
  logic        [   LOG_PTR_W-1:0]                  log_head_q;
  logic        [   LOG_PTR_W-1:0]                  log_tail_q;
  logic        [     LOG_PTR_W:0]                  log_fill_q;
  logic                                            log_push;
  logic                                            log_pop;
  logic                                            log_take;
  log_word_t                                       log_head;
  logic        [       LANES-1:0]                  log_head_pending;
  logic        [       LANES-1:0]                  log_head_lowest;
  logic        [      LANE_W-1:0]                  log_head_lane;

  // Encode window write data
  crn_secded_enc #(
      .DATA_W(ENTRY_DATA_W)
  ) u_window_enc (
      .secded_data_in  (regs_pool_req_wdata),
      .secded_check_out(window_ecc)
  );

  // Take each held window request once. The request is still high in the cycle
  // of its answer, so a new access is taken only after it has dropped.
  assign window_active = window_check_q || window_pend_q || window_busy_q;
  assign window_accept = regs_pool_req_valid && window_armed_q && !window_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_armed_q <= 1'b0;
    end else if (window_accept || !regs_pool_req_valid) begin
      window_armed_q <= !regs_pool_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (window_accept) begin
      window_write_q <= regs_pool_req_write;
      window_addr_q  <= regs_pool_req_addr;
      window_wdata_q <= regs_pool_req_wdata;
      window_ecc_q   <= window_ecc;
    end
  end

  // Check the window address against the live regions
  for (genvar region = 0; region < LIVE_REGIONS; region++) begin : g_region
    assign window_region_hit[region] = table_store_live_valid[region] &&
        (window_addr_q >= table_store_live_base[region]) &&
        ({1'b0, window_addr_q} < table_store_live_end[region]);
  end

  assign window_refuse = (32'(window_addr_q) >= POOL_ENTRIES) ||
      (window_write_q && (window_region_hit != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_check_q <= 1'b0;
      window_pend_q  <= 1'b0;
      window_busy_q  <= 1'b0;
    end else begin
      window_check_q <= window_accept;
      if (window_check_q) window_pend_q <= !window_refuse;
      else if (window_grant) window_pend_q <= 1'b0;
      if (window_grant) window_busy_q <= 1'b1;
      else if (tag_s4.valid && tag_s4.client == CLIENT_WINDOW) window_busy_q <= 1'b0;
    end
  end

  // Rotate among sequencers
  always_comb begin
    seq_grant = '0;
    seq_grant_core = seq_last_q;
    for (int offset = NUM_CORES; offset >= 1; offset--) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (seq_last_q == CORE_W'((core - offset + NUM_CORES) % NUM_CORES) &&
            seq_code_req_valid[core]) begin
          seq_grant = '0;
          seq_grant[core] = 1'b1;
          seq_grant_core = CORE_W'(core);
        end
      end
    end
    if (writeback_issue) seq_grant = '0;
  end

  assign seq_any = (seq_grant != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_last_q <= '0;
    end else if (seq_any) begin
      seq_last_q <= seq_grant_core;
    end
  end

  // Grant the port by priority
  assign writeback_issue = tag_s4.valid && writeback_needed;
  assign check_grant = !writeback_issue && !seq_any && chk_code_req_valid;
  assign enc_grant = !writeback_issue && !seq_any && !chk_code_req_valid && enc_code_req_valid;
  assign window_grant = !writeback_issue && !seq_any && !chk_code_req_valid &&
      !enc_code_req_valid && window_pend_q;
  assign scrub_grant = !writeback_issue && !seq_any && !chk_code_req_valid &&
      !enc_code_req_valid && !window_pend_q && scrub_want_q;

  assign code_seq_req_ready = seq_grant;
  assign code_chk_req_ready = check_grant;
  assign code_enc_req_ready = enc_grant;

  always_comb begin
    port_tag = '0;
    port_tag.valid = 1'b1;
    if (writeback_issue) begin
      port_tag.write  = 1'b1;
      port_tag.client = tag_s4.client;
      port_tag.core   = tag_s4.core;
      port_tag.word   = tag_s4.word;
    end else if (seq_any) begin
      port_tag.client = CLIENT_SEQ;
      port_tag.core   = seq_grant_core;
      port_tag.word   = seq_code_req_word[seq_grant_core];
    end else if (chk_code_req_valid) begin
      port_tag.client = CLIENT_CHECK;
      port_tag.word   = chk_code_req_word;
    end else if (enc_code_req_valid) begin
      port_tag.client = CLIENT_ENC;
      port_tag.word   = enc_code_req_word;
    end else if (window_pend_q) begin
      port_tag.client = CLIENT_WINDOW;
      port_tag.word   = POOL_WORD_W'(window_addr_q >> LANE_W);
    end else if (scrub_want_q) begin
      port_tag.client = CLIENT_SCRUB;
      port_tag.word   = scrub_word_q;
    end else begin
      port_tag.valid = 1'b0;
    end
  end

  // Walk the pool in spare cycles, skipping words that hold power-up contents
  assign scrub_advance   = scrub_grant || !scrub_want_q;
  assign scrub_next_word = (32'(scrub_word_q) == POOL_WORDS - 1) ? '0 : scrub_word_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_word_q <= '0;
      scrub_want_q <= 1'b0;
    end else if (scrub_advance) begin
      scrub_word_q <= scrub_next_word;
      scrub_want_q <= word_written_q[scrub_next_word];
    end
  end

  // Track words written since reset
  assign window_write_issue = writeback_issue && tag_s4.client == CLIENT_WINDOW && window_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_written_q <= '0;
    end else if (window_write_issue) begin
      word_written_q[tag_s4.word] <= 1'b1;
    end
  end

  // Register the port command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_tag_s1 <= '0;
    end else begin
      cmd_tag_s1 <= port_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (writeback_issue) cmd_wdata_s1 <= writeback_wdata;
  end

  // Pool RAM
  crn_ram_1p #(
      .DEPTH(POOL_WORDS),
      .WIDTH(WORD_W)
  ) u_pool_ram (
      .clk          (clk),
      .ram_en       (cmd_tag_s1.valid),
      .ram_we       (cmd_tag_s1.write),
      .ram_addr     (cmd_tag_s1.word),
      .ram_wdata    (cmd_wdata_s1),
      .ram_rdata    (ram_rdata),
      .ram_flip_en  (1'b0),
      .ram_flip_addr('0),
      .ram_flip_mask('0)
  );

  // Carry reads down the pipeline. A read that a write of its word overtook
  // neither writes back nor logs, because that write already stored the
  // corrected word and a late write-back would undo a window write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s2 <= '0;
      tag_s3 <= '0;
      tag_s4 <= '0;
    end else begin
      tag_s2.valid <= cmd_tag_s1.valid && !cmd_tag_s1.write;
      tag_s2.client <= cmd_tag_s1.client;
      tag_s2.core <= cmd_tag_s1.core;
      tag_s2.word <= cmd_tag_s1.word;
      tag_s2.written <= word_written_q[cmd_tag_s1.word];
      tag_s2.stale <= cmd_tag_s1.stale || (writeback_issue && cmd_tag_s1.word == tag_s4.word);
      tag_s3 <= tag_s2;
      tag_s3.stale <= tag_s2.stale || (writeback_issue && tag_s2.word == tag_s4.word);
      tag_s4 <= tag_s3;
      tag_s4.stale <= tag_s3.stale || (writeback_issue && tag_s3.word == tag_s4.word);
    end
  end

  // Capture read data
  always_ff @(posedge clk) begin
    if (tag_s2.valid) raw_s3 <= ram_rdata;
  end

  // Decode all entries of the word
  for (genvar lane = 0; lane < LANES; lane++) begin : g_decode
    crn_secded_dec #(
        .DATA_W(ENTRY_DATA_W)
    ) u_dec (
        .secded_data_in      (raw_s3[lane*ENTRY_W+:ENTRY_DATA_W]),
        .secded_check_in     (raw_s3[lane*ENTRY_W+ENTRY_DATA_W+:ENTRY_ECC_W]),
        .secded_data_out     (decoded_entry[lane]),
        .secded_corrected    (decoded_corrected[lane]),
        .secded_uncorrectable(decoded_uncorrectable[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (tag_s3.valid) begin
      rsp_s4.entry <= decoded_entry;
      rsp_s4.uncorrectable <= decoded_uncorrectable;
      corrected_s4 <= decoded_corrected;
      for (int lane = 0; lane < LANES; lane++) begin
        ecc_s4[lane] <= raw_s3[lane*ENTRY_W+ENTRY_DATA_W+:ENTRY_ECC_W];
      end
    end
  end

  // Answer the clients
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_seq_rsp
    assign code_seq_rsp_valid[core] = tag_s4.valid && tag_s4.client == CLIENT_SEQ &&
        tag_s4.core == CORE_W'(core);
    assign code_seq_rsp[core] = rsp_s4;
  end

  assign code_chk_rsp_valid = tag_s4.valid && tag_s4.client == CLIENT_CHECK;
  assign code_chk_rsp = rsp_s4;
  assign code_enc_rsp_valid = tag_s4.valid && tag_s4.client == CLIENT_ENC;
  assign code_enc_rsp = rsp_s4;

  // Find what to write back and report
  always_comb begin
    target_lane = '0;
    if (tag_s4.client == CLIENT_WINDOW && window_write_q) begin
      target_lane[window_addr_q[LANE_W-1:0]] = 1'b1;
    end
  end

  assign report_corrected = (tag_s4.stale || !tag_s4.written) ? '0 : (corrected_s4 & ~target_lane);
  assign report_uncorrectable = (tag_s4.stale || !tag_s4.written ||
      tag_s4.client == CLIENT_SCRUB) ? '0 : (rsp_s4.uncorrectable & ~target_lane);
  assign writeback_needed = (target_lane != '0) || (report_corrected != '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_reencode
    crn_secded_enc #(
        .DATA_W(ENTRY_DATA_W)
    ) u_enc (
        .secded_data_in  (rsp_s4.entry[lane]),
        .secded_check_out(reencoded_ecc[lane])
    );
  end

  // Rebuild the word, keeping uncorrectable entries as they were. The first
  // write of a word clears its other entries, which still hold power-up data.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (target_lane[lane]) begin
        writeback_wdata[lane*ENTRY_W+:ENTRY_W] = {window_ecc_q, window_wdata_q};
      end else if (!tag_s4.written) begin
        writeback_wdata[lane*ENTRY_W+:ENTRY_W] = '0;
      end else if (rsp_s4.uncorrectable[lane]) begin
        writeback_wdata[lane*ENTRY_W+:ENTRY_W] = {ecc_s4[lane], rsp_s4.entry[lane]};
      end else begin
        writeback_wdata[lane*ENTRY_W+:ENTRY_W] = {reencoded_ecc[lane], rsp_s4.entry[lane]};
      end
    end
  end

  // Answer the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_regs_rsp_valid <= 1'b0;
      pool_regs_rsp_refused <= 1'b0;
      pool_regs_rsp_corrected <= 1'b0;
      pool_regs_rsp_uncorrectable <= 1'b0;
      pool_regs_rsp_rdata <= '0;
    end else begin
      pool_regs_rsp_valid <= (window_check_q && window_refuse) ||
          (tag_s4.valid && tag_s4.client == CLIENT_WINDOW);
      if (window_check_q) begin
        pool_regs_rsp_refused <= window_refuse;
        pool_regs_rsp_corrected <= 1'b0;
        pool_regs_rsp_uncorrectable <= 1'b0;
        pool_regs_rsp_rdata <= '0;
      end else if (tag_s4.valid && tag_s4.client == CLIENT_WINDOW) begin
        pool_regs_rsp_refused <= 1'b0;
        pool_regs_rsp_corrected <= !window_write_q && corrected_s4[window_addr_q[LANE_W-1:0]];
        pool_regs_rsp_uncorrectable <= !window_write_q &&
            rsp_s4.uncorrectable[window_addr_q[LANE_W-1:0]];
        pool_regs_rsp_rdata <= window_write_q ? '0 : rsp_s4.entry[window_addr_q[LANE_W-1:0]];
      end
    end
  end

  // Count corrected entries, saturating
  always_comb begin
    corrected_lanes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      corrected_lanes = corrected_lanes + (LANE_W + 1)'(report_corrected[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_regs_corrected_count <= '0;
    end else if (tag_s4.valid && corrected_lanes != '0) begin
      if (({1'b0, pool_regs_corrected_count} + (COUNT_W + 1)'(corrected_lanes)) >> COUNT_W != 0)
        pool_regs_corrected_count <= '1;
      else pool_regs_corrected_count <= pool_regs_corrected_count + COUNT_W'(corrected_lanes);
    end
  end

  // Queue words with errors for the fault log, and count every entry of a word
  // that finds the queue full as a lost event
  assign log_push = tag_s4.valid && (report_corrected != '0 || report_uncorrectable != '0) &&
      (32'(log_fill_q) < LOG_DEPTH);

  always_comb begin
    code_log_lost = '0;
    if (tag_s4.valid && 32'(log_fill_q) >= LOG_DEPTH) begin
      for (int lane = 0; lane < LANES; lane++) begin
        code_log_lost = code_log_lost +
            (LANE_W + 1)'(report_corrected[lane] || report_uncorrectable[lane]);
      end
    end
  end

  assign log_head = log_queue_q[log_head_q];
  assign log_head_pending = log_head.corrected | log_head.uncorrectable;
  assign log_head_lowest = log_head_pending & (~log_head_pending + 1'b1);
  assign log_take = (log_fill_q != '0) && (!code_log_valid || log_code_ready);
  assign log_pop = log_take && (log_head_pending == log_head_lowest);

  always_comb begin
    log_head_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (log_head_lowest[lane]) log_head_lane = LANE_W'(lane);
    end
  end

  always_ff @(posedge clk) begin
    if (log_push) begin
      log_queue_q[log_tail_q].word <= tag_s4.word;
      log_queue_q[log_tail_q].core <= tag_s4.core;
      log_queue_q[log_tail_q].corrected <= report_corrected & ~report_uncorrectable;
      log_queue_q[log_tail_q].uncorrectable <= report_uncorrectable;
    end
    if (log_take && !log_pop) begin
      log_queue_q[log_head_q].corrected <= log_head.corrected & ~log_head_lowest;
      log_queue_q[log_head_q].uncorrectable <= log_head.uncorrectable & ~log_head_lowest;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_head_q <= '0;
      log_tail_q <= '0;
      log_fill_q <= '0;
    end else begin
      if (log_push) log_tail_q <= log_tail_q + 1'b1;
      if (log_pop) log_head_q <= log_head_q + 1'b1;
      log_fill_q <= log_fill_q + (LOG_PTR_W + 1)'(log_push) - (LOG_PTR_W + 1)'(log_pop);
    end
  end

  // Present one event at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_log_valid <= 1'b0;
      code_log_event <= '0;
    end else if (!code_log_valid || log_code_ready) begin
      code_log_valid <= log_take;
      if (log_take) begin
        code_log_event <= '0;
        code_log_event.kind <= (log_head.uncorrectable & log_head_lowest) != '0 ?
            FK_CODE_UNCORR : FK_CODE_CORRECTED;
        code_log_event.source <= MEM_CODE;
        code_log_event.core <= log_head.core;
        code_log_event.addr <= 16'({log_head.word, log_head_lane});
      end
    end
  end

endmodule
