// Unload unit checker

module crn_unload_chk
  import crn_pkg::*;
#(
    parameter int NUM_CORES = NUM_CORES_MAX
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  disp_unld_valid,
    input logic                                  unld_disp_ready,
    input unld_job_t                             disp_unld_job,
    input logic      [ NUM_CORES-1:0]            unld_core_start,
    input logic      [ NUM_CORES-1:0]            core_unld_valid,
    input logic      [ NUM_CORES-1:0]            unld_core_ready,
    input logic      [ NUM_CORES-1:0][COL_W-1:0] core_unld_col,
    input logic      [ NUM_CORES-1:0]            unld_core_release,
    input logic                                  unld_dma_wr_req_valid,
    input logic                                  dma_unld_wr_req_ready,
    input dma_req_t                              unld_dma_wr_req,
    input logic                                  unld_dma_wr_valid,
    input logic                                  dma_unld_wr_ready,
    input logic      [AXI_DATA_W-1:0]            unld_dma_wr_data,
    input logic                                  unld_rob_valid,
    input logic      [ROB_ADDR_W-1:0]            unld_rob_index,
    input cpl_rec_t                              unld_rob_rec,
    input logic                                  rob_unld_ready,
    input logic                                  unld_disp_done,
    input logic                                  disp_unld_kill,
    input logic                                  unld_disp_kill_ready,
    input logic      [    CORE_W-1:0]            disp_unld_kill_core,
    input logic      [CHAN_SEL_W-1:0]            disp_unld_kill_buffer,
    input logic                                  unld_disp_killed,
    input logic      [    CORE_W-1:0]            unld_disp_killed_core,
    input logic      [CHAN_SEL_W-1:0]            unld_disp_killed_buffer
);

  // Quiet in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !unld_disp_ready && unld_core_start == '0 &&
    unld_core_ready == '0 && !unld_dma_wr_req_valid && !unld_dma_wr_valid && !unld_rob_valid &&
    !unld_disp_done && unld_core_release == '0);

  // One core at a time
  one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unld_core_start));

  one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unld_core_ready));

  one_release :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unld_core_release));

  // Handshakes hold their payload
  job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_unld_valid && !unld_disp_ready |=> disp_unld_valid && $stable(
      disp_unld_job
  ));

  req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    unld_dma_wr_req_valid && !dma_unld_wr_req_ready |=>
      unld_dma_wr_req_valid && $stable(
      unld_dma_wr_req
  ));

  beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    unld_dma_wr_valid && !dma_unld_wr_ready |=> unld_dma_wr_valid && $stable(
      unld_dma_wr_data
  ));

  record_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    unld_rob_valid && !rob_unld_ready |=>
      unld_rob_valid && $stable(
      unld_rob_rec
  ) && $stable(
      unld_rob_index
  ));

  done_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    unld_disp_done |-> unld_rob_valid && rob_unld_ready && unld_core_release != '0);

  // A kill ends only the job it names, which then writes no record and gives its core back
  logic [    CORE_W-1:0] job_core_q;
  logic [CHAN_SEL_W-1:0] job_buffer_q;
  logic                  job_live_q;
  logic                  kill_hit;
  logic                  kill_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_live_q <= 1'b0;
    else if (disp_unld_valid && unld_disp_ready) job_live_q <= 1'b1;
    else if (unld_disp_done || unld_disp_killed) job_live_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (disp_unld_valid && unld_disp_ready) begin
      job_core_q   <= disp_unld_job.core;
      job_buffer_q <= disp_unld_job.buffer;
    end
  end

  assign kill_hit = disp_unld_kill && unld_disp_kill_ready && job_live_q && !kill_open_q &&
      !unld_disp_done && disp_unld_kill_core == job_core_q &&
      disp_unld_kill_buffer == job_buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_open_q <= 1'b0;
    else if (unld_disp_killed) kill_open_q <= 1'b0;
    else if (kill_hit) kill_open_q <= 1'b1;
  end

  killed_releases :
  assert property (@(posedge clk) disable iff (!rst_n)
    unld_disp_killed |-> unld_core_release != '0 && !unld_rob_valid && !unld_disp_done);

  killed_only_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) unld_disp_killed |-> kill_open_q);

  killed_names_job :
  assert property (@(posedge clk) disable iff (!rst_n) unld_disp_killed |->
    unld_disp_killed_core == job_core_q && unld_disp_killed_buffer == job_buffer_q);

  no_record_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_open_q |-> !unld_rob_valid);

  // The unit acts on a kill in the cycle after the offer
  no_column_on_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_hit |=> unld_core_ready == '0);

  // Columns arrive in order after each start, and a core is released only with no column offered
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [COL_W:0] col_expect_q;

    release_no_column :
    assert property (@(posedge clk) disable iff (!rst_n)
      unld_core_release[c] |-> !core_unld_valid[c] || unld_core_ready[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) col_expect_q <= '0;
      else if (unld_core_start[c]) col_expect_q <= '0;
      else if (core_unld_valid[c] && unld_core_ready[c]) col_expect_q <= col_expect_q + 1'b1;
    end

    col_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      core_unld_valid[c] && unld_core_ready[c] |-> (COL_W + 1)'(core_unld_col[c]) == col_expect_q);
  end

endmodule
