// ARQ combiner tests

// Every case, with gaps, back-pressure and random memory latency
task automatic test_merge();
  line_gap_percent   = 25;
  load_stall_percent = 30;
  foreach (cases[i]) run_frame(i, COPY_BASE + AXI_ADDR_W'(i % 4) * COPY_STRIDE, 1'b1, 1'b0);
endtask

// Use-case frame at line rate at each read latency: stalls only at the start, within the first read's latency
task automatic test_rate();
  int index;
  int latency;
  index = find_case(256, 128, 1'b1);
  if (index < 0) begin
    error("no Z=256, n_b=128 combined case in the vectors");
    return;
  end
  line_gap_percent    = 0;
  load_stall_percent  = 0;
  u_mem.ready_percent = 100;
  u_mem.valid_percent = 100;
  foreach (rate_latencies[round]) begin
    u_mem.latency_min = rate_latencies[round];
    u_mem.latency_max = rate_latencies[round];
    first_ar_cycle    = -1;
    first_r_cycle     = -1;
    first_merge_cycle = -1;
    stall_before      = 0;
    stall_after       = 0;
    measuring         = 1'b1;
    run_frame(index, COPY_BASE + AXI_ADDR_W'(round) * COPY_STRIDE, 1'b1, 1'b0);
    measuring = 1'b0;
    latency   = int'(first_r_cycle - first_ar_cycle);
    $display("%s: round %0d read latency %0d, first read %0d cycles, rx ready low %0d cycles at the start (L + %0d), %0d later",
             test_name, round, rate_latencies[round], latency, stall_before,
             stall_before - latency, stall_after);
    checks++;
    if (first_ar_cycle < 0 || first_r_cycle < 0) error("no first-copy read seen");
    else if (stall_before > latency + START_SLACK)
      error($sformatf("start stall %0d above the latency %0d plus %0d", stall_before, latency,
                      START_SLACK));
    if (stall_after != 0) error($sformatf("line held %0d cycles after the start", stall_after));
  end
endtask

// Flush combined frames at random beats with reads outstanding, then check a clean frame
task automatic test_abort();
  int index;
  int short_index;
  line_gap_percent   = 10;
  load_stall_percent = 20;
  u_mem.latency_max  = 120;
  index = find_case(256, 128, 1'b1);
  short_index = find_case(20, 8, 1'b1);
  if (index < 0 || short_index < 0) begin
    error("abort cases missing from the vectors");
    return;
  end
  for (int round = 0; round < ABORT_ROUNDS; round++) begin
    arq_case_t c;
    int cut;
    bit hold;
    int ready_percent;
    string note;
    c = cases[(round % 3 == 2) ? short_index : index];
    place_copy(c, COPY_BASE);

    // Hold the address channel in some rounds, because the return buffer takes
    // a whole first copy at once. The flushed frame's request then still
    // splits when the next two frames start, and the last one must wait.
    hold = round % 4 == 1;
    note = "";
    if (hold) begin
      note = ", address channel held at the start";
      ready_percent = u_mem.ready_percent;
      u_mem.ready_percent = 0;
      fork
        begin
          repeat (HOLD_CYCLES) drive_edge();
          u_mem.ready_percent = ready_percent;
        end
      join_none
    end
    start_frame(c, 1'b1, COPY_BASE);
    cut = (round % 4 <= 1) ? 0 : $urandom_range(c.beats - 1);

    // Send part of the frame while draining what comes out, then flush
    tb_arq_ready = 1'b1;
    send_beats(c, cut);
    tb_flush = 1'b1;
    drive_edge();
    tb_flush     = 1'b0;
    tb_arq_ready = 1'b0;
    repeat (3) drive_edge();
    checks++;
    if (arq_tb_valid) error($sformatf("round %0d: column offered after the flush", round));

    // Every other round starts and flushes a second frame at once, so that its
    // request may wait behind the first frame's reads and be replaced
    if (round % 2 == 1) begin
      start_frame(c, 1'b1, COPY_BASE + COPY_STRIDE);
      tb_flush = 1'b1;
      drive_edge();
      tb_flush = 1'b0;
    end

    // The next frame must see only its own first copy
    run_frame(short_index, COPY_BASE + 2 * COPY_STRIDE, 1'b1, 1'b0);
    $display("%s: round %0d flushed after %0d of %0d beats%s", test_name, round, cut, c.beats,
             note);
  end
  wait_reads_drained();
  checks++;
  $display("%s: a request waited behind a flushed one for %0d cycles", test_name, queued_cycles);
  if (queued_cycles == 0) error("no request ever waited behind a flushed one");
endtask

// Flush a frame without combine in the cycle that the engine takes an earlier
// frame's flushed request, whose beats must still be discarded
task automatic test_race();
  int long_index;
  int plain_index;
  int short_index;
  int wait_cycles;
  arq_case_t c;
  line_gap_percent   = 0;
  load_stall_percent = 0;
  long_index  = find_case(256, 128, 1'b1);
  short_index = find_case(20, 8, 1'b1);
  plain_index = -1;
  foreach (cases[i]) if (!cases[i].combine && plain_index < 0) plain_index = i;
  if (long_index < 0 || short_index < 0 || plain_index < 0) begin
    error("race cases missing from the vectors");
    return;
  end

  // Flush two combined frames while the address channel is held, so that the
  // second one's request waits behind the first one's split
  u_mem.ready_percent = 0;
  for (int frame = 0; frame < 2; frame++) begin
    c = cases[frame == 0 ? long_index : short_index];
    place_copy(c, COPY_BASE + AXI_ADDR_W'(frame) * COPY_STRIDE);
    start_frame(c, 1'b1, COPY_BASE + AXI_ADDR_W'(frame) * COPY_STRIDE);
    tb_flush = 1'b1;
    drive_edge();
    tb_flush = 1'b0;
    repeat (4) drive_edge();
  end
  checks++;
  if (!(u_arq.offer_q.valid && u_arq.offer_q.flushed)) begin
    error("flushed request was taken before the race");
    return;
  end

  // Start a frame without combine and flush it as the engine takes the request
  c = cases[plain_index];
  start_frame(c, 1'b0, '0);
  send_beats(c, 1);
  u_mem.ready_percent = 100;
  wait_cycles = 0;
  @(negedge clk);
  while (!(u_arq.arq_dma_rd_req_valid && u_arq.dma_arq_rd_req_ready) && wait_cycles < 1000) begin
    drive_edge();
    @(negedge clk);
    wait_cycles++;
  end
  checks++;
  if (wait_cycles >= 1000) begin
    error("engine never took the flushed request");
    return;
  end
  tb_flush = 1'b1;
  drive_edge();
  tb_flush = 1'b0;
  repeat (3) drive_edge();
  $display("%s: frame without combine flushed as the request was taken, after %0d cycles",
           test_name, wait_cycles);

  // The next combined frame must see only its own first copy
  run_frame(short_index, COPY_BASE + 2 * COPY_STRIDE, 1'b1, 1'b0);
endtask

// A read error on the first copy is reported and the frame still completes
task automatic test_error();
  int index;
  logic [AXI_ADDR_W-1:0] addr;
  line_gap_percent   = 10;
  load_stall_percent = 10;
  index = find_case(64, 5, 1'b1);
  if (index < 0) begin
    error("no Z=64 combined case in the vectors");
    return;
  end
  for (int round = 0; round < 4; round++) begin
    addr = COPY_BASE + AXI_ADDR_W'(round) * COPY_STRIDE;
    if (round % 2 == 0) begin
      u_mem.slverr_base  = addr + AXI_ADDR_W'(64 * round + 64);
      u_mem.slverr_limit = addr + AXI_ADDR_W'(64 * round + 96);
    end else begin
      u_mem.decerr_base  = addr + AXI_ADDR_W'(64 * 4 + 32);
      u_mem.decerr_limit = addr + AXI_ADDR_W'(64 * 5);
    end
    run_frame(index, addr, 1'b0, 1'b1);
    u_mem.slverr_base  = '1;
    u_mem.slverr_limit = '0;
    u_mem.decerr_base  = '1;
    u_mem.decerr_limit = '0;
    run_frame(index, addr, 1'b1, 1'b0);
  end
endtask

// Invert one bit of a first-copy return buffer word through its macro model
task automatic flip_copy_bit(input int address, input int bit_index);
  int ids[$];
  string tile;
  tile = $sformatf("u_dma_rd.g_client[%0d].u_buf.g_macros.g_row[%0d].g_col[%0d]", ARQ_CLIENT,
                   address / MACRO_DEPTH, bit_index / MACRO_WIDTH);
  crn_macro_pkg::find_macros(tile, ids);
  if (ids.size() != 1) begin
    error($sformatf("no single macro for %s (%0d found)", tile, ids.size()));
    return;
  end
  crn_macro_pkg::flip_id = ids[0];
  crn_macro_pkg::flip_addr = address % MACRO_DEPTH;
  crn_macro_pkg::flip_bit_index = bit_index % MACRO_WIDTH;
  @(negedge clk);
  crn_macro_pkg::flip_id = -1;
endtask

// Start a frame, wait until its whole first copy is in the return buffer,
// flip one or two bits of one beat's word there, then finish the frame. Two
// bits in one 64-bit slice are uncorrectable.
task automatic run_flip_frame(input int index, input logic [AXI_ADDR_W-1:0] addr,
                              input int flip_beat, input bit double_flip, input bit compare,
                              input bit want_error, input bit want_ecc);
  int base;
  int filled;
  int read;
  int waited;
  base = int'(u_dma_rd.g_client[ARQ_CLIENT].buf_wr_ptr);
  begin_frame(index, addr);
  waited = 0;
  do begin
    @(negedge clk);
    filled = (int'(u_dma_rd.g_client[ARQ_CLIENT].buf_wr_ptr) - base + COPY_BUF_BEATS) %
        COPY_BUF_BEATS;
    waited++;
  end while (filled != 2 * cases[index].n_b && waited < 5000);
  repeat (10) @(negedge clk);
  read = (int'(u_dma_rd.g_client[ARQ_CLIENT].buf_rd_ptr) - base + COPY_BUF_BEATS) %
      COPY_BUF_BEATS;
  checks++;
  if (filled != 2 * cases[index].n_b || read > flip_beat) begin
    error($sformatf("case %0d: %0d beats buffered and %0d read before the flip of beat %0d",
                    index, filled, read, flip_beat));
  end
  flip_copy_bit((base + flip_beat) % COPY_BUF_BEATS, 3);
  if (double_flip) flip_copy_bit((base + flip_beat) % COPY_BUF_BEATS, 5);
  drive_edge();
  finish_frame(index, compare, want_error, want_ecc);
endtask

// Check the buffer events since the last check
task automatic check_events(input string what, input int corrected, input int uncorr);
  int new_corrected;
  int new_uncorr;
  repeat (5) @(negedge clk);
  new_corrected = log_corrected - seen_corrected;
  new_uncorr = log_uncorr - seen_uncorr;
  seen_corrected = log_corrected;
  seen_uncorr = log_uncorr;
  checks++;
  $display("%s: %s, %0d corrected and %0d uncorrectable events, %0d other in all", test_name,
           what, new_corrected, new_uncorr, log_other);
  if (new_corrected != corrected || new_uncorr != uncorr || log_other != 0) begin
    error($sformatf("%s: expected %0d corrected and %0d uncorrectable events with source MEM_DMA",
                    what, corrected, uncorr));
  end
endtask

// First-copy return buffer errors: an uncorrectable word alone sets the ecc
// flag beside the error flag, a corrected word sets neither, and SLVERR in
// the word's own burst or in an earlier burst of the frame leaves only the
// error flag. A clean frame after each round clears both.
task automatic test_ecc();
  int index;
  logic [AXI_ADDR_W-1:0] addr;
  line_gap_percent   = 10;
  load_stall_percent = 10;
  index = find_case(64, 5, 1'b1);
  if (index < 0) begin
    error("no Z=64 combined case in the vectors");
    return;
  end

  addr = COPY_BASE;
  run_flip_frame(index, addr, 7, 1'b1, 1'b0, 1'b1, 1'b1);
  check_events("uncorrectable word", 0, 1);
  run_frame(index, addr, 1'b1, 1'b0);

  addr = COPY_BASE + COPY_STRIDE;
  run_flip_frame(index, addr, 8, 1'b0, 1'b1, 1'b0, 1'b0);
  check_events("corrected word", 1, 0);

  // SLVERR on every beat of the one burst
  addr = COPY_BASE + 2 * COPY_STRIDE;
  u_mem.slverr_base  = addr;
  u_mem.slverr_limit = addr + AXI_ADDR_W'(BEAT_STEP * 2 * cases[index].n_b);
  run_flip_frame(index, addr, 7, 1'b1, 1'b0, 1'b1, 1'b0);
  u_mem.slverr_base  = '1;
  u_mem.slverr_limit = '0;
  check_events("uncorrectable word in a SLVERR burst", 0, 1);
  run_frame(index, addr, 1'b1, 1'b0);

  // The copy crosses a page after 8 beats, the first burst gets SLVERR and
  // the second holds the uncorrectable word
  addr = COPY_BASE + 3 * COPY_STRIDE + AXI_ADDR_W'(PAGE_BYTES - 8 * BEAT_STEP);
  u_mem.slverr_base  = addr;
  u_mem.slverr_limit = addr + AXI_ADDR_W'(8 * BEAT_STEP);
  run_flip_frame(index, addr, 9, 1'b1, 1'b0, 1'b1, 1'b0);
  u_mem.slverr_base  = '1;
  u_mem.slverr_limit = '0;
  check_events("uncorrectable word after a SLVERR burst", 0, 1);
  run_frame(index, addr, 1'b1, 1'b0);
endtask
