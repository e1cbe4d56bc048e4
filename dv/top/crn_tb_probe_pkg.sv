// Records of the dispatcher and core probes

// verilator lint_save
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

package crn_tb_probe_pkg;

  localparam int PROBE_CORES = 4;

  // Decode started by the dispatcher
  typedef struct {
    int          core;
    int          buffer;
    int          ring;
    int          index;
    bit          retried;
    bit          first;
    longint      stamp;
  } start_record_t;

  start_record_t starts[$];

  // Job each core runs, cleared when its decode ends
  bit     core_running[PROBE_CORES];
  int     core_ring[PROBE_CORES];
  int     core_index[PROBE_CORES];
  int     core_buffer[PROBE_CORES];
  bit     core_retried[PROBE_CORES];

  // Column stream of each core: decode end, unload passes and columns taken
  int     done_count[PROBE_CORES];
  int     unload_starts[PROBE_CORES];
  int     unload_done_count[PROBE_CORES];
  int     release_count[PROBE_CORES];
  int     last_column[PROBE_CORES];
  int     columns_taken[PROBE_CORES];

  function automatic void clear();
    starts.delete();
    for (int c = 0; c < PROBE_CORES; c++) begin
      core_running[c] = 1'b0;
      done_count[c] = 0;
      unload_starts[c] = 0;
      unload_done_count[c] = 0;
      release_count[c] = 0;
      last_column[c] = -1;
      columns_taken[c] = 0;
    end
  endfunction

endpackage

// verilator lint_restore
