// Unload testbench record and memory checks

function automatic void expect_field(input string name, input longint got, input longint want);
  if (got != want) begin
    $display("ERROR case %0d %s %0d expected %0d", case_index, name, got, want);
    case_errors++;
  end
endfunction

function automatic void check_record();
  expect_field("status", longint'(unld_rob_rec.status), exp_status);
  expect_field("crc_present", longint'(unld_rob_rec.crc_present), exp_crc_present);
  expect_field("crc_match", longint'(unld_rob_rec.crc_match), exp_crc_match);
  expect_field("corrected", longint'(unld_rob_rec.corrected), exp_corrected);
  expect_field("erasures", longint'(unld_rob_rec.erasures), exp_erasures);
  expect_field("bytes_out", longint'(unld_rob_rec.bytes_out), exp_bytes);
  expect_field("iterations", longint'(unld_rob_rec.iterations), iterations);
  expect_field("unsat", longint'(unld_rob_rec.unsat), unsat);
  expect_field("converged", longint'(unld_rob_rec.converged), converged);
  expect_field("tag", longint'(unld_rob_rec.tag), longint'(tag));
  expect_field("core", longint'(unld_rob_rec.core), core);
  expect_field("desc_index", longint'(unld_rob_rec.desc_index), case_index);
  expect_field("ring", longint'(unld_rob_rec.ring), case_index % NUM_RINGS);
  expect_field("rob_index", longint'(unld_rob_index), case_index % ROB_RECORDS);
  expect_field("retried", longint'(unld_rob_rec.retried), case_index % 2);
  expect_field("code_id", longint'(unld_rob_rec.code_id), case_index % NUM_CODES);
endfunction

// Compare what reached memory with the expected images
task automatic check_memory(input logic [AXI_ADDR_W-1:0] addr_out,
                            input logic [AXI_ADDR_W-1:0] addr_save, input int untrusted);
  int want_requests;
  int errors;
  int save_request;
  // An empty output is not requested
  want_requests = int'(exp_out_beats > 0) + int'(exp_save_beats > 0);
  save_request  = int'(exp_out_beats > 0);
  if (requests.size() != want_requests) begin
    $display("ERROR case %0d made %0d write requests, expected %0d", case_index, requests.size(),
             want_requests);
    case_errors++;
    return;
  end
  if (exp_out_beats > 0) begin
    expect_field("output address", longint'(requests[0].addr), longint'(addr_out));
    expect_field("output beats", longint'(requests[0].beats), exp_out_beats);
  end
  if (exp_save_beats > 0) begin
    expect_field("save address", longint'(requests[save_request].addr), longint'(addr_save));
    expect_field("save beats", longint'(requests[save_request].beats), exp_save_beats);
  end
  expect_field("beats written", beats_seen.size(), exp_out_beats + exp_save_beats);
  errors = 0;
  for (int b = 0; b < beats_seen.size(); b++) begin
    logic [AXI_DATA_W-1:0] want;
    want = (b < exp_out_beats) ? exp_out[b] : exp_save[b-exp_out_beats];
    if (b != untrusted && beats_seen[b] !== want) begin
      if (errors < 3)
        $display(
            "ERROR case %0d beat %0d\n  got  %h\n  want %h", case_index, b, beats_seen[b], want
        );
      errors++;
    end
  end
  if (errors != 0) case_errors++;
endtask

// One record for a flipped word, none otherwise
task automatic check_queue_log(input flip_mode_e flip, input int address);
  int want;
  want = (flip == FLIP_NONE) ? 0 : 1;
  expect_field("queue log records", log_events.size(), want);
  expect_field("queue log lost", log_lost, 0);
  if (want == 0 || log_events.size() != 1) return;
  expect_field("queue log kind", longint'(log_events[0].kind),
               (flip == FLIP_DOUBLE) ? longint'(FK_RAM_UNCORR) : longint'(FK_RAM_CORRECTED));
  expect_field("queue log source", longint'(log_events[0].source), 6);
  expect_field("queue log address", longint'(log_events[0].addr), address);
  expect_field("queue log ring", longint'(log_events[0].ring), case_index % NUM_RINGS);
  expect_field("queue log desc_index", longint'(log_events[0].desc_index), case_index);
endtask

function automatic string flip_label(input flip_mode_e flip, input int beat, input int address);
  if (flip == FLIP_NONE) return "";
  return $sformatf(
      ", %s flip of beat %0d in queue word %0d",
      (flip == FLIP_DOUBLE) ? "double" : "single",
      beat,
      address
  );
endfunction
