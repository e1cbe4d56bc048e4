// ARQ, statistics, code reload and reduced build tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// ARQ tests

task automatic test_arq_uc4();
  bring_up_tx();
  setup_ring(0, int'(RING_RX_LINE), 5, 5);
  setup_ring(1, int'(RING_RX_LINE), 5, 5);
  start_service();
  run_more(0);
  $display("[%0d] %s: first copies done, sending the retransmissions", cycle, test_name);
  run_more(1);
  end_checks();
  require_status(ST_DECODE_FAIL);
  require_status(ST_OK);
endtask

task automatic test_arq_abort();
  tb_job job_list[$];
  tb_frame frame_list[$];
  int abort_beat;
  bring_up_tx();
  select_group(0, job_list, frame_list);
  setup_ring(0, int'(RING_RX_LINE), 4, 4);
  start_service();

  // Slow first-copy reads only once the descriptors are fetched, because a
  // frame that overtakes its descriptor fetch is dropped
  post_jobs(job_list);
  wait_cycles(400);
  u_mem.rd_lat_min = 300;
  u_mem.rd_lat_max = 900;
  u_rx.gap_pct = 60;
  send_frames(frame_list);

  // Abort at a random beat of the first combined frame
  abort_beat = $urandom_range(frame_list[0].data.size() - 2, 1);
  while (u_rx.beats_sent < abort_beat) wait_cycles(1);
  $display("[%0d] %s: abort after %0d line beats, %0d read bursts issued", cycle, test_name,
           u_rx.beats_sent, u_mem.read_bursts);
  abort_and_restart(0, frame_list.size());
  require_status(ST_ABORTED);
  u_mem.rd_lat_min = 4;
  u_mem.rd_lat_max = 60;
  u_rx.gap_pct = 20;
  run_more(1);
  end_checks();
endtask

function automatic logic [47:0] field_sum(input tb_job list[$], input int count, input int lsb,
                                          input int width);
  logic [47:0] total = '0;
  for (int i = 0; i < count && i < list.size(); i++) begin
    total += 48'((list[i].expect_entry >> lsb) & ((256'(1) << width) - 1));
  end
  return total;
endfunction

function automatic int status_total(input tb_job list[$], input int count,
                                    input logic [7:0] status);
  int total = 0;
  for (int i = 0; i < count && i < list.size(); i++) begin
    if (list[i].expect_entry[7:0] == status) total++;
  end
  return total;
endfunction

task automatic read_counter(input int unit, input int counter, output logic [47:0] value);
  logic [31:0] low;
  logic [31:0] high;
  apb_write(REG_STATS_SEL, 32'(counter) | 32'(unit) << 4);
  apb_read(REG_STATS_LO, low);
  apb_read(REG_STATS_HI, high);
  value = {high[15:0], low};
endtask

// Expected ring counters from the model's entries of the first count jobs
function automatic logic [47:0] ring_expect(input tb_job list[$], input int count,
                                            input int counter, input int drops);
  case (counter)
    0: return 48'(count);
    1: return 48'(status_total(list, count, ST_OK));
    2: return 48'(status_total(list, count, ST_DECODE_FAIL));
    3: return 48'(status_total(list, count, ST_CRC_ERROR));
    4: return 48'(drops);
    5: return field_sum(list, count, 8, 8);
    6: return field_sum(list, count, 128, 32);
    default: return field_sum(list, count, 160, 32);
  endcase
endfunction

