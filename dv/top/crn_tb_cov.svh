// Top-level functional coverage

// Job types of the completion cover points
localparam int COV_LINE = 0;
localparam int COV_MEM = 1;
localparam int COV_ARQ = 2;
localparam int COV_TX = 3;

// Phases of a ring at an abort, and state at a reset
localparam int COV_IDLE = 0;
localparam int COV_WAITING = 1;
localparam int COV_LINE_FRAME = 2;
localparam int COV_DECODE = 3;
localparam int COV_REDECODE = 4;
localparam int COV_UNLOAD = 5;
localparam int COV_EGRESS = 6;
localparam int COV_AXI_READ = 7;
localparam int COV_AXI_WRITE = 8;
localparam int COV_APB = 9;

// Sampled values
int cov_z_class;
int cov_mb;
int cov_nb_span;
int cov_nb;
int cov_length;
int cov_count;
int cov_col_degree;
int cov_min_check_degree;
int cov_max_check_degree;
bit cov_shortened;
bit cov_punctured;
bit cov_shift_top;
bit cov_adjacent;
int cov_job_status;
int cov_iterations;
int cov_erasures;
int cov_recovery;
bit cov_old_generation;
bit cov_phase_zero;
int cov_fault_case;
int cov_abort_case;
int cov_reset_point;
int cov_split;
logic [AXI_ID_W-1:0] cov_id;
logic [1:0] cov_resp;

// Geometry of every committed code
covergroup cg_code;
  cp_z: coverpoint cov_z_class {
    bins z16 = {0};
    bins non_power_of_two = {1};
    bins z256 = {2};
    bins other_power_of_two = {3};
  }
  cp_layers: coverpoint cov_mb {
    bins three = {3};
    bins between = {[4:31]};
    bins thirty_two = {32};
  }
  // Every layer needs seven entries in distinct columns and the parity part
  // gives layers 0 and m_b - 1 only two, so n_b - m_b is at least 5
  cp_columns_over_layers: coverpoint cov_nb_span {
    bins fewest = {5};
    bins more = {[6:125]};
  }
  cp_columns: coverpoint cov_nb {
    bins max = {128};
  }
  cp_length: coverpoint cov_length {
    bins max = {32768};
  }
  cp_circulants: coverpoint cov_count {
    bins max = {640};
  }
  cp_column_degree: coverpoint cov_col_degree {
    bins below_eight = {[1:7]};
    bins eight = {8};
  }
  cp_check_degree_min: coverpoint cov_min_check_degree {
    bins seven = {7};
  }
  cp_check_degree_max: coverpoint cov_max_check_degree {
    bins twenty = {20};
  }
  cp_shortened: coverpoint cov_shortened {
    bins no = {0};
    bins yes = {1};
  }
  cp_punctured: coverpoint cov_punctured {
    bins no = {0};
    bins yes = {1};
  }
  cp_shift_top: coverpoint cov_shift_top {
    bins present = {1};
  }
  cp_adjacent: coverpoint cov_adjacent {
    bins present = {1};
  }
  x_rate_matching: cross cp_shortened, cp_punctured;
endgroup

