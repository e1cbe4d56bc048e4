// Vector reader of the transmit path testbench

task automatic load(input string path);
  int fd = $fopen(path, "r");
  string key;
  int values[12];
  logic [255:0] wide;
  logic [63:0] narrow;
  int code_base;
  int code_entries;
  if (fd == 0) $fatal(1, "cannot open %s", path);
  while ($fscanf(fd, "%s", key) == 1 && key != "end") begin
    case (key)
      "code": begin
        void'($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d", values[0], values[1],
                      values[2], values[3], values[4], values[5], values[6], values[7],
                      values[8], values[9], values[10], values[11]));
        params[values[0]] = '0;
        params[values[0]].code_id = CODE_ID_W'(values[0]);
        params[values[0]].generation = GEN_W'(values[0] + 1);
        params[values[0]].z = Z_W'(values[1]);
        params[values[0]].n_b = NB_W'(values[2]);
        params[values[0]].m_b = MB_W'(values[3]);
        params[values[0]].base = POOL_ENTRY_W'(values[4]);
        params[values[0]].count = ENTRY_CNT_W'(values[5]);
        params[values[0]].shorten = POS_W'(values[6]);
        params[values[0]].puncture = POS_W'(values[7]);
        params[values[0]].crc_en = values[8] != 0;
        params[values[0]].parity_row = LAYER_W'(values[9]);
        params[values[0]].parity_shift = SHIFT_W'(values[10]);
        params_valid[values[0]] = 1'b1;
        first_word[values[4] / ENTRIES_PER_WORD] = values[0];
        code_base = values[4];
        if (values[11] >= 0) pool_bad[code_base+values[11]] = 1'b1;
        code_entries = values[5];
        for (int i = 0; i < code_entries; i++) begin
          void'($fscanf(fd, "%s %h", key, narrow));
          pool[code_base+i] = narrow[25:0];
        end
      end
      "job": begin
        automatic tb_job_t job;
        void'($fscanf(fd, "%d %d %h %d %d %d %d %d %d", job.ring, job.code_id, values[0],
                      job.dest, job.status, job.error_beat, job.ecc_beat, values[1], values[2]));
        job.tag = 32'(values[0]);
        job.addr = 48'(jobs.size()) << 16;
        for (int i = 0; i < values[1]; i++) begin
          void'($fscanf(fd, "%s %h", key, wide));
          job.payload.push_back(wide);
        end
        for (int i = 0; i < values[2]; i++) begin
          void'($fscanf(fd, "%s %h", key, narrow));
          job.beats.push_back(narrow);
        end
        ring_queue[job.ring-FIRST_RING].push_back(jobs.size());
        jobs.push_back(job);
      end
      default: $fatal(1, "vectors: unknown key %s", key);
    endcase
  end
  $fclose(fd);
endtask
