// Transmit job intake

module crn_enc_in
  import crn_pkg::*;
  import crn_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rings
    input  logic       [NUM_RINGS-1:0] ring_desc_valid,
    input  job_t       [NUM_RINGS-1:0] ring_desc_job,
    output logic       [NUM_RINGS-1:0] enc_ring_pop,
    input  ring_type_e [NUM_RINGS-1:0] ring_type,
    input  logic       [NUM_RINGS-1:0] ring_accepting,

    // Reorder buffer allocation
    input  logic [NUM_RINGS-1:0]                 rob_free,
    input  logic [NUM_RINGS-1:0][ROB_SLOT_W-1:0] rob_tail_slot,
    output logic [NUM_RINGS-1:0]                 enc_rob_alloc,

    // Code table
    output logic         [CODE_ID_W-1:0] enc_code_lookup_id,
    input  logic                         code_enc_valid,
    input  code_params_t                 code_enc_params,
    output logic                         enc_code_job_start,
    output logic         [CODE_ID_W-1:0] enc_code_job_id,
    output logic         [    GEN_W-1:0] enc_code_job_gen,

    // Commits and invalidations
    input logic                 regs_code_commit,
    input logic                 regs_code_invalidate,
    input logic [CODE_ID_W-1:0] regs_code_sel,

    // Column table build
    output logic                          in_tbl_build_valid,
    output logic         [ENC_BANK_W-1:0] in_tbl_build_bank,
    output code_params_t                  in_tbl_build_code,
    input  logic                          tbl_in_build_done,
    input  logic                          tbl_in_build_ecc,

    // Payload read requests
    output logic     in_dma_rd_req_valid,
    input  logic     dma_in_rd_req_ready,
    output dma_req_t in_dma_rd_req,

    // Jobs to the packer, and banks it has finished with
    output logic                       in_pack_job_valid,
    input  logic                       pack_in_job_ready,
    output enc_pack_t                  in_pack_job,
    input  logic                       pack_in_release_valid,
    input  logic      [ENC_BANK_W-1:0] pack_in_release_bank,

    // Jobs to the egress
    output logic     in_out_job_valid,
    input  logic     out_in_job_ready,
    output enc_job_t in_out_job
);

  localparam int CRC_W = 32;
  localparam int USERS_W = 3;

  typedef enum logic [3:0] {
    IN_IDLE    = 4'd0,
    IN_LOOKUP  = 4'd1,
    IN_CHECK   = 4'd2,
    IN_BANK    = 4'd3,
    IN_BUILD   = 4'd4,
    IN_SIZE    = 4'd5,
    IN_LENGTHS = 4'd6,
    IN_REQUEST = 4'd7,
    IN_PUSH    = 4'd8
  } in_state_e;

  // Intake state
  in_state_e                                     state_q;
  job_t                                          job_q;
  code_params_t                                  code_q;
  logic         [ NUM_RINGS-1:0]                 ring_request;
  logic         [ NUM_RINGS-1:0]                 ring_pick;
  logic         [ NUM_RINGS-1:0]                 ring_rotate_q;
  logic         [    RING_W-1:0]                 ring_index;
  logic                                          take;
  logic         [ROB_SLOT_W-1:0]                 slot_q;
  logic                                          desc_bad;
  enc_job_t                                      out_job_q;
  logic                                          push_done;

  // Table banks
  logic         [ ENC_BANKS-1:0]                 bank_valid_q;
  logic         [ ENC_BANKS-1:0][ CODE_ID_W-1:0] bank_id_q;
  logic         [ ENC_BANKS-1:0][     GEN_W-1:0] bank_gen_q;
  logic         [ ENC_BANKS-1:0][   USERS_W-1:0] bank_users_q;
  logic         [ ENC_BANKS-1:0]                 bank_hit;
  logic         [ ENC_BANKS-1:0]                 bank_free;
  logic         [ ENC_BANKS-1:0][ENC_BANK_W-1:0] bank_age_q;
  logic         [ ENC_BANKS-1:0]                 bank_oldest;
  logic                                          bank_touch;
  logic         [ENC_BANK_W-1:0]                 touch_bank;
  logic         [ENC_BANK_W-1:0]                 hit_bank;
  logic         [ENC_BANK_W-1:0]                 victim_bank;
  logic         [ENC_BANK_W-1:0]                 job_bank_q;
  logic                                          bank_claim;
  logic                                          build_start;
  logic                                          code_drop;
  logic         [ ENC_BANKS-1:0]                 bank_drop;
  logic                                          build_drop_q;
  logic                                          build_drop;
  logic                                          build_keep;

  // Job lengths
  logic         [     LEN_W-1:0]                 info_len_q;
  logic         [     LEN_W-1:0]                 code_len_q;
  logic         [     LEN_W-1:0]                 payload_len_q;
  logic         [   BEATS_W-1:0]                 mem_beats;
  logic         [     LEN_W-1:0]                 info_limit_q;
  logic         [     LEN_W-1:0]                 parity_limit_q;
  logic                                          parity_sent_q;

  // Only the control word, tag, index and payload address are judged
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tx_desc_bad(input job_t tx_job);
    return tx_job.desc.ctrl.reserved != '0 || tx_job.desc.addr_in[4:0] != '0 ||
        tx_job.desc.addr_in[63:48] != '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick a TX ring in rotation
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_request
    assign ring_request[r] = ring_type[r] == RING_TX && ring_desc_valid[r] &&
        ring_accepting[r] && rob_free[r];
  end

  always_comb begin
    logic [NUM_RINGS-1:0] masked;
    masked = ring_request & ring_rotate_q;
    if (masked != '0) ring_pick = masked & (~masked + 1'b1);
    else ring_pick = ring_request & (~ring_request + 1'b1);
    ring_index = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_pick[r]) ring_index = ring_index | RING_W'(r);
    end
  end

  // Consume a descriptor once the previous job has been handed on
  assign take = state_q == IN_IDLE && ring_request != '0;
  assign enc_ring_pop = take ? ring_pick : '0;
  assign enc_rob_alloc = enc_ring_pop;

  assign desc_bad = tx_desc_bad(job_q);
  assign enc_code_lookup_id = job_q.desc.ctrl.code_id;

  // Find the bank that holds the code, or one that no queued job reads
  for (genvar b = 0; b < ENC_BANKS; b++) begin : g_bank
    assign bank_hit[b] = bank_valid_q[b] && bank_id_q[b] == code_enc_params.code_id &&
        bank_gen_q[b] == code_enc_params.generation;
    assign bank_free[b] = bank_users_q[b] == '0;
  end

  // Drop every table of a code that is committed or invalidated. The 8-bit
  // generation wraps, so a kept table could otherwise match a later commit.
  assign code_drop = regs_code_commit || regs_code_invalidate;

  for (genvar b = 0; b < ENC_BANKS; b++) begin : g_drop
    assign bank_drop[b] = code_drop && bank_id_q[b] == regs_code_sel;
  end

  // A table built across a drop of its code serves its own job only
  assign build_drop = build_drop_q || (code_drop && regs_code_sel == enc_code_lookup_id);
  assign build_keep = !tbl_in_build_ecc && !build_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) build_drop_q <= 1'b0;
    else if (state_q == IN_IDLE) build_drop_q <= 1'b0;
    else build_drop_q <= build_drop;
  end

  // Index of the hit, and the least recently used bank without users
  always_comb begin
    hit_bank    = '0;
    victim_bank = '0;
    for (int b = 0; b < ENC_BANKS; b++) begin
      if (bank_hit[b]) hit_bank = hit_bank | ENC_BANK_W'(b);
      if (bank_oldest[b]) victim_bank = victim_bank | ENC_BANK_W'(b);
    end
  end

  for (genvar b = 0; b < ENC_BANKS; b++) begin : g_oldest
    always_comb begin
      bank_oldest[b] = bank_free[b];
      for (int other = 0; other < ENC_BANKS; other++) begin
        if (other != b && bank_free[other] && bank_age_q[other] > bank_age_q[b]) begin
          bank_oldest[b] = 1'b0;
        end
      end
    end
  end

  // Age the banks: 0 is the one used last, and ages stay a permutation
  assign bank_touch = (state_q == IN_CHECK && !desc_bad && code_enc_valid && bank_hit != '0) ||
      build_start;
  assign touch_bank = (state_q == IN_CHECK) ? hit_bank : victim_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < ENC_BANKS; b++) bank_age_q[b] <= ENC_BANK_W'(b);
    end else if (bank_touch) begin
      for (int b = 0; b < ENC_BANKS; b++) begin
        if (ENC_BANK_W'(b) == touch_bank) bank_age_q[b] <= '0;
        else if (bank_age_q[b] < bank_age_q[touch_bank]) bank_age_q[b] <= bank_age_q[b] + 1'b1;
      end
    end
  end
  assign build_start = state_q == IN_BANK && bank_free != '0;

  // A job holds its bank from the lookup until its last column enters the core
  assign bank_claim = (state_q == IN_CHECK && !desc_bad && code_enc_valid && bank_hit != '0) ||
      (state_q == IN_BUILD && tbl_in_build_done && !tbl_in_build_ecc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_users_q <= '0;
    end else begin
      for (int b = 0; b < ENC_BANKS; b++) begin
        bank_users_q[b] <= bank_users_q[b] +
            USERS_W'(bank_claim && ENC_BANK_W'(b) == (state_q == IN_CHECK ? hit_bank : job_bank_q)) -
            USERS_W'(pack_in_release_valid && ENC_BANK_W'(b) == pack_in_release_bank);
      end
    end
  end

  // Sequence the intake of one job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= IN_IDLE;
      ring_rotate_q <= '1;
      bank_valid_q  <= '0;
      bank_id_q     <= '0;
      bank_gen_q    <= '0;
      job_bank_q    <= '0;
    end else begin
      case (state_q)
        IN_IDLE: begin
          if (take) begin
            state_q       <= IN_LOOKUP;
            ring_rotate_q <= ~((ring_pick - 1'b1) | ring_pick);
          end
        end
        IN_LOOKUP:  state_q <= IN_CHECK;
        IN_CHECK: begin
          if (desc_bad || !code_enc_valid) begin
            state_q <= IN_PUSH;
          end else if (bank_hit != '0) begin
            state_q    <= IN_SIZE;
            job_bank_q <= hit_bank;
          end else begin
            state_q <= IN_BANK;
          end
        end
        IN_BANK: begin
          if (build_start) begin
            state_q                   <= IN_BUILD;
            job_bank_q                <= victim_bank;
            bank_valid_q[victim_bank] <= 1'b0;
          end
        end
        IN_BUILD: begin
          if (tbl_in_build_done) begin
            state_q                  <= tbl_in_build_ecc ? IN_PUSH : IN_SIZE;
            bank_valid_q[job_bank_q] <= build_keep;
            bank_id_q[job_bank_q]    <= code_q.code_id;
            bank_gen_q[job_bank_q]   <= code_q.generation;
          end
        end
        IN_SIZE:    state_q <= IN_LENGTHS;
        IN_LENGTHS: state_q <= IN_REQUEST;
        IN_REQUEST: begin
          if (mem_beats == '0 || dma_in_rd_req_ready) state_q <= IN_PUSH;
        end
        default: begin
          if (push_done) state_q <= IN_IDLE;
        end
      endcase

      // Drop tables of a committed code, except the one whose tag is written now
      for (int b = 0; b < ENC_BANKS; b++) begin
        if (bank_drop[b] &&
            !(state_q == IN_BUILD && tbl_in_build_done && ENC_BANK_W'(b) == job_bank_q)) begin
          bank_valid_q[b] <= 1'b0;
        end
      end
    end
  end

  // Latch the job and its code snapshot
  always_ff @(posedge clk) begin
    if (take) begin
      job_q  <= ring_desc_job[ring_index];
      slot_q <= rob_tail_slot[ring_index];
    end
    if (state_q == IN_CHECK) code_q <= code_enc_params;
  end

  // Count the job against its code generation
  assign enc_code_job_start = state_q == IN_CHECK && !desc_bad && code_enc_valid;
  assign enc_code_job_id    = code_enc_params.code_id;
  assign enc_code_job_gen   = code_enc_params.generation;

  assign in_tbl_build_valid = build_start;
  assign in_tbl_build_bank  = victim_bank;
  assign in_tbl_build_code  = code_q;

  // Work out the lengths in two steps to keep the products off the subtractions
  always_ff @(posedge clk) begin
    if (state_q == IN_SIZE) begin
      info_len_q <= LEN_W'(COL_W'(code_q.n_b - NB_W'(code_q.m_b))) * LEN_W'(code_q.z);
      code_len_q <= LEN_W'(code_q.n_b) * LEN_W'(code_q.z);
    end
    if (state_q == IN_LENGTHS) begin
      payload_len_q <= info_len_q - LEN_W'(code_q.shorten) - (code_q.crc_en ? LEN_W'(CRC_W) : '0);
    end
  end

  assign mem_beats = BEATS_W'((payload_len_q + LEN_W'(AXI_DATA_W - 1)) >> ENC_OFFSET_W);

  // Job record for the egress
  always_ff @(posedge clk) begin
    if (state_q == IN_CHECK) begin
      out_job_q <= '0;
      out_job_q.status <= desc_bad ? ST_BAD_DESCRIPTOR : !code_enc_valid ? ST_CODE_INVALID : ST_OK;
      out_job_q.ring <= job_q.ring;
      out_job_q.slot <= slot_q;
      out_job_q.desc_index <= job_q.desc_index;
      out_job_q.tag <= job_q.desc.tag;
      out_job_q.code_id <= job_q.desc.ctrl.code_id;
      out_job_q.generation <= (!desc_bad && code_enc_valid) ? code_enc_params.generation : '0;
      out_job_q.dest <= job_q.desc.ctrl.tx_dest;
      out_job_q.z <= code_enc_params.z;
      out_job_q.k_b <= COL_W'(code_enc_params.n_b - NB_W'(code_enc_params.m_b));
      out_job_q.n_b <= code_enc_params.n_b;
    end
    if (state_q == IN_BUILD && tbl_in_build_done && tbl_in_build_ecc) begin
      out_job_q.status <= ST_CODE_ECC_ERROR;
    end
    if (state_q == IN_LENGTHS) begin
      logic [LEN_W-1:0] info_kept;
      logic [LEN_W-1:0] parity_kept;
      info_kept   = info_len_q - LEN_W'(code_q.shorten);
      parity_kept = code_len_q - LEN_W'(code_q.puncture);
      out_job_q.encode <= 1'b1;
      out_job_q.length <= parity_kept - LEN_W'(code_q.shorten);
      info_limit_q     <= (info_kept < parity_kept) ? info_kept : parity_kept;
      parity_limit_q   <= parity_kept;
      parity_sent_q    <= parity_kept > info_len_q;
    end
  end

  // Packing plan of the job
  always_comb begin
    in_pack_job = '0;
    in_pack_job.bank = job_bank_q;
    in_pack_job.crc_en = code_q.crc_en;
    in_pack_job.geom.z = code_q.z;
    in_pack_job.geom.k_b = out_job_q.k_b;
    in_pack_job.geom.m_b = code_q.m_b;
    in_pack_job.geom.parity_row = code_q.parity_row;
    in_pack_job.geom.parity_shift = code_q.parity_shift;
    in_pack_job.geom.info_limit = info_limit_q;
    in_pack_job.geom.parity_limit = parity_limit_q;
    in_pack_job.geom.parity_sent = parity_sent_q;
    in_pack_job.mem_beats = mem_beats;
    in_pack_job.info_beats = ENC_BEAT_IDX_W'((info_len_q + LEN_W'(AXI_DATA_W - 1)) >> ENC_OFFSET_W);
    in_pack_job.crc_beat = ENC_BEAT_IDX_W'(payload_len_q >> ENC_OFFSET_W);
    in_pack_job.crc_offset = payload_len_q[ENC_OFFSET_W-1:0];
    in_pack_job.tail_bytes = (payload_len_q[ENC_OFFSET_W-1:3] == '0) ?
        ENC_CRC_BYTES_W'(BEAT_BYTES) : ENC_CRC_BYTES_W'(payload_len_q[ENC_OFFSET_W-1:3]);
  end

  // Hand an encoded job to the packer and the egress in the same cycle
  assign in_out_job_valid = state_q == IN_PUSH && (!out_job_q.encode || pack_in_job_ready);
  assign in_pack_job_valid = state_q == IN_PUSH && out_job_q.encode && out_in_job_ready;
  assign push_done = in_out_job_valid && out_in_job_ready;
  assign in_out_job = out_job_q;

  // Read the payload in one request
  assign in_dma_rd_req_valid = state_q == IN_REQUEST && mem_beats != '0;
  assign in_dma_rd_req.addr = job_q.desc.addr_in[AXI_ADDR_W-1:0];
  assign in_dma_rd_req.beats = mem_beats;

endmodule
