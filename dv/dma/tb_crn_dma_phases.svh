// DMA testbench ECC and first-copy phases

// Return buffer flips
task automatic phase_buffer_flips();
  int base;
  int done_before;
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_ADDR_W-1:0] slverr_base;
  logic [AXI_ADDR_W-1:0] slverr_limit;
  int cycles;
  $display("Phase 4: return buffer flips");
  u_mem.latency_max = 20;
  hold_client0 = 1;
  base = int'(u_rd.g_client[0].buf_wr_ptr);
  done_before = rd_requests_done[0];
  addr = RD_REGION + 48'h2_0000;
  for (int k = 0; k < BURST_BEATS; k++) begin
    rd_expect_t entry;
    entry.addr  = addr + AXI_ADDR_W'(k * BEAT_BYTES);
    entry.last  = k == BURST_BEATS - 1;
    entry.error = k == 9;
    entry.ecc   = k == 9;
    rd_expect[0].push_back(entry);
  end
  cl_dma_rd_req_valid[0] = 1'b1;
  cl_dma_rd_req[0].addr  = addr;
  cl_dma_rd_req[0].beats = BEATS_W'(BURST_BEATS);
  while (!dma_cl_rd_req_ready[0]) @(negedge clk);
  @(negedge clk);
  cl_dma_rd_req_valid[0] = 1'b0;
  repeat (100) @(negedge clk);
  flip_buffer_bit(0, (base + 8) % 64, 3);
  flip_buffer_bit(0, (base + 9) % 64, 70);
  flip_buffer_bit(0, (base + 9) % 64, 66);
  hold_client0 = 0;
  cycles = 0;
  while (rd_requests_done[0] == done_before && cycles < 1000) begin
    @(negedge clk);
    cycles++;
  end
  repeat (10) @(negedge clk);
  report("buffer_ecc",
         rd_requests_done[0] == done_before + 1 && rd_error_mismatch == 0 &&
         rd_data_errors == 0 && log_corrected == 1 && log_uncorr == 1 && log_other == 0,
         $sformatf(
         "%0d corrected and %0d uncorrectable events logged, %0d other",
         log_corrected,
         log_uncorr,
         log_other
         ));

  // A double flip in a burst that also got SLVERR is a bus error, not a RAM error
  slverr_base = u_mem.slverr_base;
  slverr_limit = u_mem.slverr_limit;
  u_mem.slverr_base = RD_SLVERR_BASE;
  u_mem.slverr_limit = RD_SLVERR_BASE + ERR_SIZE;
  hold_client0 = 1;
  base = int'(u_rd.g_client[0].buf_wr_ptr);
  done_before = rd_requests_done[0];
  for (int k = 0; k < 8; k++) begin
    rd_expect_t entry;
    entry.addr  = RD_SLVERR_BASE + AXI_ADDR_W'(k * BEAT_BYTES);
    entry.last  = k == 7;
    entry.error = 1'b1;
    entry.ecc   = 1'b0;
    rd_expect[0].push_back(entry);
  end
  cl_dma_rd_req_valid[0] = 1'b1;
  cl_dma_rd_req[0].addr  = RD_SLVERR_BASE;
  cl_dma_rd_req[0].beats = BEATS_W'(8);
  while (!dma_cl_rd_req_ready[0]) @(negedge clk);
  @(negedge clk);
  cl_dma_rd_req_valid[0] = 1'b0;
  repeat (100) @(negedge clk);
  flip_buffer_bit(0, (base + 3) % 64, 130);
  flip_buffer_bit(0, (base + 3) % 64, 140);
  hold_client0 = 0;
  cycles = 0;
  while (rd_requests_done[0] == done_before && cycles < 1000) begin
    @(negedge clk);
    cycles++;
  end
  repeat (10) @(negedge clk);
  u_mem.slverr_base = slverr_base;
  u_mem.slverr_limit = slverr_limit;
  report("buffer_ecc_bus_error",
         rd_requests_done[0] == done_before + 1 && rd_error_mismatch == 0 &&
         rd_data_errors == 0 && log_uncorr == 2 && log_other == 0,
         $sformatf("%0d uncorrectable events logged, %0d other", log_uncorr, log_other));
endtask