// Completion entries by job type
covergroup cg_entry;
  cp_status: coverpoint cov_job_status {
    bins line_ok = {COV_LINE * 16 + int'(ST_OK)};
    bins line_decode_fail = {COV_LINE * 16 + int'(ST_DECODE_FAIL)};
    bins line_crc_error = {COV_LINE * 16 + int'(ST_CRC_ERROR)};
    bins line_length_error = {COV_LINE * 16 + int'(ST_LENGTH_ERROR)};
    bins line_bad_descriptor = {COV_LINE * 16 + int'(ST_BAD_DESCRIPTOR)};
    bins line_code_invalid = {COV_LINE * 16 + int'(ST_CODE_INVALID)};
    bins line_code_ecc_error = {COV_LINE * 16 + int'(ST_CODE_ECC_ERROR)};
    bins line_dma_write_error = {COV_LINE * 16 + int'(ST_DMA_WRITE_ERROR)};
    bins line_repeat_fault = {COV_LINE * 16 + int'(ST_REPEAT_FAULT)};
    bins line_no_core = {COV_LINE * 16 + int'(ST_NO_CORE)};
    bins line_aborted = {COV_LINE * 16 + int'(ST_ABORTED)};
    bins line_ecc_error = {COV_LINE * 16 + int'(ST_ECC_ERROR)};
    bins mem_ok = {COV_MEM * 16 + int'(ST_OK)};
    bins mem_decode_fail = {COV_MEM * 16 + int'(ST_DECODE_FAIL)};
    bins mem_crc_error = {COV_MEM * 16 + int'(ST_CRC_ERROR)};
    bins mem_bad_descriptor = {COV_MEM * 16 + int'(ST_BAD_DESCRIPTOR)};
    bins mem_code_invalid = {COV_MEM * 16 + int'(ST_CODE_INVALID)};
    bins mem_code_ecc_error = {COV_MEM * 16 + int'(ST_CODE_ECC_ERROR)};
    bins mem_dma_read_error = {COV_MEM * 16 + int'(ST_DMA_READ_ERROR)};
    bins mem_dma_write_error = {COV_MEM * 16 + int'(ST_DMA_WRITE_ERROR)};
    bins mem_repeat_fault = {COV_MEM * 16 + int'(ST_REPEAT_FAULT)};
    bins mem_no_core = {COV_MEM * 16 + int'(ST_NO_CORE)};
    bins mem_aborted = {COV_MEM * 16 + int'(ST_ABORTED)};
    bins mem_ecc_error = {COV_MEM * 16 + int'(ST_ECC_ERROR)};
    bins arq_ok = {COV_ARQ * 16 + int'(ST_OK)};
    bins arq_decode_fail = {COV_ARQ * 16 + int'(ST_DECODE_FAIL)};
    bins arq_crc_error = {COV_ARQ * 16 + int'(ST_CRC_ERROR)};
    bins arq_length_error = {COV_ARQ * 16 + int'(ST_LENGTH_ERROR)};
    bins arq_bad_descriptor = {COV_ARQ * 16 + int'(ST_BAD_DESCRIPTOR)};
    bins arq_code_invalid = {COV_ARQ * 16 + int'(ST_CODE_INVALID)};
    bins arq_code_ecc_error = {COV_ARQ * 16 + int'(ST_CODE_ECC_ERROR)};
    bins arq_dma_read_error = {COV_ARQ * 16 + int'(ST_DMA_READ_ERROR)};
    bins arq_dma_write_error = {COV_ARQ * 16 + int'(ST_DMA_WRITE_ERROR)};
    bins arq_repeat_fault = {COV_ARQ * 16 + int'(ST_REPEAT_FAULT)};
    bins arq_no_core = {COV_ARQ * 16 + int'(ST_NO_CORE)};
    bins arq_aborted = {COV_ARQ * 16 + int'(ST_ABORTED)};
    bins arq_unsupported = {COV_ARQ * 16 + int'(ST_UNSUPPORTED)};
    bins arq_ecc_error = {COV_ARQ * 16 + int'(ST_ECC_ERROR)};
    bins tx_ok = {COV_TX * 16 + int'(ST_OK)};
    bins tx_bad_descriptor = {COV_TX * 16 + int'(ST_BAD_DESCRIPTOR)};
    bins tx_code_invalid = {COV_TX * 16 + int'(ST_CODE_INVALID)};
    bins tx_code_ecc_error = {COV_TX * 16 + int'(ST_CODE_ECC_ERROR)};
    bins tx_dma_read_error = {COV_TX * 16 + int'(ST_DMA_READ_ERROR)};
    bins tx_aborted = {COV_TX * 16 + int'(ST_ABORTED)};
    bins tx_unsupported = {COV_TX * 16 + int'(ST_UNSUPPORTED)};
  }
  cp_phase_zero: coverpoint cov_phase_zero {
    bins wrapped = {1};
  }
  cp_old_generation: coverpoint cov_old_generation {
    bins in_flight = {1};
  }
endgroup

// Decoded receive jobs
covergroup cg_decode;
  cp_iterations: coverpoint cov_iterations {
    bins early_stop_1 = {0};
    bins converged_early = {1};
    bins converged_last = {2};
    bins exhausted = {3};
  }
  cp_erasures: coverpoint cov_erasures {
    bins none = {0};
    bins some = {1};
    bins all = {2};
  }
  cp_recovery: coverpoint cov_recovery {
    bins first_decode = {0};
    bins redecoded = {1};
  }
endgroup

// Fault log records by kind, memory and re-decode
covergroup cg_fault;
  cp_fault: coverpoint cov_fault_case {
    bins acc_parity = {0};
    bins acc_parity_repeat = {1};
    bins msg_parity = {2};
    bins msg_parity_repeat = {3};
    bins layer_parity = {4};
    bins layer_parity_repeat = {5};
    bins watchdog = {6};
    bins watchdog_repeat = {7};
    bins chan_parity = {8};
    bins code_corrected = {9};
    bins code_uncorrectable = {10};
    bins rob_corrected = {11};
    bins rob_uncorrectable = {12};
    bins dma_corrected = {15};
    bins dma_uncorrectable = {16};
    bins dma_read_buffer = {17};
    bins dma_write_buffer = {18};
  }
endgroup

// Ring phase when its abort is written
covergroup cg_abort;
  cp_abort: coverpoint cov_abort_case {
    bins line_idle = {COV_LINE * 16 + COV_IDLE};
    bins line_waiting = {COV_LINE * 16 + COV_WAITING};
    bins line_frame = {COV_LINE * 16 + COV_LINE_FRAME};
    bins line_decode = {COV_LINE * 16 + COV_DECODE};
    bins line_redecode = {COV_LINE * 16 + COV_REDECODE};
    bins line_unload = {COV_LINE * 16 + COV_UNLOAD};
    bins mem_idle = {COV_MEM * 16 + COV_IDLE};
    bins mem_waiting = {COV_MEM * 16 + COV_WAITING};
    bins mem_decode = {COV_MEM * 16 + COV_DECODE};
    bins mem_redecode = {COV_MEM * 16 + COV_REDECODE};
    bins mem_unload = {COV_MEM * 16 + COV_UNLOAD};
    bins tx_idle = {COV_TX * 16 + COV_IDLE};
    bins tx_waiting = {COV_TX * 16 + COV_WAITING};
    bins tx_egress = {COV_TX * 16 + COV_EGRESS};
  }
endgroup

// Design state when reset is asserted
covergroup cg_reset;
  cp_point: coverpoint cov_reset_point {
    bins idle = {COV_IDLE};
    bins line_frame = {COV_LINE_FRAME};
    bins decode = {COV_DECODE};
    bins unload = {COV_UNLOAD};
    bins egress = {COV_EGRESS};
    bins axi_read = {COV_AXI_READ};
    bins axi_write = {COV_AXI_WRITE};
    bins apb = {COV_APB};
  }
endgroup

// AXI responses by client, named by ID
covergroup cg_read_response;
  cp_client: coverpoint cov_id {
    bins descriptor = {RD_DESC};
    bins frame = {RD_FRAME};
    bins arq = {RD_ARQ};
    bins payload = {RD_PAYLOAD};
  }
  cp_resp: coverpoint cov_resp {
    bins okay = {AXI_RESP_OKAY};
    bins slverr = {AXI_RESP_SLVERR};
    bins decerr = {AXI_RESP_DECERR};
  }
  x_client_resp: cross cp_client, cp_resp;
endgroup

covergroup cg_write_response;
  cp_client: coverpoint cov_id {
    bins data = {WR_DATA};
    bins completion = {WR_CPL};
  }
  cp_resp: coverpoint cov_resp {
    bins okay = {AXI_RESP_OKAY};
    bins slverr = {AXI_RESP_SLVERR};
    bins decerr = {AXI_RESP_DECERR};
  }
  x_client_resp: cross cp_client, cp_resp;
endgroup

// Write response delay by client, named by ID: cycles from the burst having
// both its address and its last data beat accepted to its B handshake. The
// design holds BREADY, so a late response is the memory's BVALID late.
int cov_b_delay;

covergroup cg_write_delay;
  cp_client: coverpoint cov_id {
    bins data = {WR_DATA};
    bins completion = {WR_CPL};
  }
  cp_delay: coverpoint cov_b_delay {
    bins prompt = {[0:15]};
    bins late = {[64:$]};
  }
  x_client_delay: cross cp_client, cp_delay;
endgroup

// Bursts split at a 4 KB boundary
covergroup cg_split;
  cp_split: coverpoint cov_split {
    bins read = {0};
    bins write = {1};
  }
endgroup

// Port activity, every cycle out of reset
int cov_reads_in_flight = 0;
int cov_writes_in_flight = 0;

covergroup cg_port @(posedge clk iff rst_n);
  cp_rx_stall: coverpoint rx_tvalid && !rx_tready {
    bins stalled = {1};
  }
  cp_tx_stall: coverpoint tx_tvalid && !tx_tready {
    bins stalled = {1};
  }
  cp_ar_stall: coverpoint axi_arvalid && !axi_arready {
    bins stalled = {1};
  }
  cp_aw_stall: coverpoint axi_awvalid && !axi_awready {
    bins stalled = {1};
  }
  cp_w_stall: coverpoint axi_wvalid && !axi_wready {
    bins stalled = {1};
  }
  cp_reads_in_flight: coverpoint cov_reads_in_flight {
    bins some = {[1:16]};
    bins many = {[17:31]};
    bins max = {AXI_RD_OUTSTANDING};
  }
  cp_writes_in_flight: coverpoint cov_writes_in_flight {
    bins some = {[1:15]};
    bins max = {AXI_WR_OUTSTANDING};
  }
endgroup

cg_code cov_code_group = new();
cg_entry cov_entry_group = new();
cg_decode cov_decode_group = new();
cg_fault cov_fault_group = new();
cg_abort cov_abort_group = new();
cg_reset cov_reset_group = new();
cg_read_response cov_read_group = new();
cg_write_response cov_write_group = new();
cg_split cov_split_group = new();
cg_write_delay cov_write_delay_group = new();
cg_port cov_port_group = new();

// Sample a committed code
function automatic void cov_code(input tb_code code);
  int column_degree[int];
  int layer_degree = 0;
  int previous_column = -1;
  bit previous_end = 1'b0;
  cov_z_class = code.z == 16 ? 0 : (code.z & (code.z - 1)) != 0 ? 1 : code.z == 256 ? 2 : 3;
  cov_mb = code.mb;
  cov_nb_span = code.nb - code.mb;
  cov_nb = code.nb;
  cov_length = code.nb * code.z;
  cov_count = code.count;
  cov_shortened = code.shorten != 0;
  cov_punctured = code.puncture != 0;
  cov_shift_top = 1'b0;
  cov_adjacent = 1'b0;
  cov_col_degree = 0;
  cov_min_check_degree = 1000;
  cov_max_check_degree = 0;

  // Walk the entries layer by layer
  foreach (code.entries[i]) begin
    int column = int'(code.entries[i][6:0]);
    int shift = int'(code.entries[i][14:7]);
    bit layer_end = code.entries[i][15];
    if (shift == code.z - 1) cov_shift_top = 1'b1;
    if (previous_end && column == previous_column) cov_adjacent = 1'b1;
    column_degree[column] = column_degree.exists(column) ? column_degree[column] + 1 : 1;
    layer_degree++;
    if (layer_end) begin
      if (layer_degree < cov_min_check_degree) cov_min_check_degree = layer_degree;
      if (layer_degree > cov_max_check_degree) cov_max_check_degree = layer_degree;
      layer_degree = 0;
    end
    previous_column = column;
    previous_end = layer_end;
  end
  foreach (column_degree[column]) begin
    if (column_degree[column] > cov_col_degree) cov_col_degree = column_degree[column];
  end
  cov_code_group.sample();
endfunction

// Sample a completion entry against its descriptor and code
function automatic void cov_entry(input tb_job job, input logic [255:0] entry);
  int job_type;
  int status = int'(entry[7:0]);
  int code_id = int'(entry[19:16]);
  int iterations = int'(entry[15:8]);
  int maximum = int'(job.desc[11:4]);
  int erasures = int'(entry[191:160]);
  logic [7:0] generation = entry[27:20];
  case (job.kind)
    int'(RING_RX_LINE): job_type = job.desc[15] ? COV_ARQ : COV_LINE;
    int'(RING_RX_MEM): job_type = COV_MEM;
    default: job_type = COV_TX;
  endcase
  cov_job_status = job_type * 16 + status;
  cov_phase_zero = !entry[31];
  cov_old_generation = generation != 0 && code_gen.exists(code_id) && code_gen[code_id] != generation;
  cov_entry_group.sample();

  // Decoded receive jobs only
  if (job_type == COV_TX || status > int'(ST_CRC_ERROR)) return;
  if (entry[28] && iterations == 1) cov_iterations = 0;
  else if (entry[28] && iterations < maximum) cov_iterations = 1;
  else if (entry[28]) cov_iterations = 2;
  else cov_iterations = 3;
  cov_erasures = 1;
  if (erasures == 0) begin
    cov_erasures = 0;
  end else if (codes.exists(code_id)) begin
    tb_code code = codes[code_id];
    if (erasures == code.nb * code.z - code.shorten - code.puncture) cov_erasures = 2;
  end
  cov_recovery = int'(entry[85]);
  cov_decode_group.sample();
endfunction

// Sample a fault log record
function automatic void cov_fault(input logic [3:0] kind, input logic [2:0] source,
                                  input bit repeat_fault);
  cov_fault_case = -1;
  case (kind)
    FK_PARITY: begin
      case (source)
        MEM_ACC: cov_fault_case = 0;
        MEM_MSG: cov_fault_case = 2;
        MEM_LAYER: cov_fault_case = 4;
        default: cov_fault_case = -1;
      endcase
      if (cov_fault_case >= 0 && repeat_fault) cov_fault_case++;
    end
    FK_WATCHDOG: cov_fault_case = repeat_fault ? 7 : 6;
    FK_CHAN_PARITY: cov_fault_case = 8;
    FK_CODE_CORRECTED: cov_fault_case = 9;
    FK_CODE_UNCORR: cov_fault_case = 10;
    FK_RAM_CORRECTED, FK_RAM_UNCORR: begin
      case (source)
        MEM_ROB: cov_fault_case = 11;
        MEM_DMA: cov_fault_case = 15;
        default: cov_fault_case = -1;
      endcase
      if (cov_fault_case >= 0 && kind == FK_RAM_UNCORR) cov_fault_case++;
    end
    FK_DMA_READ: cov_fault_case = 17;
    FK_DMA_WRITE: cov_fault_case = 18;
    default: cov_fault_case = -1;
  endcase
  cov_fault_group.sample();
endfunction

// Egress frame in progress
bit cov_tx_in_frame = 1'b0;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) cov_tx_in_frame <= 1'b0;
  else if (tx_tvalid && tx_tready) cov_tx_in_frame <= !tx_tlast;
end

// Decode or unload of one ring running on any core
function automatic bit cov_core_busy(input int ring, input bit unload, input bit retried);
  for (int c = 0; c < NUM_CORES && c < crn_tb_probe_pkg::PROBE_CORES; c++) begin
    if (unload) begin
      if (crn_tb_probe_pkg::unload_starts[c] > crn_tb_probe_pkg::unload_done_count[c]
          && (ring < 0 || crn_tb_probe_pkg::core_ring[c] == ring)) return 1'b1;
    end else if (crn_tb_probe_pkg::core_running[c]
        && (ring < 0 || crn_tb_probe_pkg::core_ring[c] == ring)
        && crn_tb_probe_pkg::core_retried[c] == retried) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Sample every phase a ring is in when its abort is written
function automatic void cov_abort(input int ring);
  int job_type;
  bit busy = 1'b0;
  case (ring_kind[ring])
    int'(RING_RX_LINE): job_type = COV_LINE;
    int'(RING_RX_MEM): job_type = COV_MEM;
    default: job_type = COV_TX;
  endcase
  if (ring_pending[ring].size() == 0) begin
    cov_abort_case = job_type * 16 + COV_IDLE;
    cov_abort_group.sample();
    return;
  end
  if (job_type == COV_TX && cov_tx_in_frame) begin
    cov_abort_case = job_type * 16 + COV_EGRESS;
    cov_abort_group.sample();
    busy = 1'b1;
  end
  if (job_type == COV_LINE && !u_rx.frame_start && rx_tdest == RING_W'(ring)) begin
    cov_abort_case = job_type * 16 + COV_LINE_FRAME;
    cov_abort_group.sample();
    busy = 1'b1;
  end
  if (job_type != COV_TX && cov_core_busy(ring, 1'b0, 1'b0)) begin
    cov_abort_case = job_type * 16 + COV_DECODE;
    cov_abort_group.sample();
    busy = 1'b1;
  end
  if (job_type != COV_TX && cov_core_busy(ring, 1'b0, 1'b1)) begin
    cov_abort_case = job_type * 16 + COV_REDECODE;
    cov_abort_group.sample();
    busy = 1'b1;
  end
  if (job_type != COV_TX && cov_core_busy(ring, 1'b1, 1'b0)) begin
    cov_abort_case = job_type * 16 + COV_UNLOAD;
    cov_abort_group.sample();
    busy = 1'b1;
  end
  if (!busy) begin
    cov_abort_case = job_type * 16 + COV_WAITING;
    cov_abort_group.sample();
  end
endfunction

// Sample one reset point
function automatic void cov_reset_sample(input int point);
  cov_reset_point = point;
  cov_reset_group.sample();
endfunction

// Watch the APB port for ring aborts
always @(posedge clk) begin
  automatic int offset = int'(apb_paddr) - int'(REG_RING_BASE);
  if (rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr
      && apb_pwdata[1] && offset >= 0 && offset < int'(REG_RING_STRIDE) * NUM_RINGS
      && offset % int'(REG_RING_STRIDE) == int'(RING_CONTROL)) begin
    cov_abort(offset / int'(REG_RING_STRIDE));
  end
end

// Classify the state at every reset after the first
always @(negedge rst_n) begin
  if (cycle > 64'd20) begin
    automatic bit busy = 1'b0;
    if (!u_rx.frame_start) begin
      cov_reset_sample(COV_LINE_FRAME);
      busy = 1'b1;
    end
    if (cov_core_busy(-1, 1'b0, 1'b0) || cov_core_busy(-1, 1'b0, 1'b1)) begin
      cov_reset_sample(COV_DECODE);
      busy = 1'b1;
    end
    if (cov_core_busy(-1, 1'b1, 1'b0)) begin
      cov_reset_sample(COV_UNLOAD);
      busy = 1'b1;
    end
    if (cov_tx_in_frame) begin
      cov_reset_sample(COV_EGRESS);
      busy = 1'b1;
    end
    if (cov_reads_in_flight > 0) begin
      cov_reset_sample(COV_AXI_READ);
      busy = 1'b1;
    end
    if (cov_writes_in_flight > 0) begin
      cov_reset_sample(COV_AXI_WRITE);
      busy = 1'b1;
    end
    if (apb_psel) begin
      cov_reset_sample(COV_APB);
      busy = 1'b1;
    end
    if (!busy) cov_reset_sample(COV_IDLE);
  end
end

// Count bursts in flight at the port
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    cov_reads_in_flight <= 0;
    cov_writes_in_flight <= 0;
  end else begin
    cov_reads_in_flight <= cov_reads_in_flight + int'(axi_arvalid && axi_arready)
        - int'(axi_rvalid && axi_rready && axi_rlast);
    cov_writes_in_flight <= cov_writes_in_flight + int'(axi_awvalid && axi_awready)
        - int'(axi_bvalid && axi_bready);
  end
end

// Sample responses per client
always @(posedge clk) begin
  if (rst_n && axi_rvalid && axi_rready) begin
    cov_id = axi_rid;
    cov_resp = axi_rresp;
    cov_read_group.sample();
  end
  if (rst_n && axi_bvalid && axi_bready) begin
    cov_id = axi_bid;
    cov_resp = axi_bresp;
    cov_write_group.sample();
  end
end

// Find a short burst that ends at 4 KB and continues on the same ID
logic [AXI_ADDR_W-1:0] cov_read_end[1 << AXI_ID_W] = '{default: '1};
logic [AXI_ADDR_W-1:0] cov_write_end[1 << AXI_ID_W] = '{default: '1};

always @(posedge clk) begin
  automatic int read_bytes = (int'(axi_arlen) + 1) * BEAT_BYTES;
  automatic int write_bytes = (int'(axi_awlen) + 1) * BEAT_BYTES;
  if (rst_n && axi_arvalid && axi_arready) begin
    if (cov_read_end[axi_arid] == axi_araddr && axi_araddr[11:0] == 12'd0) begin
      cov_split = 0;
      cov_split_group.sample();
    end
    cov_read_end[axi_arid] = int'(axi_arlen) + 1 < AXI_BURST_MAX
        ? axi_araddr + AXI_ADDR_W'(read_bytes) : '1;
  end
  if (rst_n && axi_awvalid && axi_awready) begin
    if (cov_write_end[axi_awid] == axi_awaddr && axi_awaddr[11:0] == 12'd0) begin
      cov_split = 1;
      cov_split_group.sample();
    end
    cov_write_end[axi_awid] = int'(axi_awlen) + 1 < AXI_BURST_MAX
        ? axi_awaddr + AXI_ADDR_W'(write_bytes) : '1;
  end
end

// Write bursts complete in AW order, W beats carry no ID: the n-th WLAST
// belongs to the n-th AW. A burst is complete once both are accepted, and its
// B response comes in order within its ID.
logic [AXI_ID_W-1:0] cov_aw_id[$];
logic [63:0]         cov_aw_cycle[$];
logic [63:0]         cov_wlast_cycle[$];
logic [63:0]         cov_b_ready_cycle[1 << AXI_ID_W][$];
int unsigned         cov_b_late[1 << AXI_ID_W];
int unsigned         cov_b_prompt[1 << AXI_ID_W];

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    cov_aw_id.delete();
    cov_aw_cycle.delete();
    cov_wlast_cycle.delete();
    for (int id = 0; id < (1 << AXI_ID_W); id++) cov_b_ready_cycle[id].delete();
  end else begin
    if (axi_bvalid && axi_bready && cov_b_ready_cycle[axi_bid].size() > 0) begin
      automatic logic [63:0] ready = cov_b_ready_cycle[axi_bid].pop_front();
      cov_id = axi_bid;
      cov_b_delay = int'(cycle - ready);
      if (cov_b_delay >= 64) cov_b_late[axi_bid]++;
      if (cov_b_delay <= 15) cov_b_prompt[axi_bid]++;
      cov_write_delay_group.sample();
    end
    if (axi_awvalid && axi_awready) begin
      cov_aw_id.push_back(axi_awid);
      cov_aw_cycle.push_back(cycle);
    end
    if (axi_wvalid && axi_wready && axi_wlast) cov_wlast_cycle.push_back(cycle);
    while (cov_aw_id.size() > 0 && cov_wlast_cycle.size() > 0) begin
      automatic logic [63:0] aw = cov_aw_cycle.pop_front();
      automatic logic [63:0] w = cov_wlast_cycle.pop_front();
      cov_b_ready_cycle[cov_aw_id.pop_front()].push_back(aw > w ? aw : w);
    end
  end
end

final begin
  $display("%s: cover: B responses of the data writes %0d prompt (15 cycles or less) and %0d late (64 or more), of the completion writes %0d prompt and %0d late",
           test_name, cov_b_prompt[AXI_ID_W'(WR_DATA)], cov_b_late[AXI_ID_W'(WR_DATA)],
           cov_b_prompt[AXI_ID_W'(WR_CPL)], cov_b_late[AXI_ID_W'(WR_CPL)]);
end
