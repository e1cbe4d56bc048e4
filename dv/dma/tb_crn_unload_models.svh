// Unload testbench core and write client models

// Core model: stream the columns after every start pulse, hold an offered column until it is
// taken, and pulse done after the last column of each pass
bit col_held = 0;

always @(negedge clk) begin
  core_disp_unld_done  = '0;
  core_disp_unld_fault = '0;
  if (rst_n) begin
    col_held = core_unld_valid[core] && !col_taken;
    if (streaming && col_taken) begin
      col_next++;
      if (col_next == nb) begin
        streaming = 0;
        // A long sweep leaves room to kill inside it
        if (passes == 1) done_countdown = (kill_mode == KILL_SWEEP) ? 40 : $urandom_range(6);
        else done_countdown = $urandom_range(3);
      end
    end
    // A released core stops its unload
    if (stop_stream) begin
      streaming = 0;
      done_countdown = -1;
      stop_stream = 0;
    end
    col_taken = 0;
    if (start_seen) begin
      if (streaming) begin
        $display("ERROR start pulse while columns are streaming");
        case_errors++;
      end
      passes++;
      streaming = 1;
      col_next  = 0;
      if (passes == 1) start_cycle = cycle;
    end
    start_seen = 0;
    if (done_countdown == 0) begin
      core_disp_unld_done[core]  = 1'b1;
      core_disp_unld_fault[core] = fault != 0;
    end
    if (done_countdown >= 0) done_countdown--;
    if (!(col_held && streaming)) core_unld_valid = '0;
    if (streaming && !col_held && (full_rate || $urandom_range(9) != 0)) begin
      core_unld_valid[core] = 1'b1;
      core_unld_col[core]   = COL_W'(col_next);
      core_unld_dec[core]   = col_dec[col_next];
      core_unld_hard[core]  = col_hard[col_next];
      core_unld_erase[core] = col_erase[col_next];
    end
  end
end

// Write client model: delayed answers and random readies
always @(negedge clk) begin
  if (rst_n) begin
    // Queue an answer when a request's last beat is in
    if (answered < requests.size()) begin
      int need;
      need = 0;
      for (int r = 0; r <= answered; r++) need += int'(requests[r].beats);
      if (beats_seen.size() >= need) begin
        rsp_delay.push_back($urandom_range(60, 5));
        answered++;
      end
    end
    dma_unld_wr_rsp_valid = 1'b0;
    dma_unld_wr_rsp_error = 1'b0;
    if (rsp_delay.size() > 0) begin
      if (rsp_delay[0] == 0) begin
        void'(rsp_delay.pop_front());
        dma_unld_wr_rsp_valid = 1'b1;
        dma_unld_wr_rsp_error = (wr_error != 0) && (responses_sent == 0);
        responses_sent++;
      end else begin
        rsp_delay[0]--;
      end
    end
    dma_unld_wr_req_ready = $urandom_range(3) != 0;
    if (hold_write) begin
      dma_unld_wr_ready = 1'b0;
    end else if (slow_write) begin
      if (write_stall > 0) begin
        dma_unld_wr_ready = 1'b0;
        write_stall--;
      end else if ($urandom_range(3) == 0) begin
        dma_unld_wr_ready = 1'b0;
        write_stall = $urandom_range(24, 4);
      end else begin
        dma_unld_wr_ready = 1'b1;
      end
    end else begin
      dma_unld_wr_ready = full_rate || $urandom_range(5) != 0;
    end
    rob_unld_ready = $urandom_range(2) != 0;
    log_unld_ready = $urandom_range(1) != 0;
  end
end
