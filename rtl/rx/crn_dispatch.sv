// Decode job dispatcher

module crn_dispatch
  import crn_pkg::*;
#(
    parameter int NUM_CORES = 4,
    parameter bit ENABLE_ARQ = 1'b0,
    localparam int BUFS = NUM_CORES * CHAN_BUFS,
    localparam int BUF_W = $clog2(BUFS)
) (
    input logic clk,
    input logic rst_n,

    // Rings
    input  logic       [NUM_RINGS-1:0] ring_desc_valid,
    input  job_t       [NUM_RINGS-1:0] ring_desc_job,
    output logic       [NUM_RINGS-1:0] disp_ring_pop,
    input  ring_type_e [NUM_RINGS-1:0] ring_type,
    input  logic       [NUM_RINGS-1:0] ring_accepting,
    input  logic       [NUM_RINGS-1:0] ring_aborting,

    // Reorder buffer
    input  logic     [ NUM_RINGS-1:0]                 rob_free,
    input  logic     [ NUM_RINGS-1:0][ROB_SLOT_W-1:0] rob_tail_slot,
    output logic     [ NUM_RINGS-1:0]                 disp_rob_alloc,
    output logic                                      disp_rob_valid,
    input  logic                                      rob_disp_ready,
    output logic     [ROB_ADDR_W-1:0]                 disp_rob_index,
    output cpl_rec_t                                  disp_rob_rec,
    input  logic                                      rob_fill_done,
    input  logic     [ROB_ADDR_W-1:0]                 rob_fill_index,

    // Code table
    output logic         [CODE_ID_W-1:0] disp_code_lookup_id,
    input  logic                         code_disp_valid,
    input  code_params_t                 code_disp_params,
    output logic                         disp_code_job_start,
    output logic         [CODE_ID_W-1:0] disp_code_job_id,
    output logic         [    GEN_W-1:0] disp_code_job_gen,

    // Line frame admission
    input  logic                      ingr_disp_req_valid,
    input  job_t                      ingr_disp_req_job,
    output logic                      disp_ingr_rsp_valid,
    output status_e                   disp_ingr_rsp_status,
    output code_params_t              disp_ingr_rsp_code,
    output logic         [CORE_W-1:0] disp_ingr_rsp_core,
    output logic [    CHAN_SEL_W-1:0] disp_ingr_rsp_buffer,
    input  logic                      ingr_disp_loaded,
    input  logic                      ingr_disp_loaded_error,
    output logic                      disp_ingr_in_service,

    // Load bus
    input  logic                       ingr_disp_load_valid,
    output logic                       disp_ingr_load_ready,
    input  load_beat_t                 ingr_disp_load_beat,
    output logic       [NUM_CORES-1:0] disp_core_load_valid,
    output load_beat_t                 disp_core_load_beat,

    // Frame reads
    output logic         disp_dma_rd_req_valid,
    input  logic         dma_disp_rd_req_ready,
    output dma_req_t     disp_dma_rd_req,
    input  logic         dma_disp_rd_valid,
    output logic         disp_dma_rd_ready,
    input  dma_rd_data_t dma_disp_rd_data,

    // Cores
    output logic         [NUM_CORES-1:0]       disp_core_start_valid,
    input  logic         [NUM_CORES-1:0]       core_disp_start_ready,
    output core_job_t    [NUM_CORES-1:0]       disp_core_job,
    input  logic         [NUM_CORES-1:0]       core_disp_done_valid,
    input  core_result_t [NUM_CORES-1:0]       core_disp_result,
    input  logic         [NUM_CORES-1:0]       core_disp_unld_done,
    input  logic         [NUM_CORES-1:0]       core_disp_unld_fault,
    input  mem_id_e      [NUM_CORES-1:0]       core_disp_unld_mem,
    input  logic         [NUM_CORES-1:0][15:0] core_disp_unld_addr,
    output logic         [NUM_CORES-1:0]       disp_core_kill,

    // Unload
    output logic      disp_unld_valid,
    input  logic      unld_disp_ready,
    output unld_job_t disp_unld_job,

    // Register side
    input  logic [NUM_CORES_MAX-1:0] regs_disp_core_return,
    input  logic [NUM_CORES_MAX-1:0] regs_disp_core_remove,
    output logic [NUM_CORES_MAX-1:0] disp_regs_in_service,
    output logic [NUM_CORES_MAX-1:0] disp_regs_busy,
    output logic [             31:0] disp_regs_fault_counts,
    output logic                     disp_regs_core_left,
    input  logic [              7:0] regs_disp_fault_limit,
    input  logic [             23:0] regs_disp_watchdog,
    output logic [    NUM_CORES-1:0] disp_stats_fault,

    // Fault log
    output logic         disp_log_valid,
    output fault_event_t disp_log_event,
    input  logic         log_disp_ready
);

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_LOADING,
    BUF_LOADED,
    BUF_DECODING,
    BUF_UNLOAD_WAIT,
    BUF_UNLOADING,
    BUF_RETAINED
  } buf_state_e;

  typedef enum logic [2:0] {
    ADM_IDLE,
    ADM_LOOKUP_REQ,
    ADM_LOOKUP_RSP,
    ADM_PLACE,
    ADM_RECORD
  } adm_state_e;

  // Buffer table, entry c * 2 + b
  buf_state_e   [      BUFS-1:0]                 buf_state_q;
  logic         [      BUFS-1:0][ROB_ADDR_W-1:0] buf_rob_index_q;
  job_t         [      BUFS-1:0]                 buf_job_q;
  code_params_t [      BUFS-1:0]                 buf_code_q;
  logic         [      BUFS-1:0]                 buf_rec_pending_q;
  status_e      [      BUFS-1:0]                 buf_rec_status_q;
  logic         [      BUFS-1:0]                 buf_release;
  logic         [      BUFS-1:0]                 buf_free;

  // Core service state
  logic         [ NUM_CORES-1:0]                 core_in_service_q;
  logic         [ NUM_CORES-1:0][           7:0] core_faults_q;
  logic         [ NUM_CORES-1:0]                 core_older_q;
  logic         [ NUM_CORES-1:0]                 core_running_buf_q;
  logic         [ NUM_CORES-1:0]                 core_idle;
  logic         [ NUM_CORES-1:0]                 core_has_free;
  logic         [ NUM_CORES-1:0]                 core_start;
  logic         [ NUM_CORES-1:0]                 core_start_buf;
  logic         [ NUM_CORES-1:0]                 core_kill_abort;
  logic         [ NUM_CORES-1:0]                 core_kill_wdog;
  logic         [ NUM_CORES-1:0]                 core_wdog_expired;
  logic         [ NUM_CORES-1:0]                 core_fault_event;
  logic         [ NUM_CORES-1:0]                 core_limit_hit;
  logic         [ NUM_CORES-1:0]                 core_choice_rotate_q;

  // Admission
  adm_state_e                                    adm_state_q;
  job_t                                          adm_job_q;
  logic                                          adm_line_q;
  logic                                          adm_bad_q;
  logic                                          adm_unsupported_q;
  code_params_t                                  adm_code_q;
  status_e                                       adm_status_q;
  logic         [ NUM_RINGS-1:0]                 adm_ring_rotate_q;
  logic         [ NUM_RINGS-1:0]                 adm_ring_request;
  logic         [ NUM_RINGS-1:0]                 adm_ring_pick;
  logic         [    RING_W-1:0]                 adm_ring;
  logic                                          adm_take_line;
  logic                                          adm_take_ring;
  logic                                          adm_any_free;
  logic         [ NUM_CORES-1:0]                 adm_core_pick;
  logic         [     BUF_W-1:0]                 adm_buf;
  logic                                          adm_place;
  logic                                          adm_line_abort;
  logic                                          adm_line_no_core;
  status_e                                       adm_lookup_status;
  logic                                          adm_rec_offer;
  logic         [     BUF_W-1:0]                 line_buf_q;

  // Memory source
  logic                                          mem_enqueue;
  logic                                          mem_ready;
  logic                                          mem_load_valid;
  logic                                          mem_load_ready;
  load_beat_t                                    mem_load_beat;
  logic                                          mem_done;
  logic         [    CORE_W-1:0]                 mem_done_core;
  logic         [CHAN_SEL_W-1:0]                 mem_done_buffer;
  logic                                          mem_done_error;
  logic                                          mem_done_q;
  logic         [    CORE_W-1:0]                 mem_done_core_q;
  logic         [CHAN_SEL_W-1:0]                 mem_done_buffer_q;
  logic                                          mem_done_error_q;
  logic                                          line_loaded_q;
  logic                                          line_loaded_error_q;

  // Load arbiter
  logic                                          load_pick_line;
  logic                                          load_pick_mem;
  logic                                          load_last_mem_q;
  logic                                          load_valid_q;
  load_beat_t                                    load_beat_q;

  // Record writer
  logic                                          rec_valid_q;
  logic         [ROB_ADDR_W-1:0]                 rec_index_q;
  cpl_rec_t                                      rec_q;
  logic                                          rec_load;
  logic         [      BUFS-1:0]                 rec_buf_pick;

  // Unload request
  logic                                          unld_valid_q;
  unld_job_t                                     unld_job_q;
  logic         [     BUF_W-1:0]                 unld_buf_q;
  logic         [      BUFS-1:0]                 unld_wait;
  logic         [      BUFS-1:0]                 unld_pick;
  logic         [ NUM_CORES-1:0]                 unld_rotate_q;

  // Fault log
  logic         [ NUM_CORES-1:0]                 log_pending_q;
  fault_event_t [ NUM_CORES-1:0]                 log_event_q;
  logic         [ NUM_CORES-1:0]                 log_pick;

  // Functions below see whole jobs and addresses but use a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic addr_bad(input logic [63:0] addr);
    return addr[4:0] != '0 || addr[63:48] != '0;
  endfunction

  // Descriptor rules
  function automatic logic desc_bad(input job_t job);
    logic bad;
    bad = job.desc.ctrl.reserved != '0;
    if (job.kind == JOB_TX) begin
      bad = bad || addr_bad(job.desc.addr_in);
    end else begin
      bad = bad || job.desc.ctrl.max_iter == '0 || addr_bad(job.desc.addr_out);
      bad = bad || (job.desc.ctrl.save_on_fail && addr_bad(job.desc.addr_save));
      bad = bad || ((job.kind == JOB_MEM || job.desc.ctrl.combine) && addr_bad(job.desc.addr_in));
      bad = bad || (job.kind == JOB_MEM && job.desc.ctrl.combine);
    end
    return bad;
  endfunction

  // Combine needs the combiner in the build
  function automatic logic desc_unsupported(input job_t job);
    return job.kind == JOB_LINE && job.desc.ctrl.combine && !ENABLE_ARQ;
  endfunction

  function automatic cpl_rec_t plain_record(input job_t job, input status_e status,
                                            input logic [GEN_W-1:0] generation,
                                            input logic [CORE_W-1:0] core);
    cpl_rec_t rec;
    rec            = '0;
    rec.status     = status;
    rec.code_id    = job.desc.ctrl.code_id;
    rec.generation = generation;
    rec.tag        = job.desc.tag;
    rec.desc_index = job.desc_index;
    rec.ring       = job.ring;
    rec.core       = core;
    return rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [NUM_CORES-1:0] pick_core(input logic [NUM_CORES-1:0] request,
                                                     input logic [NUM_CORES-1:0] after);
    logic [NUM_CORES-1:0] masked;
    masked = request & after;
    if (masked != '0) return masked & (~masked + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  function automatic logic [NUM_RINGS-1:0] pick_ring(input logic [NUM_RINGS-1:0] request,
                                                     input logic [NUM_RINGS-1:0] after);
    logic [NUM_RINGS-1:0] masked;
    masked = request & after;
    if (masked != '0) return masked & (~masked + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  // Core status
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_status
    assign core_idle[c] = buf_free[2*c] && buf_free[2*c+1];
    assign core_has_free[c] = buf_free[2*c] || buf_free[2*c+1];
  end

  for (genvar k = 0; k < BUFS; k++) begin : g_buf_status
    assign buf_free[k] = buf_state_q[k] == BUF_FREE;
    assign buf_release[k] = rob_fill_done && rob_fill_index == buf_rob_index_q[k] &&
        buf_state_q[k] != BUF_FREE;
  end

  assign disp_ingr_in_service = core_in_service_q != '0;

  // Pick a ring job for admission
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring_request
    assign adm_ring_request[r] = ring_desc_valid[r] && ring_accepting[r] && rob_free[r] &&
        ring_type[r] == RING_RX_MEM && adm_any_free && mem_ready;
  end

  assign adm_any_free  = (core_in_service_q & core_has_free) != '0;
  assign adm_ring_pick = pick_ring(adm_ring_request, adm_ring_rotate_q);
  assign adm_take_line = adm_state_q == ADM_IDLE && ingr_disp_req_valid;
  assign adm_take_ring = adm_state_q == ADM_IDLE && !ingr_disp_req_valid && adm_ring_request != '0;

  always_comb begin
    adm_ring = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (adm_ring_pick[r]) adm_ring = adm_ring | RING_W'(r);
    end
  end

  // Consume the descriptor and take the reorder entry together
  assign disp_ring_pop = adm_take_ring ? adm_ring_pick : '0;
  assign disp_rob_alloc = disp_ring_pop;

  // Look up the code one cycle after the job is latched
  assign disp_code_lookup_id = adm_job_q.desc.ctrl.code_id;

  always_comb begin
    if (adm_bad_q) adm_lookup_status = ST_BAD_DESCRIPTOR;
    else if (adm_unsupported_q) adm_lookup_status = ST_UNSUPPORTED;
    else if (!code_disp_valid) adm_lookup_status = ST_CODE_INVALID;
    else if (adm_line_q && ring_aborting[adm_job_q.ring]) adm_lookup_status = ST_ABORTED;
    else adm_lookup_status = ST_OK;
  end

  // Choose a core, idle cores first
  always_comb begin
    logic [NUM_CORES-1:0] idle_ready;
    logic [NUM_CORES-1:0] any_ready;
    idle_ready = core_in_service_q & core_idle;
    any_ready  = core_in_service_q & core_has_free;
    if (idle_ready != '0) adm_core_pick = pick_core(idle_ready, core_choice_rotate_q);
    else adm_core_pick = pick_core(any_ready, core_choice_rotate_q);
    adm_buf = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (adm_core_pick[c]) adm_buf = BUF_W'(2 * c + (buf_free[2*c] ? 0 : 1));
    end
  end

  assign adm_place = adm_state_q == ADM_PLACE && adm_any_free && (!adm_line_q || !adm_line_abort);
  assign adm_line_abort = ring_aborting[adm_job_q.ring];
  assign adm_line_no_core = core_in_service_q == '0;
  assign mem_enqueue = adm_place && !adm_line_q;

  // Admission sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_state_q          <= ADM_IDLE;
      adm_ring_rotate_q    <= '1;
      core_choice_rotate_q <= '1;
    end else begin
      case (adm_state_q)
        ADM_IDLE: begin
          if (adm_take_line || adm_take_ring) adm_state_q <= ADM_LOOKUP_REQ;
          if (adm_take_ring) adm_ring_rotate_q <= ~((adm_ring_pick - 1'b1) | adm_ring_pick);
        end
        ADM_LOOKUP_REQ: adm_state_q <= ADM_LOOKUP_RSP;
        ADM_LOOKUP_RSP: begin
          if (adm_lookup_status == ST_OK) adm_state_q <= ADM_PLACE;
          else if (adm_line_q) adm_state_q <= ADM_IDLE;
          else adm_state_q <= ADM_RECORD;
        end
        ADM_PLACE: begin
          if (adm_place) begin
            adm_state_q <= ADM_IDLE;
            core_choice_rotate_q <= ~((adm_core_pick - 1'b1) | adm_core_pick);
          end else if (adm_line_q && (adm_line_abort || adm_line_no_core)) begin
            adm_state_q <= ADM_IDLE;
          end else if (!adm_line_q) begin
            adm_state_q <= ADM_RECORD;
          end
        end
        ADM_RECORD: if (adm_rec_offer && rec_load) adm_state_q <= ADM_IDLE;
        default: adm_state_q <= ADM_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (adm_take_line) begin
      adm_job_q         <= ingr_disp_req_job;
      adm_line_q        <= 1'b1;
      adm_bad_q         <= desc_bad(ingr_disp_req_job);
      adm_unsupported_q <= desc_unsupported(ingr_disp_req_job);
    end else if (adm_take_ring) begin
      adm_job_q         <= ring_desc_job[adm_ring];
      adm_job_q.slot    <= rob_tail_slot[adm_ring];
      adm_line_q        <= 1'b0;
      adm_bad_q         <= desc_bad(ring_desc_job[adm_ring]);
      adm_unsupported_q <= desc_unsupported(ring_desc_job[adm_ring]);
    end
    if (adm_state_q == ADM_LOOKUP_RSP) begin
      adm_code_q   <= code_disp_params;
      adm_status_q <= adm_lookup_status;
    end
    if (adm_state_q == ADM_PLACE && !adm_line_q && !adm_any_free) begin
      adm_status_q <= ST_NO_CORE;
    end
  end

  // Answer the ingress
  always_comb begin
    disp_ingr_rsp_valid  = 1'b0;
    disp_ingr_rsp_status = ST_OK;
    if (adm_line_q && adm_state_q == ADM_LOOKUP_RSP && adm_lookup_status != ST_OK) begin
      disp_ingr_rsp_valid  = 1'b1;
      disp_ingr_rsp_status = adm_lookup_status;
    end else if (adm_line_q && adm_state_q == ADM_PLACE) begin
      if (adm_place) begin
        disp_ingr_rsp_valid = 1'b1;
      end else if (adm_line_abort) begin
        disp_ingr_rsp_valid  = 1'b1;
        disp_ingr_rsp_status = ST_ABORTED;
      end else if (adm_line_no_core) begin
        disp_ingr_rsp_valid  = 1'b1;
        disp_ingr_rsp_status = ST_NO_CORE;
      end
    end
  end

  assign disp_ingr_rsp_code   = adm_code_q;
  assign disp_ingr_rsp_core   = CORE_W'(adm_buf >> 1);
  assign disp_ingr_rsp_buffer = CHAN_SEL_W'(adm_buf[0]);

  // Take the code snapshot with the buffer
  assign disp_code_job_start = adm_place;
  assign disp_code_job_id    = adm_code_q.code_id;
  assign disp_code_job_gen   = adm_code_q.generation;

  // Memory frames
  crn_mem_src u_mem_src (
      .clk                 (clk),
      .rst_n               (rst_n),
      .disp_mem_valid      (mem_enqueue),
      .mem_disp_ready      (mem_ready),
      .disp_mem_core       (CORE_W'(adm_buf >> 1)),
      .disp_mem_buffer     (CHAN_SEL_W'(adm_buf[0])),
      .disp_mem_addr       (adm_job_q.desc.addr_in[AXI_ADDR_W-1:0]),
      .disp_mem_n_b        (adm_code_q.n_b),
      .disp_mem_z          (adm_code_q.z),
      .mem_dma_rd_req_valid(disp_dma_rd_req_valid),
      .dma_mem_rd_req_ready(dma_disp_rd_req_ready),
      .mem_dma_rd_req      (disp_dma_rd_req),
      .dma_mem_rd_valid    (dma_disp_rd_valid),
      .mem_dma_rd_ready    (disp_dma_rd_ready),
      .dma_mem_rd_data     (dma_disp_rd_data),
      .mem_load_valid      (mem_load_valid),
      .load_mem_ready      (mem_load_ready),
      .mem_load_beat       (mem_load_beat),
      .mem_disp_done       (mem_done),
      .mem_disp_done_core  (mem_done_core),
      .mem_disp_done_buffer(mem_done_buffer),
      .mem_disp_done_error (mem_done_error)
  );

  // Arbitrate the load bus per beat
  always_comb begin
    load_pick_line = 1'b0;
    load_pick_mem  = 1'b0;
    if (ingr_disp_load_valid && mem_load_valid) begin
      load_pick_line = load_last_mem_q;
      load_pick_mem  = !load_last_mem_q;
    end else begin
      load_pick_line = ingr_disp_load_valid;
      load_pick_mem  = mem_load_valid;
    end
  end

  assign disp_ingr_load_ready = load_pick_line;
  assign mem_load_ready = load_pick_mem;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q    <= 1'b0;
      load_last_mem_q <= 1'b0;
    end else begin
      load_valid_q <= load_pick_line || load_pick_mem;
      if (load_pick_line || load_pick_mem) load_last_mem_q <= load_pick_mem;
    end
  end

  always_ff @(posedge clk) begin
    if (load_pick_line) load_beat_q <= ingr_disp_load_beat;
    else if (load_pick_mem) load_beat_q <= mem_load_beat;
  end

  // Mark a frame loaded once its last beat has left the bus register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_done_q    <= 1'b0;
      line_loaded_q <= 1'b0;
      line_loaded_error_q <= 1'b0;
    end else begin
      mem_done_q    <= mem_done;
      line_loaded_q <= ingr_disp_loaded;
      line_loaded_error_q <= ingr_disp_loaded_error;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_done) begin
      mem_done_core_q   <= mem_done_core;
      mem_done_buffer_q <= mem_done_buffer;
      mem_done_error_q  <= mem_done_error;
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_load_valid
    assign disp_core_load_valid[c] = load_valid_q && load_beat_q.core == CORE_W'(c);
  end
  assign disp_core_load_beat = load_beat_q;

  // Start a loaded frame on an idle core, the older frame first
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_start
    logic [1:0] startable;
    for (genvar b = 0; b < CHAN_BUFS; b++) begin : g_startable
      assign startable[b] = buf_state_q[2*c+b] == BUF_LOADED &&
          !ring_aborting[buf_job_q[2*c+b].ring];
    end
    assign core_start_buf[c] = (startable == 2'b11) ? core_older_q[c] : startable[1];
    assign core_start[c] = core_disp_start_ready[c] && startable != '0;
    assign disp_core_start_valid[c] = core_start[c];

    always_comb begin
      disp_core_job[c]            = '0;
      disp_core_job[c].rob_index  = buf_rob_index_q[2*c+core_start_buf[c]];
      disp_core_job[c].buffer     = CHAN_SEL_W'(core_start_buf[c]);
      disp_core_job[c].max_iter   = buf_job_q[2*c+core_start_buf[c]].desc.ctrl.max_iter;
      disp_core_job[c].early_term = buf_job_q[2*c+core_start_buf[c]].desc.ctrl.early_term;
      disp_core_job[c].code       = buf_code_q[2*c+core_start_buf[c]];
    end

    // Stop a decode on abort or watchdog expiry, unless it finishes now
    assign core_kill_abort[c] = buf_state_q[2*c+core_running_buf_q[c]] == BUF_DECODING &&
        ring_aborting[buf_job_q[2*c+core_running_buf_q[c]].ring] && !core_disp_done_valid[c];
    assign core_kill_wdog[c] = core_wdog_expired[c] && !core_disp_done_valid[c] &&
        !core_kill_abort[c];
    assign disp_core_kill[c] = core_kill_abort[c] || core_kill_wdog[c];

    crn_watchdog u_watchdog (
        .clk              (clk),
        .rst_n            (rst_n),
        .disp_wdog_start  (core_start[c]),
        .disp_wdog_stop   (core_disp_done_valid[c] || core_kill_abort[c]),
        .regs_wdog_limit  (regs_disp_watchdog),
        .wdog_disp_expired(core_wdog_expired[c])
    );

    // Count faults of the core itself
    assign core_fault_event[c] = core_kill_wdog[c] ||
        (core_disp_done_valid[c] && core_disp_result[c].fault && !core_disp_result[c].code_ecc) ||
        (core_disp_unld_done[c] && core_disp_unld_fault[c]);
    assign core_limit_hit[c] = core_fault_event[c] && regs_disp_fault_limit != '0 &&
        core_faults_q[c] != 8'hFF && core_faults_q[c] + 1'b1 >= regs_disp_fault_limit;
  end

  // Buffer state machines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < BUFS; k++) buf_state_q[k] <= BUF_FREE;
      buf_rec_pending_q <= '0;
      core_older_q <= '0;
      core_running_buf_q <= '0;
    end else begin
      for (int k = 0; k < BUFS; k++) begin
        if (rec_load && rec_buf_pick[k]) buf_rec_pending_q[k] <= 1'b0;
        case (buf_state_q[k])
          BUF_LOADING: begin
            if (buf_release[k]) begin
              buf_state_q[k] <= BUF_FREE;
            end else if (mem_done_q && mem_done_core_q == CORE_W'(k / 2) &&
                mem_done_buffer_q == CHAN_SEL_W'(k % 2)) begin
              if (mem_done_error_q) begin
                buf_state_q[k]       <= BUF_RETAINED;
                buf_rec_pending_q[k] <= 1'b1;
                buf_rec_status_q[k]  <= ST_DMA_READ_ERROR;
              end else begin
                buf_state_q[k] <= BUF_LOADED;
                core_older_q[k/2] <= (buf_state_q[k^1] == BUF_LOADED) ? 1'((k ^ 1) % 2) : 1'(k % 2);
              end
            end else if (line_loaded_q && line_buf_q == BUF_W'(k) && line_loaded_error_q) begin
              buf_state_q[k]       <= BUF_RETAINED;
              buf_rec_pending_q[k] <= 1'b1;
              buf_rec_status_q[k]  <= ST_DMA_READ_ERROR;
            end else if (line_loaded_q && line_buf_q == BUF_W'(k)) begin
              buf_state_q[k] <= BUF_LOADED;
              core_older_q[k/2] <= (buf_state_q[k^1] == BUF_LOADED) ? 1'((k ^ 1) % 2) : 1'(k % 2);
            end
          end
          BUF_LOADED: begin
            if (core_start[k/2] && core_start_buf[k/2] == 1'(k % 2)) begin
              buf_state_q[k] <= BUF_DECODING;
              core_running_buf_q[k/2] <= 1'(k % 2);
            end else if (ring_aborting[buf_job_q[k].ring]) begin
              buf_state_q[k]       <= BUF_RETAINED;
              buf_rec_pending_q[k] <= 1'b1;
              buf_rec_status_q[k]  <= ST_ABORTED;
            end
          end
          BUF_DECODING: begin
            if (core_disp_done_valid[k/2]) begin
              if (core_disp_result[k/2].fault) begin
                buf_state_q[k] <= BUF_RETAINED;
                buf_rec_pending_q[k] <= 1'b1;
                buf_rec_status_q[k]  <= core_disp_result[k/2].code_ecc ? ST_CODE_ECC_ERROR :
                    ST_CORE_FAULT;
              end else begin
                buf_state_q[k] <= BUF_UNLOAD_WAIT;
              end
            end else if (disp_core_kill[k/2]) begin
              buf_state_q[k]       <= BUF_RETAINED;
              buf_rec_pending_q[k] <= 1'b1;
              buf_rec_status_q[k]  <= core_kill_abort[k/2] ? ST_ABORTED : ST_CORE_FAULT;
            end
          end
          BUF_UNLOAD_WAIT: begin
            if (unld_valid_q && unld_disp_ready && unld_buf_q == BUF_W'(k)) begin
              buf_state_q[k] <= BUF_UNLOADING;
            end
          end
          BUF_UNLOADING, BUF_RETAINED: begin
            if (buf_release[k]) buf_state_q[k] <= BUF_FREE;
          end
          default: begin
            if (adm_place && adm_buf == BUF_W'(k)) buf_state_q[k] <= BUF_LOADING;
          end
        endcase
      end
    end
  end

  // Job held by each buffer
  always_ff @(posedge clk) begin
    if (adm_place) begin
      buf_rob_index_q[adm_buf] <= {adm_job_q.ring, adm_job_q.slot};
      buf_job_q[adm_buf]       <= adm_job_q;
      buf_code_q[adm_buf]      <= adm_code_q;
    end
  end

  always_ff @(posedge clk) begin
    if (adm_place && adm_line_q) line_buf_q <= adm_buf;
  end

  // Write records of jobs that end here, admission first
  always_comb begin
    rec_buf_pick = '0;
    for (int k = BUFS - 1; k >= 0; k--) begin
      if (buf_rec_pending_q[k]) rec_buf_pick = BUFS'(1) << k;
    end
  end

  assign adm_rec_offer = adm_state_q == ADM_RECORD;
  assign rec_load = (!rec_valid_q || rob_disp_ready) && (adm_rec_offer || rec_buf_pick != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
    end else begin
      if (rec_load) rec_valid_q <= 1'b1;
      else if (rob_disp_ready) rec_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_load) begin
      if (adm_rec_offer) begin
        rec_index_q <= {adm_job_q.ring, adm_job_q.slot};
        rec_q       <= plain_record(adm_job_q, adm_status_q, '0, '0);
      end else begin
        for (int k = 0; k < BUFS; k++) begin
          if (rec_buf_pick[k]) begin
            rec_index_q <= buf_rob_index_q[k];
            rec_q <= plain_record(
                buf_job_q[k], buf_rec_status_q[k], buf_code_q[k].generation, CORE_W'(k / 2)
            );
          end
        end
      end
    end
  end

  assign disp_rob_valid = rec_valid_q;
  assign disp_rob_index = rec_index_q;
  assign disp_rob_rec   = rec_q;

  // Request unloads, one at a time in core rotation
  for (genvar k = 0; k < BUFS; k++) begin : g_unld_wait
    assign unld_wait[k] = buf_state_q[k] == BUF_UNLOAD_WAIT;
  end

  always_comb begin
    logic [NUM_CORES-1:0] core_waiting;
    logic [NUM_CORES-1:0] core_pick;
    for (int c = 0; c < NUM_CORES; c++) core_waiting[c] = unld_wait[2*c] || unld_wait[2*c+1];
    core_pick = pick_core(core_waiting, unld_rotate_q);
    unld_pick = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_pick[c]) begin
        if (unld_wait[2*c]) unld_pick[2*c] = 1'b1;
        else unld_pick[2*c+1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unld_valid_q  <= 1'b0;
      unld_rotate_q <= '1;
    end else begin
      if (!unld_valid_q && unld_pick != '0) begin
        unld_valid_q <= 1'b1;
      end else if (unld_valid_q && unld_disp_ready) begin
        unld_valid_q <= 1'b0;
        unld_rotate_q <= ~((NUM_CORES'(1) << unld_job_q.core) |
                           ((NUM_CORES'(1) << unld_job_q.core) - 1'b1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!unld_valid_q) begin
      for (int k = 0; k < BUFS; k++) begin
        if (unld_pick[k]) begin
          unld_buf_q           <= BUF_W'(k);
          unld_job_q.core      <= CORE_W'(k / 2);
          unld_job_q.rob_index <= buf_rob_index_q[k];
          unld_job_q.retried   <= 1'b0;
          unld_job_q.job       <= buf_job_q[k];
          unld_job_q.code      <= buf_code_q[k];
          unld_job_q.result    <= core_disp_result[k/2];
        end
      end
    end
  end

  assign disp_unld_valid = unld_valid_q;
  assign disp_unld_job   = unld_job_q;

  // Service state and fault counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_in_service_q <= '1;
      core_faults_q     <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_fault_event[c] && core_faults_q[c] != 8'hFF) begin
          core_faults_q[c] <= core_faults_q[c] + 1'b1;
        end
        if (regs_disp_core_remove[c] || core_limit_hit[c]) begin
          core_in_service_q[c] <= 1'b0;
        end else if (regs_disp_core_return[c]) begin
          core_in_service_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    disp_regs_in_service   = '0;
    disp_regs_busy         = '0;
    disp_regs_fault_counts = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      disp_regs_in_service[c] = core_in_service_q[c];
      disp_regs_busy[c] = !core_disp_start_ready[c];
      disp_regs_fault_counts[8*c+:8] = core_faults_q[c];
    end
  end

  assign disp_regs_core_left = (core_limit_hit & core_in_service_q) != '0;
  assign disp_stats_fault = core_fault_event;

  // Log core faults, lower core first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_pending_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_fault_event[c]) log_pending_q[c] <= 1'b1;
        else if (log_pick[c] && log_disp_ready) log_pending_q[c] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_fault_event[c]) begin
        log_event_q[c].core       <= CORE_W'(c);
        log_event_q[c].ring       <= buf_job_q[2*c+core_running_buf_q[c]].ring;
        log_event_q[c].desc_index <= buf_job_q[2*c+core_running_buf_q[c]].desc_index;
        if (core_kill_wdog[c]) begin
          log_event_q[c].kind   <= FK_WATCHDOG;
          log_event_q[c].source <= MEM_ACC;
          log_event_q[c].addr   <= '0;
        end else if (core_disp_done_valid[c]) begin
          log_event_q[c].kind   <= FK_PARITY;
          log_event_q[c].source <= core_disp_result[c].fault_mem;
          log_event_q[c].addr   <= core_disp_result[c].fault_addr;
        end else begin
          log_event_q[c].kind   <= FK_PARITY;
          log_event_q[c].source <= core_disp_unld_mem[c];
          log_event_q[c].addr   <= core_disp_unld_addr[c];
        end
      end
    end
  end

  always_comb begin
    log_pick = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (log_pending_q[c]) log_pick = NUM_CORES'(1) << c;
    end
    disp_log_event = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (log_pick[c]) disp_log_event = log_event_q[c];
    end
  end

  assign disp_log_valid = log_pending_q != '0;

endmodule
