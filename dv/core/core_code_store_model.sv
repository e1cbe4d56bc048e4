// Code store model for the decoder-core testbench

module core_code_store_model
  import crn_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        seq_code_req_valid,
    input  logic      [POOL_WORD_W-1:0] seq_code_req_word,
    output logic                        code_seq_req_ready,
    output logic                        code_seq_rsp_valid,
    output code_rsp_t                   code_seq_rsp
);

  // Entries of the case's code from entry 0, and one entry that can be marked
  // uncorrectable
  logic [ENTRY_DATA_W-1:0] entries[CODE_ENTRIES_MAX + ENTRIES_PER_WORD];
  int entry_count = 0;
  int bad_entry = -1;
  int ready_pct = 80;
  int latency_min = 1;
  int latency_max = 8;
  longint requests = 0;

  longint cycle = 0;
  longint due_time[$];
  int due_word[$];
  longint last_due = 0;

  function automatic void clear();
    foreach (entries[i]) entries[i] = '0;
    entry_count = 0;
    bad_entry   = -1;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    code_seq_req_ready <= ($urandom_range(1, 100) <= ready_pct);
  end

  // Answer in grant order, 1 to 8 cycles after the grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_time.delete();
      due_word.delete();
      code_seq_rsp_valid <= 1'b0;
      code_seq_rsp <= '0;
    end else begin
      longint when;
      code_seq_rsp_valid <= 1'b0;
      if (due_time.size() != 0 && due_time[0] <= cycle + 1) begin
        int word;
        word = due_word.pop_front();
        void'(due_time.pop_front());
        code_seq_rsp_valid <= 1'b1;
        for (int slot = 0; slot < ENTRIES_PER_WORD; slot++) begin
          int index;
          index = word * ENTRIES_PER_WORD + slot;
          if (index < CODE_ENTRIES_MAX + ENTRIES_PER_WORD) begin
            code_seq_rsp.entry[slot] <= code_entry_t'(entries[index]);
          end else begin
            code_seq_rsp.entry[slot] <= '0;
          end
          code_seq_rsp.uncorrectable[slot] <= (index == bad_entry);
        end
      end
      if (seq_code_req_valid && code_seq_req_ready) begin
        when = cycle + longint'($urandom_range(latency_min, latency_max - 1));
        if (when <= last_due) when = last_due + 1;
        last_due = when;
        due_time.push_back(when);
        due_word.push_back(int'(seq_code_req_word));
        requests++;
      end
    end
  end

endmodule
