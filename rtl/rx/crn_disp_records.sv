// Dispatcher records and unload requests

module crn_disp_records
  import crn_pkg::*;
  import crn_disp_pkg::*;
#(
    parameter  int NUM_CORES = 4,
    localparam int SLOTS     = CHAN_BUFS + 1
) (
    input logic clk,
    input logic rst_n,

    // Buffer table
    input  buf_state_e   [NUM_CORES-1:0][SLOTS-1:0]                 buf_state_q,
    input  job_t         [NUM_CORES-1:0][SLOTS-1:0]                 buf_job_q,
    input  code_params_t [NUM_CORES-1:0][SLOTS-1:0]                 buf_code_q,
    input  logic         [NUM_CORES-1:0][SLOTS-1:0][ROB_ADDR_W-1:0] buf_rob_index_q,
    input  logic         [NUM_CORES-1:0][SLOTS-1:0]                 buf_retried_q,
    input  logic         [NUM_CORES-1:0][SLOTS-1:0]                 buf_rec_pending_q,
    input  status_e      [NUM_CORES-1:0][SLOTS-1:0]                 buf_rec_status_q,
    output logic         [NUM_CORES-1:0][SLOTS-1:0]                 rec_take,

    // Admission records
    input  logic                      adm_rec_valid,
    output logic                      rec_adm_ready,
    input  logic     [ROB_ADDR_W-1:0] adm_rec_index,
    input  cpl_rec_t                  adm_rec,

    // Reorder buffer
    output logic                      disp_rob_valid,
    input  logic                      rob_disp_ready,
    output logic     [ROB_ADDR_W-1:0] disp_rob_index,
    output cpl_rec_t                  disp_rob_rec,

    // Unload
    input  core_result_t [ NUM_CORES-1:0] core_disp_result,
    output logic                          disp_unld_valid,
    input  logic                          unld_disp_ready,
    output unld_job_t                     disp_unld_job,
    output logic                          unld_take,
    output logic         [    CORE_W-1:0] unld_take_core,
    output logic         [CHAN_SEL_W-1:0] unld_take_buffer
);

  localparam int FLAT = NUM_CORES * SLOTS;

  logic      [      FLAT-1:0] pending_flat;
  logic      [      FLAT-1:0] pending_pick;
  logic                       rec_load;
  logic                       rec_valid_q;
  logic      [ROB_ADDR_W-1:0] rec_index_q;
  cpl_rec_t                   rec_q;

  logic      [ NUM_CORES-1:0] unld_core_wait;
  logic      [ NUM_CORES-1:0] unld_core_pick;
  logic      [ NUM_CORES-1:0] unld_rotate_q;
  logic                       unld_valid_q;
  unld_job_t                  unld_job_q;

  function automatic logic [NUM_CORES-1:0] first_core(input logic [NUM_CORES-1:0] request,
                                                      input logic [NUM_CORES-1:0] after);
    logic [NUM_CORES-1:0] masked;
    masked = request & after;
    if (masked != '0) return masked & (~masked + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  // Pick a buffer record, the lowest buffer first
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_flat
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign pending_flat[c*SLOTS+s] = buf_rec_pending_q[c][s];
      assign rec_take[c][s] = rec_load && !adm_rec_valid && pending_pick[c*SLOTS+s];
    end
  end

  assign pending_pick = pending_flat & (~pending_flat + 1'b1);

  // Load the record register, admission first
  assign rec_load = (!rec_valid_q || rob_disp_ready) && (adm_rec_valid || pending_flat != '0);
  assign rec_adm_ready = rec_load && adm_rec_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
    end else begin
      if (rec_load) rec_valid_q <= 1'b1;
      else if (rob_disp_ready) rec_valid_q <= 1'b0;
    end
  end

  // Keep the generation in the record, because the reorder buffer releases the code snapshot by it
  always_ff @(posedge clk) begin
    if (rec_load) begin
      if (adm_rec_valid) begin
        rec_index_q <= adm_rec_index;
        rec_q       <= adm_rec;
      end else begin
        for (int c = 0; c < NUM_CORES; c++) begin
          for (int s = 0; s < SLOTS; s++) begin
            if (pending_pick[c*SLOTS+s]) begin
              rec_index_q      <= buf_rob_index_q[c][s];
              rec_q            <= '0;
              rec_q.status     <= buf_rec_status_q[c][s];
              rec_q.code_id    <= buf_job_q[c][s].desc.ctrl.code_id;
              rec_q.tag        <= buf_job_q[c][s].desc.tag;
              rec_q.desc_index <= buf_job_q[c][s].desc_index;
              rec_q.ring       <= buf_job_q[c][s].ring;
              rec_q.generation <= buf_code_q[c][s].generation;
              rec_q.core       <= CORE_W'(c);
            end
          end
        end
      end
    end
  end

  assign disp_rob_valid = rec_valid_q;
  assign disp_rob_index = rec_index_q;
  assign disp_rob_rec   = rec_q;

  // Request unloads, one at a time in core rotation
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_unld
    logic [SLOTS-1:0] waiting;
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign waiting[s] = buf_state_q[c][s] == BUF_UNLOAD_WAIT;
    end
    assign unld_core_wait[c] = waiting != '0;
  end

  assign unld_core_pick = first_core(unld_core_wait, unld_rotate_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unld_valid_q  <= 1'b0;
      unld_rotate_q <= '1;
    end else begin
      if (!unld_valid_q && unld_core_pick != '0) begin
        unld_valid_q <= 1'b1;
      end else if (unld_take) begin
        unld_valid_q <= 1'b0;
        unld_rotate_q <= ~((NUM_CORES'(1) << unld_job_q.core) |
                           ((NUM_CORES'(1) << unld_job_q.core) - 1'b1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!unld_valid_q) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (unld_core_pick[c] && buf_state_q[c][s] == BUF_UNLOAD_WAIT) begin
            unld_job_q.core      <= CORE_W'(c);
            unld_job_q.buffer    <= CHAN_SEL_W'(s);
            unld_job_q.rob_index <= buf_rob_index_q[c][s];
            unld_job_q.retried   <= buf_retried_q[c][s];
            unld_job_q.job       <= buf_job_q[c][s];
            unld_job_q.code      <= buf_code_q[c][s];
            unld_job_q.result    <= core_disp_result[c];
          end
        end
      end
    end
  end

  assign disp_unld_valid  = unld_valid_q;
  assign disp_unld_job    = unld_job_q;
  assign unld_take        = unld_valid_q && unld_disp_ready;
  assign unld_take_core   = unld_job_q.core;
  assign unld_take_buffer = unld_job_q.buffer;

endmodule