// Write staging flips
task automatic phase_stage_flips();
  int base_single;
  int base_double;
  int done_before;
  logic [AXI_ADDR_W-1:0] addr_single;
  logic [AXI_ADDR_W-1:0] addr_double;
  logic [AXI_ADDR_W-1:0] addr_clean;
  int cycles;
  $display("Phase 5: write staging flips");
  u_mem.latency_max = 20;
  done_before = wr_requests_done;
  wr_requests_posted += 3;
  addr_single = WR_REGION + 48'h6_0000;
  addr_double = WR_REGION + 48'h6_1000;
  addr_clean  = WR_REGION + 48'h6_2000;

  // Client 1 stages six of eight beats for each flipped request, client 0 writes alongside
  stage_write(1, addr_single, 8, 6, 1'b0, base_single);
  repeat (20) @(negedge clk);
  flip_stage_bit(1, (base_single + 2) % 64, 3);
  fork
    send_beats(1, addr_single, 6, 8);
    begin
      int unused_base;
      stage_write(0, addr_clean, 8, 8, 1'b0, unused_base);
    end
  join
  stage_write(1, addr_double, 8, 6, 1'b1, base_double);
  repeat (20) @(negedge clk);
  flip_stage_bit(1, (base_double + 4) % 64, 75);
  flip_stage_bit(1, (base_double + 4) % 64, 80);
  send_beats(1, addr_double, 6, 8);
  cycles = 0;
  while (wr_requests_done < done_before + 3 && cycles < 2000) begin
    @(negedge clk);
    cycles++;
  end
  repeat (10) @(negedge clk);
  report("stage_ecc",
         wr_requests_done == done_before + 3 && wr_rsp_mismatch == 0 &&
         wr_ecc_mismatch == 0 && wr_data_errors == 0 && wr_ecc_responses == 1 &&
         wr_log_corrected == 1 && wr_log_uncorr == 1 && wr_log_other == 0 && log_lost == 0,
         $sformatf(
         "%0d corrected and %0d uncorrectable events logged, %0d other, %0d ECC responses",
         wr_log_corrected,
         wr_log_uncorr,
         wr_log_other,
         wr_ecc_responses
         ));
endtask

// First-copy priority and reserved read slots
task automatic phase_copy_priority();
  bit ok;
  longint req_cycle[2];
  int first_ar[2];
  int last_ar[2];
  int widest_gap[2];
  int ar_count[2];
  int frame_between[2];
  int others_between[2];
  int round_others_max[2];
  int round_total_max[2];
  int cycles;
  $display("Phase 6: first-copy priority and reserved read slots");
  u_mem.ready_percent = 100;
  u_mem.valid_percent = 100;
  u_mem.whole_bursts = 1'b1;
  foreach (ready_mode[c]) ready_mode[c] = 1;
  for (int round = 0; round < 2; round++) begin
    u_mem.latency_min = round == 0 ? 20 : 200;
    u_mem.latency_max = u_mem.latency_min;
    others_max = 0;
    total_max = 0;
    frame_ar_in_split = 0;
    other_ar_in_split = 0;
    copy_ar_cycles.delete();
    stream_stop = 0;
    fork
      stream_reads(int'(RD_DESC), RD_REGION + 48'h6_0000, 1, 0);
      stream_reads(int'(RD_FRAME), RD_REGION + 48'h8_0000, round == 0 ? 1 : 128, 0);
      stream_reads(int'(RD_PAYLOAD), RD_REGION + 48'hA_0000, round == 0 ? 1 : 4, 0);
      begin
        repeat (150) @(negedge clk);
        post_read(int'(RD_ARQ), RD_REGION + 48'hC_0000, 256);
        req_cycle[round] = cyc;
        @(negedge clk);
        split_watch = 1'b1;
        cycles = 0;
        while (copy_ar_cycles.size() < 16 && cycles < 400) begin
          @(negedge clk);
          cycles++;
        end
        split_watch = 1'b0;
        stream_stop = 1'b1;
      end
    join
    drain_reads(20000, ok);
    ar_count[round] = copy_ar_cycles.size();
    first_ar[round] = ar_count[round] > 0 ? int'(copy_ar_cycles[0] - req_cycle[round]) : -1;
    last_ar[round] = ar_count[round] > 0 ? int'(copy_ar_cycles[$] - req_cycle[round]) : -1;
    widest_gap[round] = 0;
    for (int k = 1; k < ar_count[round]; k++)
      if (int'(copy_ar_cycles[k] - copy_ar_cycles[k-1]) > widest_gap[round])
        widest_gap[round] = int'(copy_ar_cycles[k] - copy_ar_cycles[k-1]);
    frame_between[round] = frame_ar_in_split;
    others_between[round] = other_ar_in_split;
    round_others_max[round] = others_max;
    round_total_max[round] = total_max;
    if (!ok) $display("ERROR round %0d of phase 6 did not drain", round);
    rd_data_errors += ok ? 0 : 1;
  end
  report("copy_priority",
         ar_count[0] == 16 && first_ar[0] <= 4 && widest_gap[0] == 2 &&
         frame_between[0] == 0 && others_between[0] >= 8,
         $sformatf(
         "%0d first-copy bursts issued %0d to %0d cycles after the request, at most %0d cycles apart, with %0d descriptor and payload bursts and %0d frame bursts between them",
         ar_count[0],
         first_ar[0],
         last_ar[0],
         widest_gap[0],
         others_between[0],
         frame_between[0]
         ));
  report("read_reserve",
         round_others_max[1] == AXI_RD_OUTSTANDING / 2 &&
         round_total_max[1] == AXI_RD_OUTSTANDING && ar_count[1] == 16 && last_ar[1] <= 40 &&
         frame_between[1] == 0,
         $sformatf(
         "at most %0d bursts of the other clients in flight (%0d slots kept for first copies), %0d in all; a first copy beside them issued its %0d bursts %0d to %0d cycles after its request",
         round_others_max[1],
         AXI_RD_OUTSTANDING - round_others_max[1],
         round_total_max[1],
         ar_count[1],
         first_ar[1],
         last_ar[1]
         ));
endtask

// First copies at line rate beside frame reads
task automatic phase_copy_line_rate();
  bit ok;
  longint start_cycle;
  int frame_beats_before;
  int frame_ar_before;
  real frame_rate;
  $display("Phase 7: first copies at line rate beside frame reads");
  u_mem.latency_min = 200;
  u_mem.latency_max = 200;
  u_mem.ready_percent = 100;
  u_mem.valid_percent = 100;
  u_mem.whole_bursts = 1'b1;
  foreach (ready_mode[c]) ready_mode[c] = 1;
  ready_mode[RD_ARQ] = 2;
  line_late = 0;
  line_early = 0;
  copy_latency_worst = 0;
  frame_max = 0;
  stream_stop = 0;
  fork
    stream_reads(int'(RD_FRAME), RD_REGION + 48'h8_0000, 256, 0);
    stream_reads(int'(RD_DESC), RD_REGION + 48'h6_0000, 2, 150);
    begin
      repeat (400) @(negedge clk);
      start_cycle = cyc;
      frame_beats_before = beats_taken[RD_FRAME];
      frame_ar_before = frame_ar_beside_copy;
      for (int f = 0; f < COPY_FRAMES; f++) begin
        // Back to back: the next frame starts when the line has taken the last column
        while (line_on) @(negedge clk);
        copy_first_ar = -1;
        copy_first_r = -1;
        line_first_taken = -1;
        line_req = cyc;
        line_next = cyc;
        line_cols = 128;
        line_col = 0;
        line_half = 0;
        line_on = 1'b1;
        // Every other first copy starts inside a page, so that it splits into 17 bursts
        post_read(int'(RD_ARQ), RD_REGION + 48'hC_0000 + AXI_ADDR_W'(f * 48'h4000) +
                  AXI_ADDR_W'((f % 2) * 48'h100), 256);
      end
      while (line_on) @(negedge clk);
      stream_stop = 1'b1;
    end
  join
  frame_rate = real'(beats_taken[RD_FRAME] - frame_beats_before) / real'(cyc - start_cycle);
  drain_reads(20000, ok);
  report("copy_line_rate", ok && line_late == 0, $sformatf(
         "%0d combined frames, %0d stall cycles after the first L + 16 (target none), %0d before, worst first-copy burst latency %0d cycles, frame reads %0.2f beats a cycle beside them",
         COPY_FRAMES,
         line_late,
         line_early,
         copy_latency_worst,
         frame_rate
         ));
  report("frame_cap",
         frame_over_cap == 0 && frame_ar_beside_copy > frame_ar_before && frame_max == 8,
         $sformatf(
         "%0d frame bursts issued beside first copies in flight, %0d of them beside another frame burst, at most %0d frame bursts in flight",
         frame_ar_beside_copy,
         frame_over_cap,
         frame_max
         ));
endtask
