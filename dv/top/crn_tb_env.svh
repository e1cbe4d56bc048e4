// Top-level testbench driver and checkers

// Lint sees class members and partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// APB accesses of the test program. Verilator expands a module task at every
// call, so the methods wrap the manager's tasks to expand each of them once.
task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                         input int expect_err = 0, input logic [3:0] strb = 4'hF);
  u_apb.write(addr, data, expect_err, strb);
endtask

task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                        input int expect_err = 0);
  u_apb.read(addr, data, expect_err);
endtask

task automatic apb_expect_read(input logic [APB_ADDR_W-1:0] addr,
                               input logic [APB_DATA_W-1:0] value,
                               input logic [APB_DATA_W-1:0] mask = '1, input int expect_err = 0);
  u_apb.expect_read(addr, value, mask, expect_err);
endtask

// Jobs still pending and the DROPS of every ring, for a test its watchdog stopped
task automatic report_pending();
  for (int r = 0; r < NUM_RINGS; r++) begin
    if (ring_pending[r].size() > 0) begin
      $display("[%0d] ring %0d: %0d completed, %0d still pending, oldest job %0d", cycle, r,
               ring_completed[r], ring_pending[r].size(), ring_pending[r][0].id);
    end
  end
  check_all_drops();
endtask

// Cover points of a test, failing when one was not reached
function automatic void require_status(input status_e status);
  if (!status_count.exists(int'(status))) begin
    fail($sformatf("cover: no completion with status %s", status.name()));
  end
endfunction

function automatic void require_count(input string what, input int unsigned count);
  if (count == 0) fail($sformatf("cover: %s never happened", what));
endfunction

function automatic void report_cover();
  string text = "";
  foreach (status_count[status]) begin
    text = {text, $sformatf(" %s=%0d", status_name(8'(status)), status_count[status])};
  end
  $display("[%0d] %s: cover:%s, phase 0 entries %0d, syndrome checks %0d, CRC checks %0d, reordered reads %0d, reordered B %0d",
           cycle, test_name, text, phase_zero_count, syndrome_checks, crc_checks,
           u_mem.reordered_reads, u_mem.reordered_writes);
endfunction

// Vector file
task automatic load_vectors(input string path);
  int fd;
  int got;
  string key;
  tb_code code;
  tb_job job;
  tb_frame frame;
  logic [255:0] word;
  logic [255:0] second;
  logic [63:0] data;
  logic [63:0] user;
  logic [47:0] addr;
  logic [47:0] addr_hi;
  int count;
  int values[8];
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open vector file %s", path));
    end_test();
  end
  forever begin
    got = $fscanf(fd, "%s", key);
    if (got != 1) begin
      fail($sformatf("vector file %s ends without 'end'", path));
      break;
    end
    if (key == "end") break;
    if (key == "#") begin
      void'($fgets(key, fd));
    end else if (key == "code") begin
      code = new();
      got = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %h", code.id, code.z, code.nb, code.mb,
                    code.base, code.count, code.shorten, code.puncture, values[0], code.weights);
      code.crc = values[0] != 0;
      for (int i = 0; i < code.count; i++) begin
        got = $fscanf(fd, "%s %h", key, word);
        if (got != 2 || key != "e") fail($sformatf("%s: bad entry line in code %0d", path, code.id));
        code.entries.push_back(word[25:0]);
      end
      codes[code.id] = code;
    end else if (key == "job") begin
      job = new();
      got = $fscanf(fd, "%d %d %d %d %d %d %d %d", job.id, job.ring, job.kind, job.group,
                    values[0], job.code_id, values[1], values[2]);
      job.use_gen = values[0] != 0;
      job.whole = values[1] != 0;
      job.allow_abort = values[2] != 0;
      got = $fscanf(fd, "%s %h", key, job.desc);
      if (key != "d") fail($sformatf("%s: job %0d has no descriptor", path, job.id));
      got = $fscanf(fd, "%s %h %h", key, job.expect_entry, job.expect_mask);
      if (key != "x") fail($sformatf("%s: job %0d has no expected entry", path, job.id));
      got = $fscanf(fd, "%s %h %d", key, job.out_addr, job.out_bytes);
      for (int i = 0; i < job.out_bytes / 32; i++) begin
        got = $fscanf(fd, "%s %h", key, word);
        job.out_data.push_back(word);
      end
      got = $fscanf(fd, "%s %h %d", key, job.save_addr, job.save_bytes);
      for (int i = 0; i < job.save_bytes / 32; i++) begin
        got = $fscanf(fd, "%s %h", key, word);
        job.save_data.push_back(word);
      end
      jobs.push_back(job);
    end else if (key == "f") begin
      frame = new();
      got = $fscanf(fd, "%d %d %d %d %d %d", frame.id, frame.ring, frame.group, frame.job, count,
                    values[0]);
      frame.drop = values[0] != 0;
      for (int i = 0; i < count; i++) begin
        got = $fscanf(fd, "%s %h %h", key, data, user);
        if (got != 3 || key != "b") fail($sformatf("%s: bad beat in frame %0d", path, frame.id));
        frame.data.push_back(data);
        frame.user.push_back(user);
      end
      frames.push_back(frame);
    end else if (key == "p") begin
      // Pause before a beat of the last frame
      got = $fscanf(fd, "%d %d", values[0], values[1]);
      frame = frames[$];
      while (frame.pause.size() < frame.data.size()) frame.pause.push_back(0);
      frame.pause[values[0]] = values[1];
    end else if (key == "r") begin
      got = $fscanf(fd, "%h %h %d %d", addr, addr_hi, values[0], values[1]);
      u_mem.add_error_range(addr, addr_hi, 2'(values[0]), values[1] != 0);
    end else if (key == "m") begin
      got = $fscanf(fd, "%h %h", addr, word);
      u_mem.poke(addr, word);
    end else begin
      bit handled;
      load_record_tx(key, fd, handled);
      if (!handled) load_record_unload(key, fd, handled);
      if (!handled) begin
        fail($sformatf("%s: unknown record '%s'", path, key));
        break;
      end
    end
  end
  $fclose(fd);
  $display("[%0d] %s: loaded %0d codes, %0d jobs, %0d frames from %s", cycle, test_name,
           codes.num(), jobs.size(), frames.size(), path);
endtask

task automatic wait_cycles(input int count);
  repeat (count) @(posedge clk);
endtask

task automatic apply_reset(input int low_cycles = 10);
  #0.3 rst_n = 1'b0;

  // Enable the bound checkers after a clock edge has seen reset low. Before the
  // first reset, random initial state can hold the synchronized reset low
  // with no falling edge, so unreset flops reach the first edge.
  @(negedge clk);
  $asserton;
  repeat (low_cycles - 1) @(posedge clk);
  #0.4 rst_n = 1'b1;
  repeat (2) @(posedge clk);
  reset_release_cycle = cycle;
  apb_expect_read(REG_ID, CRN_ID_VALUE);
  $display("[%0d] %s: reset done, ID read in the first cycle after reset", cycle, test_name);
endtask

// Forget every job and ring of the software view
function automatic void clear_software_state();
  for (int r = 0; r < NUM_RINGS; r++) begin
    ring_pending[r].delete();
    ring_prod[r] = 0;
    cq_head[r] = 0;
    ring_completed[r] = 0;
    ring_drops_expected[r] = 0;
    ring_on[r] = 1'b0;
    ring_serviced[r] = 1'b0;
    cq_entry_cycle[r].delete();
  end
  code_gen.delete();
endfunction

// Code programming through the pool window
task automatic program_code(input tb_code code, input bit read_back = 1'b1);
  logic [31:0] data;
  int polls;
  apb_write(REG_CODE_SEL, 32'(code.id));
  apb_write(REG_POOL_ADDR, 32'h8000_0000 | 32'(code.base));
  foreach (code.entries[i]) apb_write(REG_POOL_DATA, 32'(code.entries[i]));
  if (read_back) begin
    apb_write(REG_POOL_ADDR, 32'h8000_0000 | 32'(code.base));
    foreach (code.entries[i]) apb_expect_read(REG_POOL_DATA, 32'(code.entries[i]), 32'h03FF_FFFF);
  end
  apb_write(REG_CODE_GEOM, 32'(code.z) | 32'(code.nb) << 16 | 32'(code.mb) << 24);
  apb_write(REG_CODE_REGION, 32'(code.base) | 32'(code.count) << 16);
  apb_write(REG_CODE_SHORTEN, 32'(code.shorten));
  apb_write(REG_CODE_PUNCTURE, 32'(code.puncture));
  apb_write(REG_CODE_FLAGS, 32'(code.crc));
  apb_write(REG_CODE_WEIGHTS, code.weights);
  apb_write(REG_CODE_COMMIT, 32'h1);
  polls = 0;
  do begin
    apb_read(REG_CODE_STATUS, data);
    polls++;
  end while (data[0] && polls < 2000);
  if (data[0]) fail($sformatf("code %0d: validation still running", code.id));
  if (data[7:4] != 0) begin
    fail($sformatf("code %0d: commit result %0d at entry %0d, expected 0", code.id, data[7:4],
                   data[25:16]));
  end
  apb_read(REG_CODE_VALID, data);
  if (!data[code.id]) fail($sformatf("code %0d: CODE_VALID bit clear after commit", code.id));
  apb_read(REG_CODE_INFO, data);
  if (data[7:0] == 0) fail($sformatf("code %0d: generation 0 after commit", code.id));
  if (code_gen.exists(code.id) && code_gen[code.id] == data[7:0]) begin
    fail($sformatf("code %0d: generation %0d unchanged by commit", code.id, data[7:0]));
  end
  code_gen[code.id] = data[7:0];
  cov_code(code);
  $display("[%0d] %s: code %0d committed (Z %0d, n_b %0d, m_b %0d, %0d entries), generation %0d",
           cycle, test_name, code.id, code.z, code.nb, code.mb, code.count, data[7:0]);
endtask

task automatic program_all_codes();
  foreach (codes[id]) program_code(codes[id]);
endtask

// Ring configuration
task automatic setup_ring(input int ring, input int kind, input int log2_ring,
                          input int log2_cq, input bit enable = 1'b1);
  logic [31:0] data;
  ring_desc_base[ring] = DESC_AREA + 48'(ring) * RING_STRIDE_BYTES;
  ring_cq_base[ring] = CQ_AREA + 48'(ring) * RING_STRIDE_BYTES;
  ring_log2[ring] = log2_ring;
  cq_log2[ring] = log2_cq;
  ring_kind[ring] = kind;

  // Zero the completion queue
  for (int i = 0; i < (1 << log2_cq); i++) u_mem.poke(ring_cq_base[ring] + 48'(i * 32), '0);

  apb_write(ring_reg(ring, RING_DESC_BASE_LO), ring_desc_base[ring][31:0]);
  apb_write(ring_reg(ring, RING_DESC_BASE_HI), 32'(ring_desc_base[ring][47:32]));
  apb_write(ring_reg(ring, RING_CQ_BASE_LO), ring_cq_base[ring][31:0]);
  apb_write(ring_reg(ring, RING_CQ_BASE_HI), 32'(ring_cq_base[ring][47:32]));
  apb_write(ring_reg(ring, RING_CONFIG), 32'(kind) | 32'(log2_ring) << 8 | 32'(log2_cq) << 16);
  apb_write(ring_reg(ring, RING_COALESCE), 32'h0);
  if (enable) enable_ring(ring);
endtask

task automatic enable_ring(input int ring);
  apb_write(ring_reg(ring, RING_CONTROL), 32'h1);
  apb_expect_read(ring_reg(ring, RING_STATUS), 32'(RING_RUNNING), 32'h7);
  ring_on[ring] = 1'b1;
  ring_serviced[ring] = 1'b1;
endtask

// Wait for a ring state, polling STATUS
task automatic wait_ring_state(input int ring, input ring_state_e state, input int limit = 200000);
  logic [31:0] data;
  int waited = 0;
  do begin
    apb_read(ring_reg(ring, RING_STATUS), data);
    if (data[2:0] != state) wait_cycles(16);
    waited += 16;
  end while (data[2:0] != state && waited < limit);
  if (data[2:0] != state) begin
    fail($sformatf("ring %0d: state %0d, expected %0d", ring, data[2:0], state));
  end
endtask

// Post a batch of jobs and bump PRODUCER once per ring
//
// A job counts as posted once a PRODUCER write covers it, so its frame can go
// out while later jobs still wait for ring room.
task automatic post_jobs(input tb_job batch[$]);
  bit touched[NUM_RINGS];
  tb_job unannounced[NUM_RINGS][$];
  foreach (batch[i]) begin
    tb_job job = batch[i];
    int ring = job.ring;
    int unsigned offset;
    logic [47:0] slot;
    while (ring_prod[ring] - ring_completed[ring] >= (1 << ring_log2[ring])) begin
      if (touched[ring]) begin
        apb_write(ring_reg(ring, RING_PRODUCER), ring_prod[ring] & 32'hFFFF);
        touched[ring] = 1'b0;
        foreach (unannounced[ring][k]) unannounced[ring][k].posted = 1'b1;
        unannounced[ring].delete();
      end
      wait_cycles(POLL_CYCLES);
    end
    offset = (ring_prod[ring] % (32'd1 << ring_log2[ring])) * 32;
    slot = ring_desc_base[ring] + 48'(offset);
    u_mem.poke(slot, job.desc);
    job.desc_index = int'(ring_prod[ring] & 32'hFFFF);
    job.generation = code_gen.exists(job.code_id) ? code_gen[job.code_id] : 8'd0;
    ring_pending[ring].push_back(job);
    ring_prod[ring]++;
    touched[ring] = 1'b1;
    unannounced[ring].push_back(job);
    if (i == batch.size() - 1 || batch[i + 1].ring != ring || (ring_prod[ring] % 8) == 0) begin
      apb_write(ring_reg(ring, RING_PRODUCER), ring_prod[ring] & 32'hFFFF);
      touched[ring] = 1'b0;
      foreach (unannounced[ring][k]) unannounced[ring][k].posted = 1'b1;
      unannounced[ring].delete();
    end
  end
  for (int r = 0; r < NUM_RINGS; r++) begin
    if (touched[r]) apb_write(ring_reg(r, RING_PRODUCER), ring_prod[r] & 32'hFFFF);
  end
  foreach (batch[i]) batch[i].posted = 1'b1;
endtask

// Queue line frames once their jobs are posted
task automatic send_frames(input tb_frame batch[$]);
  foreach (batch[i]) begin
    tb_frame frame = batch[i];
    if (frame.job >= 0) begin
      while (!jobs[frame.job].posted) wait_cycles(1);
    end else begin
      ring_drops_expected[frame.ring]++;
    end
    u_rx.push_frame_paused(RING_W'(frame.ring), frame.data, frame.user, frame.pause);
  end
endtask

function automatic string status_name(input logic [7:0] status);
  status_e value = status_e'(status);
  return value.name();
endfunction

// Compare one completion entry with its job
function automatic void check_entry(input int ring, input tb_job job, input logic [255:0] entry,
                                    input logic [63:0] entry_cycle, input int phase);
  logic [255:0] expected = job.expect_entry;
  logic [255:0] mask = job.expect_mask;
  logic [255:0] diff;
  job.entry_seen = entry;
  job.status_seen = int'(entry[7:0]);
  job.done_cycle = entry_cycle;

  // Fault tests compare at the end, once the fault log has named the jobs hit
  if (job.defer_check) return;
  expected[31] = phase[0];
  expected[79:64] = 16'(job.desc_index);
  expected[82:80] = 3'(ring);
  if (job.use_gen) expected[27:20] = job.generation;
  mask[31] = 1'b1;
  if (job.allow_abort && entry[7:0] == ST_ABORTED) begin
    expected[7:0] = ST_ABORTED;
    mask = '0;
    mask[31:0] = 32'h8000_00FF;
    mask[82:32] = '1;
  end
  diff = (entry ^ expected) & mask;
  if (diff != 0) begin
    fail($sformatf("ring %0d job %0d index %0d: completion differs (status %s, expected %s)",
                   ring, job.id, job.desc_index, status_name(entry[7:0]),
                   status_name(expected[7:0])));
    $display("    seen     %064h", entry);
    $display("    expected %064h", expected);
    $display("    mask     %064h", mask);
    $display("    fields seen/expected: iterations %0d/%0d converged %0d/%0d crc %0d%0d/%0d%0d unsat %0d/%0d corrected %0d/%0d erasures %0d/%0d bytes %0d/%0d gen %0d/%0d tag %08h/%08h",
             entry[15:8], expected[15:8], entry[28], expected[28], entry[29], entry[30],
             expected[29], expected[30], entry[111:96], expected[111:96], entry[159:128],
             expected[159:128], entry[191:160], expected[191:160], entry[223:192],
             expected[223:192], entry[27:20], expected[27:20], entry[63:32], expected[63:32]);
  end
endfunction

// Compare a memory image and check its B responses came before the entry
function automatic void check_image(input string what, input tb_job job, input logic [47:0] addr,
                                    input logic [255:0] image[$], input logic [63:0] entry_cycle);
  int bad = 0;
  foreach (image[i]) begin
    logic [47:0] line = addr + 48'(i * 32);
    logic [255:0] seen = u_mem.peek(line);
    if (seen !== image[i]) begin
      if (bad < 4) begin
        fail($sformatf("job %0d %s line %0d at 0x%012h differs", job.id, what, i, line));
        $display("    seen     %064h", seen);
        $display("    expected %064h", image[i]);
      end
      bad++;
    end
    if (!u_mem.has_b(line) || u_mem.b_cycle(line) < u_mem.w_cycle(line)) begin
      fail($sformatf("job %0d %s line %0d has no B response before its completion", job.id, what,
                     i));
    end else if (u_mem.b_cycle(line) >= entry_cycle) begin
      fail($sformatf("job %0d %s line %0d B response at cycle %0d, completion entry written at %0d",
                     job.id, what, i, u_mem.b_cycle(line), entry_cycle));
    end
  end
  if (bad > 4) fail($sformatf("job %0d %s: %0d lines differ in all", job.id, what, bad));
endfunction

// Syndrome and CRC of a frame the design marked good, from the written output
function automatic void check_good(input tb_job job);
  tb_code code;
  bit bits[];
  int length;
  int k;
  if (!codes.exists(job.code_id)) return;
  code = codes[job.code_id];
  k = (code.nb - code.mb) * code.z;
  length = job.whole ? code.nb * code.z : k - code.shorten;
  bits = new[length];
  for (int b = 0; b < length; b++) begin
    int unsigned offset = b / 256 * 32;
    logic [255:0] line = u_mem.peek(job.out_addr + 48'(offset));
    bits[b] = line[b % 256];
  end

  // Check equations with the entries as loaded
  if (job.whole) begin
    int unsatisfied = 0;
    bit row[256];
    foreach (row[i]) row[i] = 1'b0;
    foreach (code.entries[e]) begin
      int column = int'(code.entries[e][6:0]);
      int shift = int'(code.entries[e][14:7]);
      for (int lane = 0; lane < code.z; lane++) begin
        row[lane] ^= bits[column * code.z + (lane + shift) % code.z];
      end
      if (code.entries[e][15]) begin
        for (int lane = 0; lane < code.z; lane++) begin
          if (row[lane]) unsatisfied++;
          row[lane] = 1'b0;
        end
      end
    end
    if (unsatisfied != 0) begin
      fail($sformatf("job %0d marked good but %0d checks fail on its output", job.id,
                     unsatisfied));
    end
    syndrome_checks++;
  end

  // zlib CRC-32 over the payload bytes
  if (code.crc) begin
    int payload = (k - code.shorten - 32) / 8;
    logic [31:0] crc = 32'hFFFF_FFFF;
    logic [31:0] carried = '0;
    for (int byte_index = 0; byte_index < payload; byte_index++) begin
      logic [7:0] value;
      for (int b = 0; b < 8; b++) value[b] = bits[byte_index * 8 + b];
      crc ^= 32'(value);
      for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (crc[0] ? 32'hEDB8_8320 : 32'h0);
    end
    crc = ~crc;
    crc_checks++;
    for (int b = 0; b < 32; b++) carried[b] = bits[payload * 8 + b];
    if (carried != crc) begin
      fail($sformatf("job %0d marked good but its CRC field is %08h, payload CRC %08h", job.id,
                     carried, crc));
    end
  end
endfunction

// Take every new completion entry of a ring
task automatic service_ring(input int ring);
  int taken = 0;
  forever begin
    int size = 1 << cq_log2[ring];
    int unsigned offset = cq_head[ring] % 32'(size) * 32;
    logic [47:0] addr = ring_cq_base[ring] + 48'(offset);
    logic [255:0] entry;
    int phase = 1 - ((cq_head[ring] >> cq_log2[ring]) & 1);
    tb_job job;
    logic [63:0] entry_cycle;
    if (!u_mem.written(addr)) break;
    entry = u_mem.peek(addr);
    if (int'(entry[31]) != phase) break;
    entry_cycle = u_mem.w_cycle(addr);
    if (ring_pending[ring].size() == 0) begin
      fail($sformatf("ring %0d: completion at index %0d with no job in flight", ring,
                     cq_head[ring]));
      $display("    seen     %064h", entry);
      cq_head[ring]++;
      taken++;
      continue;
    end
    job = ring_pending[ring].pop_front();
    choose_expectation(ring, job, entry);
    check_entry(ring, job, entry, entry_cycle, phase);
    cov_entry(job, entry);
    if (job.kind == int'(RING_TX)) check_tx_completion(ring, job, entry, entry_cycle);
    cq_entry_cycle[ring][int'(cq_head[ring])] = entry_cycle;
    if (status_count.exists(int'(entry[7:0]))) status_count[int'(entry[7:0])]++;
    else status_count[int'(entry[7:0])] = 1;
    if (phase == 0) phase_zero_count++;
    if (entry[7:0] <= ST_CRC_ERROR && job.expect_entry[7:0] <= ST_CRC_ERROR && !job.defer_check)
        begin
      check_image("output", job, job.out_addr, job.out_data, entry_cycle);
      check_image("saved copy", job, job.save_addr, job.save_data, entry_cycle);
    end
    if (job.defer_check) begin
      // Checked at the end of the test
    end else if (job.expect_entry[7:0] > ST_CRC_ERROR && job.expect_entry[7:0] != ST_DMA_WRITE_ERROR
        && u_mem.written(job.out_addr)) begin
      fail($sformatf("job %0d: output written although the job was not decoded", job.id));
    end
    if (entry[7:0] == ST_OK && job.save_addr != 0 && u_mem.written(job.save_addr)) begin
      fail($sformatf("job %0d: saved copy written for a good frame", job.id));
    end
    if (entry[7:0] == ST_OK && job.kind != int'(RING_TX)) check_good(job);
    job.done = 1'b1;
    ring_completed[ring]++;
    cq_head[ring]++;
    taken++;
    if (ring_completed[ring] % LOG_EVERY == 1 || ring_pending[ring].size() == 0) begin
      $display("[%0d] ring %0d: %0d completions, last job %0d %s in %0d iterations", cycle, ring,
               ring_completed[ring], job.id, status_name(entry[7:0]), entry[15:8]);
    end
  end
  if (taken > 0) begin
    apb_write(ring_reg(ring, RING_CQ_HEAD), cq_head[ring] & 32'hFFFF);
    check_tail(ring);
  end
endtask

// CQ_TAIL moves only after the entry's own B response
//
// Software sees an entry in memory once its data beat is accepted, which can
// be before its B response, so CQ_TAIL may still be behind CQ_HEAD here. Only
// the entries that CQ_TAIL already covers, and whose slot has not been written
// again, are checked for their B response.
task automatic check_tail(input int ring);
  logic [31:0] data;
  logic [63:0] read_cycle;
  logic [15:0] lead;
  int size = 1 << cq_log2[ring];
  apb_read(ring_reg(ring, RING_CQ_TAIL), data);
  read_cycle = cycle;
  lead = data[15:0] - 16'(cq_head[ring]);
  if (!lead[15] && lead > 16'(size)) begin
    fail($sformatf("ring %0d: CQ_TAIL %0d is more than %0d past CQ_HEAD %0d", ring, data[15:0],
                   size, cq_head[ring] & 32'hFFFF));
  end
  for (int index = int'(cq_head[ring]) - 1; index >= 0 && index >= int'(cq_head[ring]) - 4;
       index--) begin
    int unsigned offset = 32'(index) % 32'(size) * 32;
    logic [47:0] addr = ring_cq_base[ring] + 48'(offset);
    logic [15:0] reach = data[15:0] - 16'(index);
    if (reach == 0 || reach[15]) continue;

    // Skip a slot that the next pass has already written again
    if (!cq_entry_cycle[ring].exists(index) || u_mem.w_cycle(addr) != cq_entry_cycle[ring][index])
      continue;
    if (!u_mem.has_b(addr) || u_mem.b_cycle(addr) < u_mem.w_cycle(addr)
        || u_mem.b_cycle(addr) >= read_cycle) begin
      fail($sformatf("ring %0d: CQ_TAIL %0d covers entry %0d before its B response", ring,
                     data[15:0], index));
    end
  end
endtask

// Completion service loop, as software polling the queues
task automatic service_loop();
  service_running = 1'b1;
  while (!service_stop) begin
    for (int r = 0; r < NUM_RINGS; r++) if (ring_serviced[r]) service_ring(r);
    wait_cycles(POLL_CYCLES);
  end
  service_running = 1'b0;
endtask

task automatic start_service();
  service_stop = 1'b0;
  fork
    service_loop();
  join_none
endtask

task automatic stop_service();
  service_stop = 1'b1;
  while (service_running) wait_cycles(1);
endtask

// Wait until every listed job has completed
task automatic wait_jobs(input tb_job batch[$]);
  int waiting;
  do begin
    waiting = 0;
    foreach (batch[i]) if (!batch[i].done) waiting++;
    if (waiting > 0) wait_cycles(POLL_CYCLES * 4);
  end while (waiting > 0);
endtask

// End-of-test register checks of a ring
task automatic check_ring_counts(input int ring);
  logic [31:0] data;
  apb_expect_read(ring_reg(ring, RING_CONSUMER), ring_completed[ring] & 32'hFFFF, 32'hFFFF);
  // CQ_TAIL moves after the last entry's B response, so it can trail the
  // entries already seen in memory for a short time
  for (int tries = 0; tries < 64; tries++) begin
    apb_read(ring_reg(ring, RING_CQ_TAIL), data);
    if (data[15:0] == 16'(cq_head[ring])) break;
    wait_cycles(16);
  end
  apb_expect_read(ring_reg(ring, RING_CQ_TAIL), cq_head[ring] & 32'hFFFF, 32'hFFFF);
  apb_expect_read(ring_reg(ring, RING_DROPS), ring_drops_expected[ring]);
  apb_read(ring_reg(ring, RING_STATUS), data);
  if (data[13:8] != 0) fail($sformatf("ring %0d: %0d jobs in flight at the end", ring, data[13:8]));
  if (data[4] && test_name != "dma_errors") fail($sformatf("ring %0d: DMA error flag set", ring));
endtask

// DROPS of every ring against the frames the model drops
//
// The register reads give up after DROPS_READ_LIMIT cycles, so that a test
// stopped by its watchdog with the register block hung still ends.
task automatic check_all_drops();
  logic [31:0] data;
  string text = "";
  bit done = 1'b0;
  fork
    begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        apb_read(ring_reg(r, RING_DROPS), data);
        text = {text, $sformatf(" %0d/%0d", data, ring_drops_expected[r])};
        if (data != ring_drops_expected[r]) begin
          fail($sformatf("ring %0d: DROPS %0d, the model drops %0d frames", r, data,
                         ring_drops_expected[r]));
        end
      end
      done = 1'b1;
    end
    wait_cycles(DROPS_READ_LIMIT);
  join_any
  if (!done) fail($sformatf("DROPS not read within %0d cycles", DROPS_READ_LIMIT));
  $display("[%0d] %s: DROPS of rings 0 to 7 (read/model):%s", cycle, test_name, text);
endtask

// Jobs and frames of one group
function automatic void select_group(input int group, output tb_job job_list[$],
                                     output tb_frame frame_list[$]);
  job_list.delete();
  frame_list.delete();
  foreach (jobs[i]) if (jobs[i].group == group) job_list.push_back(jobs[i]);
  foreach (frames[i]) if (frames[i].group == group) frame_list.push_back(frames[i]);
endfunction

// Rings used by a group, typed from their jobs
task automatic setup_rings_for(input tb_job job_list[$], input int log2_ring, input int log2_cq);
  bit used[NUM_RINGS];
  foreach (job_list[i]) begin
    int ring = job_list[i].ring;
    if (!used[ring]) begin
      used[ring] = 1'b1;
      setup_ring(ring, job_list[i].kind, log2_ring, log2_cq);
    end
  end
endtask