task automatic check_stats(input bit final_check);
  logic [47:0] value;
  logic [47:0] completed;
  logic [47:0] decoded = '0;
  logic [47:0] core_total = '0;
  int unsigned seen[NUM_RINGS];
  for (int r = 0; r < NUM_RINGS; r++) seen[r] = ring_completed[r];
  apb_write(REG_STATS_SNAP, 32'h1);
  for (int r = 0; r < STATS_RINGS; r++) begin
    int count;
    read_counter(r, 0, completed);
    count = int'(completed);
    if (final_check && count != ring_jobs[r].size()) begin
      fail($sformatf("stats ring %0d frames %0d, expected %0d", r, count, ring_jobs[r].size()));
    end
    if (!final_check && (count < int'(seen[r]) || count > ring_jobs[r].size())) begin
      fail($sformatf("stats snapshot ring %0d frames %0d outside %0d to %0d", r, count, seen[r],
                     ring_jobs[r].size()));
    end
    for (int counter = 1; counter < RING_COUNTERS; counter++) begin
      logic [47:0] expected = ring_expect(ring_jobs[r], count, counter,
                                          counter == 4 ? int'(ring_drops_expected[r]) : 0);
      read_counter(r, counter, value);
      if (counter == 4 && !final_check) continue;
      if (value != expected) begin
        fail($sformatf("stats %s ring %0d counter %0d is %0d, expected %0d over its first %0d completions",
                       final_check ? "final" : "snapshot", r, counter, value, expected, count));
      end
    end
    for (int i = 0; i < count && i < ring_jobs[r].size(); i++) begin
      if (ring_jobs[r][i].expect_entry[7:0] <= ST_CRC_ERROR && ring_jobs[r][i].kind != TX_KIND)
        decoded++;
    end
  end
  for (int c = 0; c < STATS_CORES; c++) begin
    read_counter(8 + c, 0, value);
    core_total += value;
    read_counter(8 + c, 1, value);
    if (value != 0) fail($sformatf("stats core %0d faults %0d, expected 0", c, value));
  end
  if (final_check && core_total != decoded) begin
    fail($sformatf("stats core frames sum to %0d, expected %0d decoded frames", core_total,
                   decoded));
  end
  $display("[%0d] %s: %s statistics checked, %0d frames decoded on the cores", cycle, test_name,
           final_check ? "final" : "mid-traffic", core_total);
endtask

task automatic test_stats_mixed();
  tb_job job_list[$];
  tb_frame frame_list[$];
  bring_up_tx();
  select_group(0, job_list, frame_list);
  foreach (job_list[i]) ring_jobs[job_list[i].ring].push_back(job_list[i]);
  setup_rings_for(job_list, 6, 6);
  start_service();
  fork
    begin
      post_jobs(job_list);
      send_frames(frame_list);
    end
    begin
      while (ring_completed[0] + ring_completed[1] < 8) wait_cycles(16);
      check_stats(1'b0);
    end
  join
  wait_jobs(job_list);
  while (!u_rx.idle()) wait_cycles(8);
  end_checks();
  check_stats(1'b1);
  require_status(ST_OK);
  require_status(ST_DECODE_FAIL);
  require_status(ST_CRC_ERROR);
endtask

// Code reload under traffic

task automatic commit_staged(input tb_code code, input int id, input logic [47:0] base,
                             output logic [3:0] result);
  logic [31:0] data;
  apb_write(REG_CODE_SEL, 32'(id));
  apb_write(REG_CODE_GEOM, 32'(code.z) | 32'(code.nb) << 16 | 32'(code.mb) << 24);
  apb_write(REG_CODE_REGION, 32'(base) | 32'(code.count) << 16);
  apb_write(REG_CODE_SHORTEN, 32'(code.shorten));
  apb_write(REG_CODE_PUNCTURE, 32'(code.puncture));
  apb_write(REG_CODE_FLAGS, 32'(code.crc));
  apb_write(REG_CODE_WEIGHTS, code.weights);
  apb_write(REG_CODE_COMMIT, 32'h1);
  do apb_read(REG_CODE_STATUS, data); while (data[0]);
  result = data[7:4];
endtask

task automatic test_code_reload();
  tb_job first[$];
  tb_job middle[$];
  tb_job last[$];
  tb_frame first_frames[$];
  tb_frame middle_frames[$];
  tb_frame last_frames[$];
  tb_job all_jobs[$];
  int record = -1;
  logic [31:0] info;
  logic [31:0] data;
  logic [3:0] result;
  bring_up_tx();
  foreach (code_alias[r]) record = r;
  reload_code_id = code_alias[record];
  reload_old_gen = code_gen[reload_code_id];
  select_group(0, first, first_frames);
  select_group(1, middle, middle_frames);
  select_group(2, last, last_frames);
  foreach (first[i]) all_jobs.push_back(first[i]);
  foreach (middle[i]) all_jobs.push_back(middle[i]);
  foreach (last[i]) all_jobs.push_back(last[i]);
  setup_rings_for(all_jobs, 6, 6);
  u_tx.ready_pct = 30;
  start_service();

  // Old generation in flight everywhere
  fork
    post_jobs(first);
    send_frames(first_frames);
  join
  while (ring_completed[0] + ring_completed[TX_RING] < 3) wait_cycles(8);
  fork
    post_jobs(middle);
    send_frames(middle_frames);
  join_none
  wait_cycles($urandom_range(3000, 200));

  // Hold the egress so that an old TX job cannot finish, then recommit
  u_tx.ready_pct = 0;
  wait_cycles(50);
  apb_write(REG_CODE_SEL, 32'(reload_code_id));
  apb_read(REG_CODE_INFO, info);
  $display("[%0d] %s: before the commit, generation %0d has %0d jobs in flight", cycle,
           test_name, info[7:0], info[15:8]);
  program_alias(record);
  reload_new_gen = code_gen[reload_code_id];
  reload_committed = 1'b1;
  apb_write(REG_CODE_SEL, 32'(reload_code_id));
  apb_read(REG_CODE_INFO, info);
  $display("[%0d] %s: committed generation %0d, %0d current and %0d old jobs in flight", cycle,
           test_name, info[7:0], info[15:8], info[23:16]);
  if (info[7:0] != reload_new_gen) fail("CODE_INFO generation differs from the commit");

  // A second commit while the old generation drains is refused busy
  if (info[23:16] == 0) begin
    fail("no job of the old generation in flight with the egress held, so the busy refusal cannot be checked");
  end else begin
    // Window writes into the draining region are refused
    apb_write(REG_POOL_ADDR, 32'h8000_0000 | 32'(codes[reload_code_id].base));
    repeat (4) apb_write(REG_POOL_DATA, 32'h0, 1);
    apb_write(REG_POOL_ADDR, 32'h8000_0000 | 32'(codes[reload_code_id].base));
    foreach (codes[reload_code_id].entries[i]) begin
      apb_expect_read(REG_POOL_DATA, 32'(codes[reload_code_id].entries[i]), 32'h03FF_FFFF);
    end
    apb_write(REG_POOL_ADDR, 32'h8000_0000 | 32'(SPARE_POOL_BASE));
    foreach (codes[reload_code_id].entries[i]) begin
      apb_write(REG_POOL_DATA, 32'(codes[reload_code_id].entries[i]));
    end
    commit_staged(codes[reload_code_id], reload_code_id, SPARE_POOL_BASE, result);
    if (result != CHK_BUSY) fail($sformatf("commit while draining: result %0d, expected 11", result));
    apb_read(REG_CODE_INFO, data);
    if (data[7:0] != reload_new_gen) fail("refused commit changed the generation");
    $display("[%0d] %s: commit while draining refused with result %0d", cycle, test_name, result);
  end

  // Release the egress and let both generations drain
  u_tx.ready_pct = 40;
  wait_jobs(first);
  wait_jobs(middle);
  apb_read(REG_CODE_INFO, info);
  if (info[15:8] != 0 || info[23:16] != 0) begin
    fail($sformatf("CODE_INFO jobs in flight %0d and %0d after every job completed", info[15:8],
                   info[23:16]));
  end

  // New jobs take the new generation
  fork
    post_jobs(last);
    send_frames(last_frames);
  join
  wait_jobs(last);
  foreach (last[i]) begin
    if (last[i].generation != reload_new_gen) begin
      fail($sformatf("job %0d posted after the commit reported generation %0d, expected %0d",
                     last[i].id, last[i].generation, reload_new_gen));
    end
  end
  while (!u_rx.idle()) wait_cycles(8);
  end_checks();
  $display("[%0d] %s: %0d completions on the old generation, %0d on the new", cycle, test_name,
           reload_old_seen, reload_new_seen);
  require_count("old-generation completion", reload_old_seen);
  require_count("new-generation completion", reload_new_seen);
endtask

// Background scrubber: a flip in a resident code is corrected before use
task automatic test_scrub_flip();
  int ids[$];
  logic [31:0] data;
  logic [31:0] kind;
  int waited = 0;
  bit found = 1'b0;
  bit flops;
  int id;
  int word;
  bring_up_tx();
  crn_macro_pkg::find_wrappers("u_code_store.u_pool_ram", ids);
  if (ids.size() != 1) begin
    fail($sformatf("%0d code pool RAM wrappers in the registry, expected 1", ids.size()));
    return;
  end

  // Flip bit 0 of pool word 0, entry 0 of code 0, through the wrapper's address map
  @(negedge clk);
  while (crn_macro_pkg::flip_lock) @(negedge clk);
  crn_macro_pkg::flip_lock = 1'b1;
  if (!crn_macro_pkg::request_flip(ids[0], 0, 0, flops, id, word)) begin
    crn_macro_pkg::flip_lock = 1'b0;
    fail("pool word 0 bit 0 has no storage in the wrapper's address map");
    return;
  end
  $display("[%0d] %s: flipping bit 0 of pool word 0 in %s, %s %0d word %0d", cycle, test_name,
           crn_macro_pkg::wrappers[ids[0]].path, flops ? "flops" : "macro",
           id, word);
  if (!flops) $display("[%0d] %s: macro %s", cycle, test_name, crn_macro_pkg::macros[id].path);
  @(negedge clk);
  crn_macro_pkg::clear_flip();
  crn_macro_pkg::flip_lock = 1'b0;

  // The scrubber corrects it without any job running
  do begin
    wait_cycles(256);
    waited += 256;
    apb_read(REG_POOL_STATUS, data);
  end while (data[15:0] == 0 && waited < SCRUB_WAIT_CYCLES);
  $display("[%0d] %s: POOL_STATUS %08h after %0d cycles", cycle, test_name, data, waited);
  if (data[15:0] == 0) fail("the scrubber corrected no pool entry");
  if (int'(data[15:0]) > 1) fail($sformatf("%0d corrections for one flip", data[15:0]));
  apb_read(REG_LOG_STATUS, data);
  for (int i = 0; i < int'(data[4:0]); i++) begin
    apb_read(REG_LOG_DATA1, kind);
    if (kind[3:0] == FK_CODE_CORRECTED && kind[6:4] == MEM_CODE) found = 1'b1;
    apb_write(REG_LOG_POP, 32'h1);
  end
  if (!found) fail("no corrected code ECC record in the fault log");

  // Frames on the scrubbed code decode as the model says
  run_group(0);
  finish_tx_checks();
  require_status(ST_OK);
endtask

// Reduced builds

task automatic test_tx_unsupported();
  bring_up_tx();
  apb_expect_read(REG_CAPABILITY, CAPABILITY_VALUE);
  if (ENCODER_BUILT) fail("this build has the encoder, the test needs ENABLE_ENCODER = 0");
  run_group(0);
  if (u_tx.valid_cycles != 0) fail($sformatf("tx_tvalid high for %0d cycles", u_tx.valid_cycles));
  require_status(ST_UNSUPPORTED);
  require_status(ST_OK);
endtask

task automatic test_arq_unsupported();
  bring_up_tx();
  apb_expect_read(REG_CAPABILITY, CAPABILITY_VALUE);
  if (TB_ENABLE_ARQ) fail("this build has the combiner, the test needs ENABLE_ARQ = 0");
  run_group(0);
  require_status(ST_UNSUPPORTED);
  require_status(ST_OK);
endtask

task automatic test_stats_absent();
  tb_job job_list[$];
  tb_frame frame_list[$];
  logic [47:0] value;
  bring_up_tx();
  apb_expect_read(REG_CAPABILITY, CAPABILITY_VALUE);
  if (STATS_BUILT) fail("this build has the statistics, the test needs ENABLE_STATS = 0");
  run_group(0);
  apb_write(REG_STATS_SNAP, 32'h1);
  apb_write(REG_STATS_SEL, 32'h0000_0025);
  apb_expect_read(REG_STATS_SEL, 32'h0);
  for (int unit = 0; unit < STATS_RINGS + STATS_CORES; unit++) begin
    for (int counter = 0; counter < RING_COUNTERS; counter++) begin
      read_counter(unit, counter, value);
      if (value != 0) fail($sformatf("STATS unit %0d counter %0d reads %0d", unit, counter, value));
    end
  end
  require_status(ST_OK);
endtask
