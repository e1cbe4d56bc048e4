// Transmit path testbench

// Model state changes at once inside clocked processes
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_crn_encoder
  import crn_pkg::*;
  import crn_enc_pkg::*;
#(
    parameter int LANES = 64
);
  localparam int TX_RINGS = 2;
  localparam int FIRST_RING = 4;
  localparam int CYCLE_LIMIT = 40000;
  localparam int POOL_LATENCY = 2;

  typedef struct {
    int          ring;
    int          code_id;
    logic [31:0] tag;
    int          dest;
    int          status;
    int          error_beat;
    int          ecc_beat;
    logic [255:0] payload[$];
    logic [63:0] beats[$];
    logic [47:0] addr;
  } tb_job_t;

  typedef struct {
    int          dest;
    bit          cut;
    longint      first_cycle;
    longint      last_cycle;
    longint      first_offer;
    longint      last_offer;
    logic [63:0] data[$];
  } tb_frame_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  always #1 clk = ~clk;

  // Design ports
  logic         [NUM_RINGS-1:0]                 ring_desc_valid;
  job_t         [NUM_RINGS-1:0]                 ring_desc_job;
  logic         [NUM_RINGS-1:0]                 enc_ring_pop;
  ring_type_e   [NUM_RINGS-1:0]                 ring_type;
  logic         [NUM_RINGS-1:0]                 ring_accepting;
  logic         [NUM_RINGS-1:0]                 ring_aborting;
  logic         [NUM_RINGS-1:0]                 rob_free;
  logic         [NUM_RINGS-1:0][ROB_SLOT_W-1:0] rob_tail_slot;
  logic         [NUM_RINGS-1:0]                 enc_rob_alloc;
  logic                                         enc_rob_valid;
  logic                                         rob_enc_ready;
  logic         [ROB_ADDR_W-1:0]                enc_rob_index;
  cpl_rec_t                                     enc_rob_rec;
  logic         [CODE_ID_W-1:0]                 enc_code_lookup_id;
  logic                                         code_enc_valid;
  code_params_t                                 code_enc_params;
  logic                                         enc_code_job_start;
  logic         [CODE_ID_W-1:0]                 enc_code_job_id;
  logic         [GEN_W-1:0]                     enc_code_job_gen;
  logic                                         regs_code_commit = 1'b0;
  logic                                         regs_code_invalidate = 1'b0;
  logic         [CODE_ID_W-1:0]                 regs_code_sel = '0;
  logic                                         enc_code_req_valid;
  logic         [POOL_WORD_W-1:0]               enc_code_req_word;
  logic                                         code_enc_req_ready;
  logic                                         code_enc_rsp_valid;
  code_rsp_t                                    code_enc_rsp;
  logic                                         enc_dma_rd_req_valid;
  logic                                         dma_enc_rd_req_ready;
  dma_req_t                                     enc_dma_rd_req;
  logic                                         dma_enc_rd_valid;
  logic                                         enc_dma_rd_ready;
  dma_rd_data_t                                 dma_enc_rd_data;
  logic                                         tx_tvalid;
  logic                                         tx_tready;
  logic         [STREAM_W-1:0]                  tx_tdata;
  logic                                         tx_tuser;
  logic         [RING_W-1:0]                    tx_tdest;
  logic                                         tx_tlast;

  crn_encoder #(
      .LANES(LANES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ring_desc_valid     (ring_desc_valid),
      .ring_desc_job       (ring_desc_job),
      .enc_ring_pop        (enc_ring_pop),
      .ring_type           (ring_type),
      .ring_accepting      (ring_accepting),
      .ring_aborting       (ring_aborting),
      .rob_free            (rob_free),
      .rob_tail_slot       (rob_tail_slot),
      .enc_rob_alloc       (enc_rob_alloc),
      .enc_rob_valid       (enc_rob_valid),
      .rob_enc_ready       (rob_enc_ready),
      .enc_rob_index       (enc_rob_index),
      .enc_rob_rec         (enc_rob_rec),
      .enc_code_lookup_id  (enc_code_lookup_id),
      .code_enc_valid      (code_enc_valid),
      .code_enc_params     (code_enc_params),
      .enc_code_job_start  (enc_code_job_start),
      .enc_code_job_id     (enc_code_job_id),
      .enc_code_job_gen    (enc_code_job_gen),
      .regs_code_commit    (regs_code_commit),
      .regs_code_invalidate(regs_code_invalidate),
      .regs_code_sel       (regs_code_sel),
      .enc_code_req_valid  (enc_code_req_valid),
      .enc_code_req_word   (enc_code_req_word),
      .code_enc_req_ready  (code_enc_req_ready),
      .code_enc_rsp_valid  (code_enc_rsp_valid),
      .code_enc_rsp        (code_enc_rsp),
      .enc_dma_rd_req_valid(enc_dma_rd_req_valid),
      .dma_enc_rd_req_ready(dma_enc_rd_req_ready),
      .enc_dma_rd_req      (enc_dma_rd_req),
      .dma_enc_rd_valid    (dma_enc_rd_valid),
      .enc_dma_rd_ready    (enc_dma_rd_ready),
      .dma_enc_rd_data     (dma_enc_rd_data),
      .tx_tvalid           (tx_tvalid),
      .tx_tready           (tx_tready),
      .tx_tdata            (tx_tdata),
      .tx_tuser            (tx_tuser),
      .tx_tdest            (tx_tdest),
      .tx_tlast            (tx_tlast)
  );

  // Test state
  string        test_name;
  int           errors = 0;
  int           ready_pct = 100;
  int           rob_ready_pct = 100;
  int           lat_min = 4;
  int           lat_max = 60;
  tb_job_t      jobs[$];
  int           ring_queue[TX_RINGS][$];
  int           taken[$];
  tb_frame_t    frames[$];
  tb_frame_t    current;
  code_params_t params[NUM_CODES];
  bit           params_valid[NUM_CODES];
  logic [25:0]  pool[int];
  bit           pool_bad[int];
  int           records = 0;
  int           cut_frames = 0;
  int           silent_ends = 0;
  int           aborted = 0;
  bit           abort_done = 1'b0;
  int           abort_ring = -1;
  logic [ROB_SLOT_W-1:0] slots[NUM_RINGS];
  int           taken_slot[int];
  int           builds = 0;
  int           builds_lru = 0;
  int           recent_codes[$];
  bit           code_used[int];
  int           first_word[int];
  int           hold_from = -1;
  tb_frame_t    job_frame[int];
  int           job_status[int];

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, text);
  endfunction

  `include "tb_crn_encoder_load.svh"

  // Rings: one TX job queue per TX ring. Models that read queues drive
  // their outputs from the falling edge, because a queue does not wake an
  // always_comb block.
  always @(negedge clk) begin
    ring_desc_valid = '0;
    ring_desc_job   = '0;
    ring_type       = '{default: RING_RX_LINE};
    rob_free        = '1;
    for (int r = 0; r < TX_RINGS; r++) begin
      automatic int ring = FIRST_RING + r;
      ring_type[ring] = RING_TX;
      rob_tail_slot[ring] = slots[ring];
      if (ring_queue[r].size() > 0 && (hold_from < 0 || ring_queue[r][0] < hold_from)) begin
        ring_desc_valid[ring] = 1'b1;
        ring_desc_job[ring].kind = JOB_TX;
        ring_desc_job[ring].ring = RING_W'(ring);
        ring_desc_job[ring].slot = slots[ring];
        ring_desc_job[ring].desc_index = RING_IDX_W'(ring_queue[r][0]);
        ring_desc_job[ring].desc.tag = jobs[ring_queue[r][0]].tag;
        ring_desc_job[ring].desc.ctrl.code_id = CODE_ID_W'(jobs[ring_queue[r][0]].code_id);
        ring_desc_job[ring].desc.ctrl.tx_dest = RING_W'(jobs[ring_queue[r][0]].dest);
        ring_desc_job[ring].desc.addr_in = 64'(jobs[ring_queue[r][0]].addr);
      end
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (r < FIRST_RING || r >= FIRST_RING + TX_RINGS) rob_tail_slot[r] = '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < TX_RINGS; r++) begin
        if (enc_ring_pop[FIRST_RING+r]) begin
          if (!ring_accepting[FIRST_RING+r]) fail($sformatf("ring %0d popped while stopping", r));
          taken_slot[ring_queue[r][0]] = int'(slots[FIRST_RING+r]);
          note_code(jobs[ring_queue[r][0]].code_id);
          taken.push_back(ring_queue[r].pop_front());
          slots[FIRST_RING+r] = slots[FIRST_RING+r] + 1'b1;
        end
      end
      if (enc_ring_pop != enc_rob_alloc) fail("pop without its reorder allocation");
    end
  end

  // Table builds: at least one per code, at most as many as four tables kept
  // by least recent use would need, where a commit drops the tables of its code
  function automatic void note_code(input int code_id);
    int found = -1;
    if (!params_valid[code_id]) return;
    code_used[code_id] = 1'b1;
    foreach (recent_codes[i]) if (recent_codes[i] == code_id) found = i;
    if (found >= 0) begin
      recent_codes.delete(found);
    end else begin
      builds_lru++;
      if (recent_codes.size() == ENC_BANKS) recent_codes.delete(ENC_BANKS - 1);
    end
    recent_codes.push_front(code_id);
  endfunction

  always @(posedge clk) begin
    if (rst_n && enc_code_req_valid && code_enc_req_ready && first_word.exists(int'(enc_code_req_word)))
      builds++;
  end

  // Longest build, from its first pool request to the last entry placed
  int build_cycles = 0;
  int build_worst = 0;
  int build_worst_code = -1;
  int build_worst_entries = 0;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_table.busy_q) begin
      build_cycles++;
    end else if (build_cycles > 0) begin
      if (build_cycles > build_worst) begin
        build_worst = build_cycles;
        build_worst_code = int'(u_dut.u_in.code_q.code_id);
        build_worst_entries = int'(u_dut.u_in.code_q.count);
      end
      build_cycles = 0;
    end
  end

  // Code table and pool
  always @(negedge clk) begin
    code_enc_valid  = params_valid[enc_code_lookup_id];
    code_enc_params = params[enc_code_lookup_id];
  end

  logic [POOL_LATENCY-1:0] rsp_pipe = '0;
  logic [POOL_WORD_W-1:0] rsp_word[POOL_LATENCY];
  assign code_enc_req_ready = 1'b1;
  assign code_enc_rsp_valid = rsp_pipe[POOL_LATENCY-1];
  always @(negedge clk) begin
    code_enc_rsp = '0;
    for (int i = 0; i < ENTRIES_PER_WORD; i++) begin
      automatic int index = int'(rsp_word[POOL_LATENCY-1]) * ENTRIES_PER_WORD + i;
      if (pool.exists(index)) code_enc_rsp.entry[i] = pool[index];
      code_enc_rsp.uncorrectable[i] = pool_bad.exists(index);
    end
  end
  always @(posedge clk) begin
    rsp_pipe <= {rsp_pipe[POOL_LATENCY-2:0], enc_code_req_valid && code_enc_req_ready};
    rsp_word[0] <= enc_code_req_word;
    for (int i = 1; i < POOL_LATENCY; i++) rsp_word[i] <= rsp_word[i-1];
  end

  // Payload memory: one request at a time, beats after a random latency
  typedef struct {
    longint       due;
    dma_rd_data_t beat;
  } tb_beat_t;
  tb_beat_t returns[$];
  always @(negedge clk) begin
    dma_enc_rd_req_ready = rst_n && (returns.size() < 64);
    dma_enc_rd_valid = returns.size() > 0 && returns[0].due <= cycle;
    dma_enc_rd_data = returns.size() > 0 ? returns[0].beat : '0;
  end
  always @(posedge clk) begin
    if (rst_n && enc_dma_rd_req_valid && dma_enc_rd_req_ready) begin
      automatic int job = int'(enc_dma_rd_req.addr >> 16);
      automatic longint due = cycle + longint'($urandom_range(lat_max, lat_min));
      if (enc_dma_rd_req.addr[15:0] != '0 || job >= jobs.size() ||
          int'(enc_dma_rd_req.beats) != jobs[job].payload.size()) begin
        fail($sformatf("payload request %h for %0d beats", enc_dma_rd_req.addr,
                       enc_dma_rd_req.beats));
      end else begin
        foreach (jobs[job].payload[b]) begin
          automatic tb_beat_t beat;
          beat.due = due + b;
          beat.beat.data = jobs[job].payload[b];
          beat.beat.last = b == jobs[job].payload.size() - 1;
          beat.beat.error = b == jobs[job].error_beat || b == jobs[job].ecc_beat;
          beat.beat.ecc = b == jobs[job].ecc_beat && b != jobs[job].error_beat;
          returns.push_back(beat);
        end
      end
    end
    if (dma_enc_rd_valid && enc_dma_rd_ready) void'(returns.pop_front());
  end

  // Egress sink, with idle cycles between frames and inside frames
  int gap_worst = 0;
  int gap_total = 0;
  int idle_inside = 0;
  int idle_wide = 0;
  int ok_frames = 0;
  int frames_seen = 0;
  longint last_end = -1;
  bit held = 1'b0;
  logic [STREAM_W+RING_W+1:0] held_payload;
  longint first_offer = -1;
  longint last_offer = -1;

  // Beats held by the sink in one frame: the beats taken before each held
  // beat and the cycles it waits. An abort of ring abort_ring is raised
  // abort_after cycles after the last held beat is first offered.
  int     hold_frame = -1;
  int     hold_index[$];
  int     hold_length[$];
  longint hold_offer = -1;
  longint hold_take = -1;
  longint last_hold_offer = -1;
  int     abort_after = -1;
  longint abort_cycle = -1;
  bit     took_now;
  bit     hold_now;

  // A beat of the current frame taken after the abort cycle is a late beat.
  // Only the beat offered and not taken in the abort cycle may be one, and
  // only in its own frame. An abort of ring abort_ring is raised once the
  // frame hold_frame has taken abort_beat beats, with the port ready.
  int     abort_beat = -1;
  bit     waiting_at_abort = 1'b0;
  int     waiting_frame = -1;
  int     late_beats = 0;
  int     late_worst = 0;
  int     frame_beats_at_abort = 0;
  int     late_cut_frames = 0;

  always @(posedge clk) begin
    hold_now = 1'b0;
    if (rst_n) begin
      if (held && (!tx_tvalid || {tx_tdata, tx_tdest, tx_tlast, tx_tuser} != held_payload))
        fail("TVALID dropped or payload changed before TREADY");
      held = tx_tvalid && !tx_tready;
      held_payload = {tx_tdata, tx_tdest, tx_tlast, tx_tuser};
      took_now = tx_tvalid && tx_tready;
      if (abort_ring >= 0 && ring_aborting[abort_ring] && abort_cycle < 0) begin
        abort_cycle = cycle;
        waiting_at_abort = tx_tvalid && !tx_tready;
        waiting_frame = frames_seen;
        frame_beats_at_abort = current.data.size() + int'(tx_tvalid && tx_tready);
      end
      if (tx_tvalid && current.data.size() == 0 && first_offer < 0) first_offer = cycle;
      if (tx_tvalid && tx_tlast && !tx_tuser && last_offer < 0) last_offer = cycle;
      if (tx_tvalid && tx_tready) begin
        if (current.data.size() == 0) begin
          current.first_cycle = cycle;
          if (last_end >= 0) begin
            if (int'(cycle - last_end) - 1 > gap_worst) gap_worst = int'(cycle - last_end) - 1;
            gap_total += int'(cycle - last_end) - 1;
          end
        end else if (int'(tx_tdest) != current.dest) fail("TDEST changed inside a frame");
        if (tx_tuser && !tx_tlast) fail("TUSER without TLAST");
        current.dest = int'(tx_tdest);
        current.data.push_back(tx_tdata);
        if (abort_cycle >= 0 && cycle > abort_cycle && !tx_tuser) late_beats++;
        if (tx_tlast && tx_tuser && abort_cycle >= 0 && ring_of_dest(int'(tx_tdest)) == abort_ring)
          check_late_beats();
        if (tx_tlast) begin
          if (test_name == "uc1_rotate")
            $display("[%0d] frame %0d: %0d beats in cycles %0d to %0d, %0d idle before it", cycle,
                     frames_seen, current.data.size(), current.first_cycle, cycle,
                     last_end < 0 ? 0 : int'(current.first_cycle - last_end) - 1);
          current.cut = tx_tuser;
          current.last_cycle = cycle;
          current.first_offer = first_offer;
          current.last_offer = tx_tuser ? -1 : last_offer;
          first_offer = -1;
          last_offer = -1;
          last_end = cycle;
          frames_seen++;
          idle_inside += int'(cycle - current.first_cycle) + 1 - current.data.size();
          frames.push_back(current);
          current.data.delete();
          late_beats = 0;
        end
      end

      // Hold the next beat of the held frame, and schedule the abort
      if (hold_frame == frames_seen && hold_index.size() > 0 &&
          current.data.size() > hold_index[0]) begin
        hold_take = cycle;
        hold_offer = -1;
        void'(hold_index.pop_front());
        void'(hold_length.pop_front());
      end
      if (hold_frame == frames_seen && hold_index.size() > 0 &&
          current.data.size() == hold_index[0]) begin
        if (hold_offer < 0 && tx_tvalid && !took_now) begin
          hold_offer = cycle;
          if (hold_index.size() == 1) begin
            last_hold_offer = cycle;
            if (abort_after == 1) raise_abort();
          end
        end
        hold_now = hold_offer < 0 || cycle + 1 < hold_offer + longint'(hold_length[0]);
      end
      if (last_hold_offer >= 0 && abort_after > 1 && cycle + 1 == last_hold_offer + longint'(abort_after))
        raise_abort();
      if (hold_frame == frames_seen && abort_beat >= 0 && current.data.size() == abort_beat &&
          abort_cycle < 0)
        raise_abort();
    end
    tx_tready <= !hold_now && $urandom_range(99) < ready_pct;
  end

  // TX ring 5 sends to TDEST 4 to 7, ring 4 to 0 to 3
  function automatic int ring_of_dest(input int dest);
    return dest >= 4 ? FIRST_RING + 1 : FIRST_RING;
  endfunction

  // Judge the beats of a frame cut by the abort that left after its cycle
  function automatic void check_late_beats();
    int allowed = (waiting_at_abort && waiting_frame == frames_seen) ? 1 : 0;
    $display("[%0d] %s: cut frame %0d of ring %0d: %0d data beats, %0d after the abort at %0d, %0d held there",
             cycle, test_name, frames_seen, abort_ring, current.data.size() - 1, late_beats,
             abort_cycle, allowed);
    if (late_beats > late_worst) late_worst = late_beats;
    late_cut_frames++;
    if (late_beats > allowed)
      fail($sformatf("cut frame %0d sent %0d data beats after the abort, %0d allowed", frames_seen,
                     late_beats, allowed));
  endfunction

  function automatic void raise_abort();
    ring_aborting[abort_ring] <= 1'b1;
    ring_accepting[abort_ring] <= 1'b0;
  endfunction


  // Completion records in the order the jobs were taken
  always @(posedge clk) rob_enc_ready <= $urandom_range(99) < rob_ready_pct;

  function automatic bit prefix_match(input tb_frame_t frame, input tb_job_t job, input int count);
    if (count > job.beats.size()) return 1'b0;
    for (int b = 0; b < count; b++) if (frame.data[b] !== job.beats[b]) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && enc_rob_valid && rob_enc_ready) begin
      automatic int id;
      automatic tb_job_t job;
      automatic int status = int'(enc_rob_rec.status);
      if (records >= taken.size()) begin
        fail("record of a job that was never taken");
      end else begin
        id = taken[records];
        job = jobs[id];
        if (enc_rob_index != {RING_W'(job.ring), slots_of(id)})
          fail($sformatf("job %0d: record index %h", id, enc_rob_index));
        if (enc_rob_rec.tag != job.tag || int'(enc_rob_rec.desc_index) != id)
          fail($sformatf("job %0d: record of another job (tag %h)", id, enc_rob_rec.tag));
        check_record(id, job, status);
      end
      records++;
    end
  end

  function automatic logic [ROB_SLOT_W-1:0] slots_of(input int id);
    return ROB_SLOT_W'(taken_slot[id]);
  endfunction

  task automatic check_record(input int id, input tb_job_t job, input int status);
    bit sent = frames.size() > 0 && frames[0].cut && frames[0].data.size() >= 2 &&
        prefix_match(frames[0], job, frames[0].data.size() - 1);
    bit may_abort = abort_done && job.ring == abort_ring;
    job_status[id] = status;
    if (status == int'(ST_OK)) begin
      if (job.status != int'(ST_OK)) fail($sformatf("job %0d: OK, expected status %0d", id, job.status));
      if (frames.size() == 0) begin
        fail($sformatf("job %0d: OK with no frame", id));
        return;
      end
      if (frames[0].cut || frames[0].data.size() != job.beats.size() ||
          !prefix_match(frames[0], job, job.beats.size()))
        fail($sformatf("job %0d: frame of %0d beats differs from the model's %0d", id,
                       frames[0].data.size(), job.beats.size()));
      if (frames[0].dest != job.dest) fail($sformatf("job %0d: TDEST %0d", id, frames[0].dest));
      // Idle cycles inside frames of Z 64 and above after the first frame
      if (ok_frames > 0 && int'(params[job.code_id].z) >= 64)
        idle_wide += int'(frames[0].last_cycle - frames[0].first_cycle) + 1 - frames[0].data.size();
      ok_frames++;
      if (frames[0].last_cycle >= cycle) fail($sformatf("job %0d: record before the last beat", id));
      job_frame[id] = frames[0];
      void'(frames.pop_front());
      return;
    end
    if (status == int'(ST_ABORTED) ? !may_abort : status != job.status)
      fail($sformatf("job %0d: status %0d, expected %0d", id, status, job.status));
    if (generation_of(job) != int'(enc_rob_rec.generation))
      fail($sformatf("job %0d: generation %0d", id, enc_rob_rec.generation));
    if (sent) begin
      job_frame[id] = frames[0];
      void'(frames.pop_front());
      cut_frames++;
    end else begin
      silent_ends++;
    end
    if (status == int'(ST_ABORTED)) aborted++;
  endtask

  function automatic int generation_of(input tb_job_t job);
    return job.status == int'(ST_CODE_INVALID) ? 0 : job.code_id + 1;
  endfunction

  // Let one job in at a time, each after the record of the one before
  always @(posedge clk) begin
    if (test_name == "lru" && hold_from >= 0) hold_from = records + 1;
  end

  // Pulse a commit of code 0 that leaves it as it was, as a failed validation does
  task automatic pulse_commit();
    regs_code_sel <= '0;
    regs_code_commit <= 1'b1;
    @(posedge clk);
    regs_code_commit <= 1'b0;
    foreach (recent_codes[i]) if (recent_codes[i] == 0) recent_codes.delete(i);
  endtask

  // Job 0 sees a commit of its code during its build, so job 1 must build
  // again. Then code 0 is committed until its generation wraps back to the one
  // job 1's table was built for, the last commit loading the code of job 2.
  task automatic recommit_past_wrap();
    int first = int'(params[0].generation);
    int generation = first;
    int commits = 0;
    while (!u_dut.u_table.busy_q && cycle < CYCLE_LIMIT) @(posedge clk);
    $display("[%0d] %s: failed commit of code 0 during its build", cycle, test_name);
    pulse_commit();
    while (records < 1 && cycle < CYCLE_LIMIT) @(posedge clk);
    hold_from = 2;
    while (records < 2 && cycle < CYCLE_LIMIT) @(posedge clk);
    $display("[%0d] %s: committing code 0 past its generation wrap", cycle, test_name);
    do begin
      generation = (generation == 255) ? 1 : generation + 1;
      commits++;
      pulse_commit();
      repeat (3) @(posedge clk);
      params[0].generation = GEN_W'(generation);
    end while (generation != first);
    params[0] = params[1];
    params[0].code_id = '0;
    params[0].generation = GEN_W'(generation);
    jobs[2].code_id = 0;
    $display("[%0d] %s: %0d commits, code 0 at generation %0d again", cycle, test_name, commits,
             generation);
    hold_from = -1;
  endtask

  `include "tb_crn_encoder_aborts.svh"

  initial begin
    string path;
    int expected_jobs;
    if (!$value$plusargs("test=%s", test_name)) test_name = "codes";
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    load(path);
    expected_jobs = jobs.size();
    ring_aborting = '0;
    ring_accepting = '1;
    foreach (slots[r]) slots[r] = ROB_SLOT_W'(r * 3);
    if (test_name == "stale") hold_from = 1;
    if (test_name == "lru") hold_from = 1;
    if (test_name == "abort_held" || test_name == "abort_mid" || test_name == "abort_wide")
      hold_from = 0;
    case (test_name)
      "codes", "errors", "ecc": begin
        ready_pct = 70;
        rob_ready_pct = 80;
      end
      "abort": ready_pct = 90;
      "abort_held", "abort_mid", "abort_wide": ready_pct = 100;
      default: begin
        lat_min = 200;
        lat_max = 200;
      end
    endcase
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    $display("%s: %0d jobs, egress ready %0d%%, read latency %0d to %0d", test_name, jobs.size(),
             ready_pct, lat_min, lat_max);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (test_name == "abort") abort_at(5, 3);
    if (test_name == "abort_held") abort_held_rounds();
    if (test_name == "abort_mid" || test_name == "abort_wide") abort_mid_rounds();
    if (test_name == "stale") recommit_past_wrap();
    while (records < expected_jobs - ring_queue[0].size() - ring_queue[1].size() ||
           ring_queue[0].size() + ring_queue[1].size() > 0) begin
      @(posedge clk);
      if (cycle >= CYCLE_LIMIT) break;
    end
    repeat (50) @(posedge clk);
    finish_test(expected_jobs);
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic finish_test(input int expected_jobs);
    if (cycle >= CYCLE_LIMIT) fail($sformatf("cycle watchdog: %0d of %0d records", records, expected_jobs));
    if (frames.size() != 0) fail($sformatf("%0d egress frames belong to no record", frames.size()));
    if (current.data.size() != 0) fail("egress frame without TLAST at the end");
    if (records != expected_jobs) fail($sformatf("%0d records for %0d jobs", records, expected_jobs));
    if ((test_name == "stale" || test_name == "lru") && builds != builds_lru)
      fail($sformatf("%0d table builds, %0d expected after the commits", builds, builds_lru));
    if (builds < code_used.size() || builds > builds_lru)
      fail($sformatf("%0d table builds for %0d codes, at most %0d expected", builds, code_used.size(),
                     builds_lru));
    $display("%s: %0d records, %0d cut frames, %0d ended without a beat, %0d aborted", test_name,
             records, cut_frames, silent_ends, aborted);
    $display("%s: %0d table builds for %0d codes, longest %0d cycles (code %0d, %0d entries)",
             test_name, builds, code_used.size(), build_worst, build_worst_code,
             build_worst_entries);
    $display("%s: %0d frames, idle egress cycles between frames after the first: worst %0d, total %0d, inside frames %0d",
             test_name, frames_seen, gap_worst, gap_total, idle_inside);
    if (test_name == "uc1_rotate") begin
      $display("%s: %0d idle cycles inside frames of Z 64 and above after the first", test_name,
               idle_wide);
      if (gap_total != 0 || idle_wide != 0)
        fail($sformatf("egress idle for %0d cycles between frames and %0d inside frames of Z 64 and above, target none",
                       gap_total, idle_wide));
    end
    if (abort_done)
      $display("%s: %0d frames cut by the abort, at most %0d data beats after its cycle", test_name,
               late_cut_frames, late_worst);
    if (test_name == "abort" && (aborted == 0 || cut_frames == 0 || silent_ends == 0))
      fail("abort did not reach a frame on the egress and a job behind it");
    if (test_name == "errors" && (cut_frames == 0 || silent_ends == 0))
      fail("read errors did not both cut a frame and end a job before its first beat");
    if (test_name == "ecc" && cut_frames + silent_ends == 0)
      fail("no return buffer or bus error ended a job");
    if (errors == 0) $display("PASS tb_crn_encoder %s", test_name);
    else $display("FAIL tb_crn_encoder %s (%0d errors)", test_name, errors);
    $finish;
  endtask

endmodule
