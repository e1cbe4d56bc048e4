// Code table checker

module crn_code_table_chk
  import crn_pkg::*;
#(
    localparam int JOBS_W = $clog2(ROB_RECORDS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                                                     regs_code_commit,
    input logic                                                     regs_code_invalidate,
    input logic                                                     code_regs_busy,
    input logic                                                     code_regs_done,
    input check_result_e                                            code_regs_result,
    input logic                                                     code_disp_valid,
    input code_params_t                                             code_disp_params,
    input logic          [NUM_CODES-1:0]                            cur_valid_q,
    input logic          [NUM_CODES-1:0][                GEN_W-1:0] cur_gen_q,
    input logic          [NUM_CODES-1:0][$clog2(ROB_RECORDS+1)-1:0] cur_jobs_q,
    input logic          [NUM_CODES-1:0][$clog2(ROB_RECORDS+1)-1:0] prev_jobs_q,

    // Job events and the counts they give
    input logic                             disp_code_job_start,
    input logic [CODE_ID_W-1:0]             disp_code_job_id,
    input logic [    GEN_W-1:0]             disp_code_job_gen,
    input logic                             enc_code_job_start,
    input logic [CODE_ID_W-1:0]             enc_code_job_id,
    input logic [    GEN_W-1:0]             enc_code_job_gen,
    input logic                             rob_code_job_done,
    input logic [CODE_ID_W-1:0]             rob_code_job_id,
    input logic [    GEN_W-1:0]             rob_code_job_gen,
    input logic [NUM_CODES-1:0][ GEN_W-1:0] prev_gen_q,
    input logic [NUM_CODES-1:0][JOBS_W-1:0] cur_jobs_next,
    input logic [NUM_CODES-1:0][JOBS_W-1:0] prev_jobs_next,
    input logic [NUM_CODES-1:0]             shift_down,
    input logic                             check_good,
    input logic                             install,
    input logic [CODE_ID_W-1:0]             commit_id_q
);

  localparam int GENERATIONS = 1 << GEN_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The register block holds commits back while a validation runs
  a_commit_idle :
  assert property (regs_code_commit |-> !code_regs_busy);
  a_invalidate_idle :
  assert property (regs_code_invalidate |-> !code_regs_busy);

  // Results are reported when idle and name a known outcome
  a_done_idle :
  assert property (code_regs_done |-> !code_regs_busy);
  a_result_known :
  assert property (code_regs_done |-> code_regs_result <= CHK_ECC);

  // A valid code always carries a generation
  a_lookup_generation :
  assert property (code_disp_valid |-> code_disp_params.generation != '0);

  // Count every job by code and generation, independently of the table
  int jobs_by_generation[NUM_CODES][GENERATIONS];
  int jobs_by_code[NUM_CODES];

  // Net change of one code and generation, or of the whole code, this cycle
  function automatic int job_delta(input int code, input int generation, input bit whole_code);
    job_delta = 0;
    if (disp_code_job_start && int'(disp_code_job_id) == code &&
        (whole_code || int'(disp_code_job_gen) == generation))
      job_delta++;
    if (enc_code_job_start && int'(enc_code_job_id) == code &&
        (whole_code || int'(enc_code_job_gen) == generation))
      job_delta++;
    if (rob_code_job_done && int'(rob_code_job_id) == code &&
        (whole_code || int'(rob_code_job_gen) == generation))
      job_delta--;
  endfunction

  // Step the entries named by this cycle's events
  int event_code[3];
  int event_generation[3];
  bit event_valid[3];

  always_comb begin
    event_valid[0] = disp_code_job_start;
    event_code[0] = int'(disp_code_job_id);
    event_generation[0] = int'(disp_code_job_gen);
    event_valid[1] = enc_code_job_start;
    event_code[1] = int'(enc_code_job_id);
    event_generation[1] = int'(enc_code_job_gen);
    event_valid[2] = rob_code_job_done;
    event_code[2] = int'(rob_code_job_id);
    event_generation[2] = int'(rob_code_job_gen);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (jobs_by_generation[code, generation]) jobs_by_generation[code][generation] <= 0;
      foreach (jobs_by_code[code]) jobs_by_code[code] <= 0;
    end else begin
      for (int index = 0; index < 3; index++) begin
        if (event_valid[index]) begin
          int code;
          int generation;
          int step;
          code = event_code[index];
          generation = event_generation[index];
          step = job_delta(code, generation, 1'b0);
          jobs_by_generation[code][generation] <= jobs_by_generation[code][generation] + step;
          jobs_by_code[code] <= jobs_by_code[code] + job_delta(code, 0, 1'b1);
        end
      end
    end
  end

  // A job only completes after it started
  a_done_started :
  assert property (rob_code_job_done |-> jobs_by_generation[rob_code_job_id][rob_code_job_gen] > 0);

  // The install and the shift of the committed code agree
  a_install_shift :
  assert property (check_good |-> install == shift_down[commit_id_q]);

  // A good validation takes effect or is refused within 16 cycles
  a_commit_bound :
  assert property (check_good |-> ##[1:16] code_regs_done);

  // Job counts stay within the reorder buffer
  for (genvar code = 0; code < NUM_CODES; code++) begin : g_code
    a_cur_jobs :
    assert property (32'(cur_jobs_q[code]) <= ROB_RECORDS);
    a_prev_jobs :
    assert property (32'(prev_jobs_q[code]) <= ROB_RECORDS);
    a_invalid_idle :
    assert property (!cur_valid_q[code] |-> cur_jobs_q[code] == '0);
    a_generation :
    assert property (cur_valid_q[code] |-> cur_gen_q[code] != '0);

    // Counts neither wrap below zero nor lose a job
    a_cur_no_underflow :
    assert property (!(cur_jobs_q[code] == '0 && cur_jobs_next[code] == '1));
    a_prev_no_underflow :
    assert property (!(prev_jobs_q[code] == '0 && prev_jobs_next[code] == '1));
    a_shift_keeps_jobs :
    assert property (shift_down[code] |-> prev_jobs_next[code] == '0);
    a_jobs_exact :
    assert property (jobs_by_code[code] == int'(cur_jobs_q[code]) + int'(prev_jobs_q[code]));
    a_cur_jobs_exact :
    assert property (cur_valid_q[code] |->
        int'(cur_jobs_q[code]) == jobs_by_generation[code][cur_gen_q[code]]);
    a_prev_jobs_exact :
    assert property (int'(prev_jobs_q[code]) == jobs_by_generation[code][prev_gen_q[code]]);
  end

endmodule
