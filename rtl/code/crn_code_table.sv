// Code table with generations

module crn_code_table
  import crn_pkg::*;
#(
    parameter int LANES = LANES_MAX,
    localparam int LIVE_REGIONS = 2 * NUM_CODES + 1
) (
    input logic clk,
    input logic rst_n,

    // Register side
    input  code_params_t                    regs_code_stage,
    input  logic                            regs_code_commit,
    input  logic                            regs_code_invalidate,
    input  logic          [  CODE_ID_W-1:0] regs_code_sel,
    output logic                            code_regs_busy,
    output check_result_e                   code_regs_result,
    output logic          [ENTRY_CNT_W-1:0] code_regs_entry,
    output logic                            code_regs_done,
    output logic          [  NUM_CODES-1:0] code_regs_valid,
    output logic          [           31:0] code_regs_info,

    // Dispatcher lookup and job counting
    input  logic         [CODE_ID_W-1:0] disp_code_lookup_id,
    output logic                         code_disp_valid,
    output code_params_t                 code_disp_params,
    input  logic                         disp_code_job_start,
    input  logic         [CODE_ID_W-1:0] disp_code_job_id,
    input  logic         [    GEN_W-1:0] disp_code_job_gen,
    // Encoder lookup and job counting
    input  logic         [CODE_ID_W-1:0] enc_code_lookup_id,
    output logic                         code_enc_valid,
    output code_params_t                 code_enc_params,
    input  logic                         enc_code_job_start,
    input  logic         [CODE_ID_W-1:0] enc_code_job_id,
    input  logic         [    GEN_W-1:0] enc_code_job_gen,

    // Retirement
    input logic                 rob_code_job_done,
    input logic [CODE_ID_W-1:0] rob_code_job_id,
    input logic [    GEN_W-1:0] rob_code_job_gen,

    // Validator port to the code store
    output logic                        chk_code_req_valid,
    output logic      [POOL_WORD_W-1:0] chk_code_req_word,
    input  logic                        code_chk_req_ready,
    input  logic                        code_chk_rsp_valid,
    input  code_rsp_t                   code_chk_rsp,

    // Regions the window must not write
    output logic [LIVE_REGIONS-1:0]                   table_store_live_valid,
    output logic [LIVE_REGIONS-1:0][POOL_ENTRY_W-1:0] table_store_live_base,
    output logic [LIVE_REGIONS-1:0][  POOL_ENTRY_W:0] table_store_live_end
);

  localparam int JOBS_W = $clog2(ROB_RECORDS + 1);
  localparam int INFO_JOBS_W = 8;
  localparam int VALIDATING = 2 * NUM_CODES;

  // Table contents
  code_params_t  [   NUM_CODES-1:0]                   params_q;
  logic          [   NUM_CODES-1:0]                   cur_valid_q;
  logic          [   NUM_CODES-1:0][       GEN_W-1:0] cur_gen_q;
  logic          [   NUM_CODES-1:0][      JOBS_W-1:0] cur_jobs_q;
  logic          [   NUM_CODES-1:0][       GEN_W-1:0] prev_gen_q;
  logic          [   NUM_CODES-1:0][      JOBS_W-1:0] prev_jobs_q;
  logic          [   NUM_CODES-1:0][POOL_ENTRY_W-1:0] prev_base_q;
  logic          [   NUM_CODES-1:0][  POOL_ENTRY_W:0] prev_end_q;

  // Job counts after this cycle's starts and completions
  logic          [   NUM_CODES-1:0][      JOBS_W-1:0] cur_jobs_next;
  logic          [   NUM_CODES-1:0][      JOBS_W-1:0] prev_jobs_next;
  logic          [   NUM_CODES-1:0]                   stale_start;
  logic          [   NUM_CODES-1:0]                   prev_drained;
  logic                                               check_good;
  logic                                               disp_stale_match;
  logic                                               enc_stale_match;
  logic                                               commit_stale_start;
  logic                                               install_judge;
  logic                                               table_busy;

  // Commit and invalidate
  logic                                               chk_busy;
  logic                                               chk_done;
  check_result_e                                      chk_result;
  logic          [ ENTRY_CNT_W-1:0]                   chk_entry;
  code_params_t                                       chk_params;
  logic                                               chk_start;
  logic                                               commit_refused;
  logic                                               invalidate_take;
  logic                                               invalidate_refused;
  logic          [   CODE_ID_W-1:0]                   commit_id_q;
  logic                                               install;
  logic          [   NUM_CODES-1:0]                   shift_down;
  logic          [       GEN_W-1:0]                   next_gen;
  logic          [POOL_ENTRY_W-1:0]                   validate_base_q;
  logic          [  POOL_ENTRY_W:0]                   validate_end_q;

  // Validator
  crn_code_check #(
      .LANES(LANES)
  ) u_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .tbl_chk_start     (chk_start),
      .tbl_chk_params    (regs_code_stage),
      .chk_tbl_busy      (chk_busy),
      .chk_tbl_done      (chk_done),
      .chk_tbl_result    (chk_result),
      .chk_tbl_entry     (chk_entry),
      .chk_tbl_params    (chk_params),
      .chk_code_req_valid(chk_code_req_valid),
      .chk_code_req_word (chk_code_req_word),
      .code_chk_req_ready(code_chk_req_ready),
      .code_chk_rsp_valid(code_chk_rsp_valid),
      .code_chk_rsp      (code_chk_rsp)
  );

  // Start a validation unless the previous generation still drains
  // The table stays busy through the cycle that installs the code, so
  // CODE_STATUS shows no idle cycle before the new generation is in place.
  assign table_busy = chk_busy || chk_done;
  assign commit_refused = regs_code_commit && !table_busy && (prev_jobs_q[regs_code_sel] != '0);
  assign chk_start = regs_code_commit && !table_busy && (prev_jobs_q[regs_code_sel] == '0);
  assign invalidate_take = regs_code_invalidate && !regs_code_commit && !table_busy;
  assign invalidate_refused = invalidate_take && cur_valid_q[regs_code_sel] &&
      !prev_drained[regs_code_sel];

  always_ff @(posedge clk) begin
    if (chk_start) begin
      commit_id_q <= regs_code_sel;
      validate_base_q <= regs_code_stage.base;
      validate_end_q <= (POOL_ENTRY_W + 1)'(regs_code_stage.base) +
          (POOL_ENTRY_W + 1)'(regs_code_stage.count);
    end
  end

  // Install a good code as its check ends if the previous generation has drained
  // Starts and completions of the current generation in that cycle are
  // counted into it before it becomes the previous one, so traffic never
  // delays the install. A late start of the previous generation itself in
  // that cycle refuses it with busy, because the shift would lose that job.
  assign check_good = chk_done && chk_result == CHK_OK;
  assign install_judge = check_good;

  // Match the start identities first, so the late start pulses come last
  assign disp_stale_match = disp_code_job_id == commit_id_q &&
      disp_code_job_gen == prev_gen_q[commit_id_q] &&
      !(cur_valid_q[commit_id_q] && disp_code_job_gen == cur_gen_q[commit_id_q]);
  assign enc_stale_match = enc_code_job_id == commit_id_q &&
      enc_code_job_gen == prev_gen_q[commit_id_q] &&
      !(cur_valid_q[commit_id_q] && enc_code_job_gen == cur_gen_q[commit_id_q]);
  assign commit_stale_start = (disp_code_job_start && disp_stale_match) ||
      (enc_code_job_start && enc_stale_match);
  assign install = install_judge && prev_jobs_q[commit_id_q] == '0 && !commit_stale_start;

  assign next_gen = (cur_gen_q[commit_id_q] == '1) ? GEN_W'(1) : cur_gen_q[commit_id_q] + 1'b1;

  // Each code decides its own shift from its own count and valid flag and the
  // decoded code number, so the selected code's flags are not first
  // multiplexed out and then decoded again into the table enables. A late
  // start only gates the compare of the count register through one AND.
  always_comb begin
    for (int code = 0; code < NUM_CODES; code++) begin
      logic prev_idle;
      prev_drained[code] = prev_jobs_q[code] == '0 && !stale_start[code];
      prev_idle = prev_drained[code];
      shift_down[code] = (install_judge && commit_id_q == CODE_ID_W'(code) && prev_idle) ||
          (invalidate_take && regs_code_sel == CODE_ID_W'(code) && cur_valid_q[code] &&
           prev_idle);
    end
  end

  // Step a job count by up to two starts and one completion
  // The sums are formed from the count alone and the events only pick one, to
  // keep the starts, which arrive late from the dispatcher, off the adders.
  function automatic logic [JOBS_W-1:0] count_step(input logic [JOBS_W-1:0] count,
                                                   input logic first_start,
                                                   input logic second_start, input logic done);
    logic [JOBS_W-1:0] count_less;
    logic [JOBS_W-1:0] count_more;
    logic [JOBS_W-1:0] count_two_more;
    logic              pick_less;
    logic              pick_more;
    logic              pick_two_more;
    logic              pick_same;
    count_less = count - 1'b1;
    count_more = count + 1'b1;
    count_two_more = count + JOBS_W'(2);
    // One-hot selection by AND and OR. A case here lets synthesis share one
    // adder behind an operand multiplexer, which puts the events back in
    // front of the carry chain.
    pick_two_more = first_start && second_start && !done;
    pick_more = (first_start != second_start) ? !done : (first_start && done);
    pick_less = !first_start && !second_start && done;
    pick_same = !pick_two_more && !pick_more && !pick_less;
    return ({JOBS_W{pick_less}} & count_less) | ({JOBS_W{pick_more}} & count_more) |
        ({JOBS_W{pick_two_more}} & count_two_more) | ({JOBS_W{pick_same}} & count);
  endfunction

  // Count jobs per generation
  always_comb begin
    for (int code = 0; code < NUM_CODES; code++) begin
      logic start_cur;
      logic start_prev;
      logic enc_start_cur;
      logic enc_start_prev;
      logic done_cur;
      logic done_prev;
      start_cur = disp_code_job_start && disp_code_job_id == CODE_ID_W'(code) &&
          cur_valid_q[code] && disp_code_job_gen == cur_gen_q[code];
      start_prev = disp_code_job_start && disp_code_job_id == CODE_ID_W'(code) && !start_cur &&
          disp_code_job_gen == prev_gen_q[code];
      enc_start_cur = enc_code_job_start && enc_code_job_id == CODE_ID_W'(code) &&
          cur_valid_q[code] && enc_code_job_gen == cur_gen_q[code];
      enc_start_prev = enc_code_job_start && enc_code_job_id == CODE_ID_W'(code) &&
          !enc_start_cur && enc_code_job_gen == prev_gen_q[code];
      done_cur = rob_code_job_done && rob_code_job_id == CODE_ID_W'(code) &&
          cur_valid_q[code] && rob_code_job_gen == cur_gen_q[code];
      done_prev = rob_code_job_done && rob_code_job_id == CODE_ID_W'(code) && !done_cur &&
          rob_code_job_gen == prev_gen_q[code];
      stale_start[code] = start_prev || enc_start_prev;
      cur_jobs_next[code] = count_step(cur_jobs_q[code], start_cur, enc_start_cur, done_cur);
      prev_jobs_next[code] = count_step(prev_jobs_q[code], start_prev, enc_start_prev, done_prev);
    end
  end

  // Update the table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= '0;
      cur_gen_q   <= '0;
      cur_jobs_q  <= '0;
      prev_gen_q  <= '0;
      prev_jobs_q <= '0;
      prev_base_q <= '0;
      prev_end_q  <= '0;
    end else begin
      for (int code = 0; code < NUM_CODES; code++) begin
        if (shift_down[code]) begin
          prev_gen_q[code] <= cur_gen_q[code];
          prev_jobs_q[code] <= cur_jobs_next[code];
          prev_base_q[code] <= params_q[code].base;
          prev_end_q[code] <= (POOL_ENTRY_W + 1)'(params_q[code].base) +
              (POOL_ENTRY_W + 1)'(params_q[code].count);
          cur_jobs_q[code] <= '0;
          cur_valid_q[code] <= 1'b0;
        end else begin
          prev_jobs_q[code] <= prev_jobs_next[code];
          cur_jobs_q[code]  <= cur_jobs_next[code];
        end
      end
      if (install) begin
        cur_valid_q[commit_id_q] <= 1'b1;
        cur_gen_q[commit_id_q]   <= next_gen;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (install) begin
      params_q[commit_id_q] <= chk_params;
      params_q[commit_id_q].code_id <= commit_id_q;
      params_q[commit_id_q].generation <= next_gen;
    end
  end

  // Report commit and invalidate results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_regs_done   <= 1'b0;
      code_regs_result <= CHK_OK;
      code_regs_entry  <= '0;
    end else begin
      code_regs_done <= (chk_done && !check_good) || install_judge || commit_refused ||
          invalidate_take;
      if ((chk_done && !check_good) || install_judge) begin
        code_regs_result <= install || chk_result != CHK_OK ? chk_result : CHK_BUSY;
        code_regs_entry  <= chk_entry;
      end else if (commit_refused || invalidate_take) begin
        code_regs_result <= (commit_refused || invalidate_refused) ? CHK_BUSY : CHK_OK;
        code_regs_entry  <= '0;
      end
    end
  end

  assign code_regs_busy  = table_busy;
  assign code_regs_valid = cur_valid_q;

  // Show the selected code
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_regs_info <= '0;
    end else begin
      code_regs_info <= '0;
      code_regs_info[GEN_W-1:0] <= cur_gen_q[regs_code_sel];
      code_regs_info[15:8] <= (cur_jobs_q[regs_code_sel] > JOBS_W'(255)) ?
          INFO_JOBS_W'(255) : INFO_JOBS_W'(cur_jobs_q[regs_code_sel]);
      code_regs_info[23:16] <= (prev_jobs_q[regs_code_sel] > JOBS_W'(255)) ?
          INFO_JOBS_W'(255) : INFO_JOBS_W'(prev_jobs_q[regs_code_sel]);
    end
  end

  // Look up a code for the dispatcher
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_disp_valid <= 1'b0;
    end else begin
      code_disp_valid <= cur_valid_q[disp_code_lookup_id];
    end
  end

  always_ff @(posedge clk) begin
    code_disp_params <= params_q[disp_code_lookup_id];
  end

  // Look up a code for the encoder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_enc_valid <= 1'b0;
    end else begin
      code_enc_valid <= cur_valid_q[enc_code_lookup_id];
    end
  end

  always_ff @(posedge clk) begin
    code_enc_params <= params_q[enc_code_lookup_id];
  end

  // Publish live regions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_store_live_valid <= '0;
      table_store_live_base  <= '0;
      table_store_live_end   <= '0;
    end else begin
      for (int code = 0; code < NUM_CODES; code++) begin
        table_store_live_valid[2*code] <= cur_valid_q[code];
        table_store_live_base[2*code] <= params_q[code].base;
        table_store_live_end[2*code] <= (POOL_ENTRY_W + 1)'(params_q[code].base) +
            (POOL_ENTRY_W + 1)'(params_q[code].count);
        table_store_live_valid[2*code+1] <= (prev_jobs_q[code] != '0);
        table_store_live_base[2*code+1] <= prev_base_q[code];
        table_store_live_end[2*code+1] <= prev_end_q[code];
      end
      table_store_live_valid[VALIDATING] <= table_busy;
      table_store_live_base[VALIDATING]  <= validate_base_q;
      table_store_live_end[VALIDATING]   <= validate_end_q;
    end
  end

endmodule
