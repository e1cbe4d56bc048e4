// Dispatcher checker

module crn_dispatch_chk
  import crn_pkg::*;
#(
    parameter int NUM_CORES = 4,
    localparam int BUFS = NUM_CORES * CHAN_BUFS
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic         [      BUFS-1:0][           2:0] buf_state_q,
    input logic         [      BUFS-1:0][ROB_ADDR_W-1:0] buf_rob_index_q,
    input job_t         [      BUFS-1:0]                 buf_job_q,
    input logic         [ NUM_RINGS-1:0]                 ring_desc_valid,
    input logic         [ NUM_RINGS-1:0]                 disp_ring_pop,
    input logic         [ NUM_RINGS-1:0]                 disp_rob_alloc,
    input logic         [ NUM_RINGS-1:0]                 rob_free,
    input logic         [ NUM_RINGS-1:0]                 ring_accepting,
    input logic         [ NUM_RINGS-1:0]                 ring_aborting,
    input logic         [ NUM_CORES-1:0]                 disp_core_load_valid,
    input load_beat_t                                    disp_core_load_beat,
    input logic         [ NUM_CORES-1:0]                 disp_core_start_valid,
    input logic         [ NUM_CORES-1:0]                 core_disp_start_ready,
    input core_job_t    [ NUM_CORES-1:0]                 disp_core_job,
    input logic                                          disp_unld_valid,
    input logic                                          unld_disp_ready,
    input unld_job_t                                     disp_unld_job,
    input logic                                          disp_rob_valid,
    input logic                                          rob_disp_ready,
    input logic         [ROB_ADDR_W-1:0]                 disp_rob_index,
    input cpl_rec_t                                      disp_rob_rec,
    input logic                                          disp_log_valid,
    input logic                                          log_disp_ready,
    input fault_event_t                                  disp_log_event
);

  // Buffer states as encoded by the dispatcher
  localparam logic [2:0] BUF_FREE = 3'd0;
  localparam logic [2:0] BUF_LOADING = 3'd1;
  localparam logic [2:0] BUF_LOADED = 3'd2;
  localparam logic [2:0] BUF_DECODING = 3'd3;

  // Descriptors consumed only when posted and with a reorder entry
  assert property (@(posedge clk) disable iff (!rst_n) disp_rob_alloc == disp_ring_pop)
  else $error("descriptor consumed without its reorder entry");

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    assert property (@(posedge clk) disable iff (!rst_n)
        disp_ring_pop[r] |-> ring_desc_valid[r] && rob_free[r] && ring_accepting[r])
    else $error("ring %0d descriptor consumed while not allowed", r);
  end

  // Load beats go only to a loading buffer
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(disp_core_load_valid))
  else $error("load beat to two cores");

  assert property (@(posedge clk) disable iff (!rst_n)
      disp_core_load_valid != '0 |->
      buf_state_q[2*disp_core_load_beat.core+disp_core_load_beat.buffer] == BUF_LOADING)
  else $error("load beat into a buffer that is not loading");

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [1:0] loaded_idle;
    for (genvar b = 0; b < CHAN_BUFS; b++) begin : g_buf
      assign loaded_idle[b] = buf_state_q[2*c+b] == BUF_LOADED &&
          !ring_aborting[buf_job_q[2*c+b].ring];
    end

    // A loaded frame starts in the cycle its core is idle
    assert property (@(posedge clk) disable iff (!rst_n)
        core_disp_start_ready[c] && loaded_idle != '0 |-> disp_core_start_valid[c])
    else $error("core %0d idle with a loaded frame that does not start", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        disp_core_start_valid[c] |-> core_disp_start_ready[c] &&
        buf_state_q[2*c+disp_core_job[c].buffer] == BUF_LOADED &&
        disp_core_job[c].rob_index == buf_rob_index_q[2*c+disp_core_job[c].buffer])
    else $error("core %0d started on a buffer that is not loaded", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        !(buf_state_q[2*c] == BUF_DECODING && buf_state_q[2*c+1] == BUF_DECODING))
    else $error("core %0d decodes two buffers", c);
  end

  // Every job holds its own reorder entry
  for (genvar k = 0; k < BUFS; k++) begin : g_unique
    for (genvar j = k + 1; j < BUFS; j++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n)
          buf_state_q[k] != BUF_FREE && buf_state_q[j] != BUF_FREE |->
          buf_rob_index_q[k] != buf_rob_index_q[j])
      else $error("buffers %0d and %0d hold the same job", k, j);
    end
  end

  // Offers held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_unld_valid && !unld_disp_ready |=> disp_unld_valid && $stable(
      disp_unld_job
  ))
  else $error("unload request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      disp_rob_valid && !rob_disp_ready |=> disp_rob_valid && $stable(
      disp_rob_index
  ) && $stable(
      disp_rob_rec
  ))
  else $error("record changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      disp_log_valid && !log_disp_ready |=> disp_log_valid)
  else $error("fault event dropped before it was taken");

  logic unused;
  assign unused = ^{disp_log_event, disp_core_load_beat.word, disp_core_load_beat.col, disp_core_load_beat.last};

endmodule

bind crn_dispatch crn_dispatch_chk #(
    .NUM_CORES(NUM_CORES)
) u_dispatch_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .buf_state_q          (buf_state_q),
    .buf_rob_index_q      (buf_rob_index_q),
    .buf_job_q            (buf_job_q),
    .ring_desc_valid      (ring_desc_valid),
    .disp_ring_pop        (disp_ring_pop),
    .disp_rob_alloc       (disp_rob_alloc),
    .rob_free             (rob_free),
    .ring_accepting       (ring_accepting),
    .ring_aborting        (ring_aborting),
    .disp_core_load_valid (disp_core_load_valid),
    .disp_core_load_beat  (disp_core_load_beat),
    .disp_core_start_valid(disp_core_start_valid),
    .core_disp_start_ready(core_disp_start_ready),
    .disp_core_job        (disp_core_job),
    .disp_unld_valid      (disp_unld_valid),
    .unld_disp_ready      (unld_disp_ready),
    .disp_unld_job        (disp_unld_job),
    .disp_rob_valid       (disp_rob_valid),
    .rob_disp_ready       (rob_disp_ready),
    .disp_rob_index       (disp_rob_index),
    .disp_rob_rec         (disp_rob_rec),
    .disp_log_valid       (disp_log_valid),
    .log_disp_ready       (log_disp_ready),
    .disp_log_event       (disp_log_event)
);
