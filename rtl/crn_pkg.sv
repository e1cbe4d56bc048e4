// Caroni-LDPC shared definitions

package crn_pkg;

  // Subsystem sizes
  localparam int LANES_MAX = 256;
  localparam int NUM_RINGS = 8;
  localparam int RING_W = 3;
  localparam int NUM_CORES_MAX = 4;
  localparam int CORE_W = 2;

  // Code limits
  localparam int COL_MAX = 128;
  localparam int COL_W = 7;
  localparam int NB_W = 8;
  localparam int LAYER_MAX = 32;
  localparam int LAYER_W = 5;
  localparam int MB_W = 6;
  localparam int Z_MIN = 16;
  localparam int Z_W = 9;
  localparam int SHIFT_W = 8;
  localparam int ROW_DEG_MIN = 7;
  localparam int ROW_DEG_MAX = 20;
  localparam int PLACE_W = 5;
  localparam int COL_DEG_MAX = 8;
  localparam int CODE_ENTRIES_MAX = 640;
  localparam int ENTRY_CNT_W = 10;
  localparam int N_MAX = 32768;
  localparam int POS_W = 16;
  localparam int LEN_W = 17;
  localparam int NUM_CODES = 16;
  localparam int CODE_ID_W = 4;
  localparam int GEN_W = 8;
  localparam int WEIGHTS = 16;
  localparam int WEIGHT_W = 2;
  localparam int ITER_W = 8;
  localparam int UNSAT_W = 16;

  // Code pool
  localparam int POOL_ENTRIES = 12288;
  localparam int POOL_ENTRY_W = 14;
  localparam int POOL_WORDS = 1536;
  localparam int POOL_WORD_W = 11;
  localparam int ENTRIES_PER_WORD = 8;
  localparam int ENTRY_DATA_W = 26;
  localparam int ENTRY_ECC_W = 6;
  localparam int ENTRY_W = 32;

  // Core memories
  localparam int EDGES_PER_MSG_WORD = 4;
  localparam int MSG_WORDS = 184;
  localparam int MSG_ADDR_W = 8;
  localparam int PARITY_SLICE = 64;
  localparam int LAYER_BUF_DEPTH = 32;
  localparam int CHAN_BUFS = 2;
  // Channel buffer select: buffers 0 and 1, and the spare that only
  // re-decode and move copies may fill
  localparam int CHAN_SEL_W = 2;
  localparam logic [CHAN_SEL_W-1:0] CHAN_SPARE = 2'd2;

  // Reorder buffer
  localparam int ROB_PER_RING = 32;
  localparam int ROB_SLOT_W = 5;
  localparam int ROB_RECORDS = NUM_RINGS * ROB_PER_RING;
  localparam int ROB_ADDR_W = RING_W + ROB_SLOT_W;

  // Bus widths
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int AXI_ADDR_W = 48;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_BURST_MAX = 16;
  localparam int AXI_RD_OUTSTANDING = 32;
  localparam int AXI_WR_OUTSTANDING = 16;
  localparam int STREAM_W = 64;
  localparam int BEATS_W = 12;
  localparam int BEAT_BYTES = 32;
  localparam int DESC_BYTES = 32;
  localparam int CPL_BYTES = 32;
  localparam int RING_IDX_W = 16;
  localparam int RING_LOG2_MAX = 12;

  // Ring types and states
  typedef enum logic [1:0] {
    RING_RX_LINE = 2'd0,
    RING_RX_MEM  = 2'd1,
    RING_TX      = 2'd2,
    RING_TYPE_RSVD = 2'd3
  } ring_type_e;

  typedef enum logic [2:0] {
    RING_DISABLED = 3'd0,
    RING_RUNNING  = 3'd1,
    RING_STOPPING = 3'd2,
    RING_STOPPED  = 3'd3,
    RING_ERROR    = 3'd4
  } ring_state_e;

  // Completion status codes
  typedef enum logic [7:0] {
    ST_OK             = 8'd0,
    ST_DECODE_FAIL    = 8'd1,
    ST_CRC_ERROR      = 8'd2,
    ST_LENGTH_ERROR   = 8'd3,
    ST_BAD_DESCRIPTOR = 8'd4,
    ST_CODE_INVALID   = 8'd5,
    ST_CODE_ECC_ERROR = 8'd6,
    ST_DMA_READ_ERROR = 8'd7,
    ST_DMA_WRITE_ERROR = 8'd8,
    ST_REPEAT_FAULT   = 8'd9,
    ST_NO_CORE        = 8'd10,
    ST_ABORTED        = 8'd11,
    ST_UNSUPPORTED    = 8'd12,
    ST_CORE_FAULT     = 8'd13,
    ST_ECC_ERROR      = 8'd14
  } status_e;

  // Code entry, 26 data bits
  typedef struct packed {
    logic [9:0]         reserved;
    logic               eol;
    logic [SHIFT_W-1:0] shift;
    logic [COL_W-1:0]   col;
  } code_entry_t;

  // Code parameters as held in the code table and copied into a job
  typedef struct packed {
    logic [CODE_ID_W-1:0]    code_id;
    logic [GEN_W-1:0]        generation;
    logic [Z_W-1:0]          z;
    logic [NB_W-1:0]         n_b;
    logic [MB_W-1:0]         m_b;
    logic [POOL_ENTRY_W-1:0] base;
    logic [ENTRY_CNT_W-1:0]  count;
    logic [POS_W-1:0]        shorten;
    logic [POS_W-1:0]        puncture;
    logic                    crc_en;
    logic [2*WEIGHTS-1:0]    weights;
    logic [LAYER_W-1:0]      parity_row;
    logic [SHIFT_W-1:0]      parity_shift;
  } code_params_t;

  // Descriptor control word
  typedef struct packed {
    logic [12:0]          reserved;
    logic [RING_W-1:0]    tx_dest;
    logic                 combine;
    logic                 save_on_fail;
    logic                 whole_codeword;
    logic                 early_term;
    logic [ITER_W-1:0]    max_iter;
    logic [CODE_ID_W-1:0] code_id;
  } desc_ctrl_t;

  // Descriptor, 32 bytes, byte 0 in bits 7:0
  typedef struct packed {
    logic [63:0] addr_save;
    logic [63:0] addr_in;
    logic [63:0] addr_out;
    logic [31:0] tag;
    desc_ctrl_t  ctrl;
  } descriptor_t;

  // Completion record without the phase bit
  typedef struct packed {
    logic [31:0]             bytes_out;
    logic [31:0]             erasures;
    logic [31:0]             corrected;
    logic [UNSAT_W-1:0]      unsat;
    logic                    retried;
    logic [CORE_W-1:0]       core;
    logic [RING_W-1:0]       ring;
    logic [RING_IDX_W-1:0]   desc_index;
    logic [31:0]             tag;
    logic                    crc_match;
    logic                    crc_present;
    logic                    converged;
    logic [GEN_W-1:0]        generation;
    logic [CODE_ID_W-1:0]    code_id;
    logic [ITER_W-1:0]       iterations;
    status_e                 status;
  } cpl_rec_t;

  // Completion entry as written to memory, byte 0 in bits 7:0
  function automatic logic [AXI_DATA_W-1:0] cpl_entry_pack(input cpl_rec_t rec, input logic phase);
    logic [AXI_DATA_W-1:0] entry;
    entry = '0;
    entry[7:0]     = rec.status;
    entry[15:8]    = rec.iterations;
    entry[19:16]   = rec.code_id;
    entry[27:20]   = rec.generation;
    entry[28]      = rec.converged;
    entry[29]      = rec.crc_present;
    entry[30]      = rec.crc_match;
    entry[31]      = phase;
    entry[63:32]   = rec.tag;
    entry[79:64]   = rec.desc_index;
    entry[82:80]   = rec.ring;
    entry[84:83]   = rec.core;
    entry[85]      = rec.retried;
    entry[111:96]  = rec.unsat;
    entry[159:128] = rec.corrected;
    entry[191:160] = rec.erasures;
    entry[223:192] = rec.bytes_out;
    return entry;
  endfunction

  // Column word, two 32-byte beats: hard bits then erasure flags
  typedef struct packed {
    logic [LANES_MAX-1:0] erase;
    logic [LANES_MAX-1:0] hard;
  } col_word_t;

  // Load bus beat, one column word into one channel buffer
  typedef struct packed {
    logic [CORE_W-1:0]     core;
    logic [CHAN_SEL_W-1:0] buffer;
    logic [COL_W-1:0]      col;
    logic                  last;
    col_word_t             word;
  } load_beat_t;

  // Job as it moves from creation to completion
  typedef enum logic [1:0] {
    JOB_LINE = 2'd0,
    JOB_MEM  = 2'd1,
    JOB_TX   = 2'd2
  } job_kind_e;

  typedef struct packed {
    job_kind_e               kind;
    logic [RING_W-1:0]       ring;
    logic [ROB_SLOT_W-1:0]   slot;
    logic [RING_IDX_W-1:0]   desc_index;
    descriptor_t             desc;
  } job_t;

  // Decode job handed to a core
  typedef struct packed {
    logic [ROB_ADDR_W-1:0] rob_index;
    logic [CHAN_SEL_W-1:0] buffer;
    logic [ITER_W-1:0]     max_iter;
    logic                  early_term;
    code_params_t          code;
  } core_job_t;

  // Ternary messages, sign and magnitude
  localparam logic [1:0] TERN_ZERO = 2'b00;
  localparam logic [1:0] TERN_PLUS = 2'b01;
  localparam logic [1:0] TERN_MINUS = 2'b11;

  // Entry fields kept in the layer buffer
  typedef struct packed {
    logic [COL_W-1:0]      col;
    logic [SHIFT_W-1:0]    inv_shift;
    logic [MSG_ADDR_W-1:0] msg_word;
    logic [1:0]            slot;
    logic                  eol;
    logic                  iter_last;
  } lbuf_side_t;

  // First-phase entry fields carried with an issued entry
  typedef struct packed {
    logic [COL_W-1:0]      col;
    logic [SHIFT_W-1:0]    shift;
    logic [SHIFT_W-1:0]    inv_shift;
    logic [MSG_ADDR_W-1:0] msg_word;
    logic [1:0]            slot;
    logic [PLACE_W-1:0]    place;
    logic                  eol;
    logic                  iter_last;
    logic                  layer_first;
    logic                  msg_read;
    logic                  msg_zero;
    logic                  fresh;
    logic [WEIGHT_W-1:0]   weight;
    logic [ITER_W-1:0]     iter;
  } issue_ctl_t;

  function automatic logic [1:0] ternary_of(input logic signed [5:0] value);
    if (value == 6'sd0) return TERN_ZERO;
    else if (value < 6'sd0) return TERN_MINUS;
    else return TERN_PLUS;
  endfunction

  function automatic logic signed [5:0] value_of(input logic [1:0] code);
    if (code == TERN_PLUS) return 6'sd1;
    else if (code == TERN_MINUS) return -6'sd1;
    else return 6'sd0;
  endfunction

  function automatic logic signed [5:0] channel_term(input logic [WEIGHT_W-1:0] weight,
                                                     input logic hard, input logic erase);
    logic signed [5:0] scaled;
    scaled = $signed({4'b0000, weight});
    if (erase) return 6'sd0;
    else if (hard) return -scaled;
    else return scaled;
  endfunction

  // Memory and source identifiers for faults and log records
  typedef enum logic [2:0] {
    MEM_ACC   = 3'd0,
    MEM_MSG   = 3'd1,
    MEM_CHAN  = 3'd2,
    MEM_LAYER = 3'd3,
    MEM_CODE  = 3'd4,
    MEM_ROB   = 3'd5,
    MEM_STAGE = 3'd6,
    MEM_DMA   = 3'd7
  } mem_id_e;

  typedef enum logic [3:0] {
    FK_PARITY         = 4'd0,
    FK_WATCHDOG       = 4'd1,
    FK_CHAN_PARITY    = 4'd2,
    FK_CODE_CORRECTED = 4'd3,
    FK_CODE_UNCORR    = 4'd4,
    FK_DMA_READ       = 4'd5,
    FK_DMA_WRITE      = 4'd6,
    FK_RAM_CORRECTED  = 4'd7,
    FK_RAM_UNCORR     = 4'd8
  } fault_kind_e;

  // Decode result reported by a core
  typedef struct packed {
    logic [ITER_W-1:0]  iterations;
    logic               converged;
    logic [UNSAT_W-1:0] unsat;
    logic               fault;
    logic               code_ecc;
    mem_id_e            fault_mem;
    logic [15:0]        fault_addr;
  } core_result_t;

  // Unload request from the dispatcher
  typedef struct packed {
    logic [CORE_W-1:0]     core;
    logic [CHAN_SEL_W-1:0] buffer;
    logic [ROB_ADDR_W-1:0] rob_index;
    logic                  retried;
    job_t                  job;
    code_params_t          code;
    core_result_t          result;
  } unld_job_t;

  // Event for the fault log
  typedef struct packed {
    logic                  repeat_fault;
    fault_kind_e           kind;
    mem_id_e               source;
    logic [CORE_W-1:0]     core;
    logic [15:0]           addr;
    logic [RING_W-1:0]     ring;
    logic [RING_IDX_W-1:0] desc_index;
  } fault_event_t;

  // Code store response, one pool word of eight entries
  typedef struct packed {
    logic [ENTRIES_PER_WORD-1:0] uncorrectable;
    code_entry_t [ENTRIES_PER_WORD-1:0] entry;
  } code_rsp_t;

  // DMA client requests and data
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEATS_W-1:0]    beats;
  } dma_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  error;
    // The error is an uncorrectable return buffer word, with no SLVERR or DECERR
    logic                  ecc;
  } dma_rd_data_t;

  typedef enum logic [1:0] {
    RD_DESC    = 2'd0,
    RD_FRAME   = 2'd1,
    RD_ARQ     = 2'd2,
    RD_PAYLOAD = 2'd3
  } rd_client_e;
  localparam int RD_CLIENTS = 4;

  typedef enum logic [0:0] {
    WR_DATA = 1'd0,
    WR_CPL  = 1'd1
  } wr_client_e;
  localparam int WR_CLIENTS = 2;

  // AXI response codes
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Register map offsets
  localparam logic [15:0] REG_ID            = 16'h0000;
  localparam logic [15:0] REG_VERSION       = 16'h0004;
  localparam logic [15:0] REG_CAPABILITY    = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS    = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE    = 16'h0014;
  localparam logic [15:0] REG_CORE_STATUS   = 16'h0020;
  localparam logic [15:0] REG_CORE_CMD      = 16'h0024;
  localparam logic [15:0] REG_FAULT_LIMIT   = 16'h0028;
  localparam logic [15:0] REG_WATCHDOG      = 16'h002C;
  localparam logic [15:0] REG_CORE_FAULTS   = 16'h0030;
  localparam logic [15:0] REG_LOG_STATUS    = 16'h0040;
  localparam logic [15:0] REG_LOG_DATA0     = 16'h0044;
  localparam logic [15:0] REG_LOG_DATA1     = 16'h0048;
  localparam logic [15:0] REG_LOG_DATA2     = 16'h004C;
  localparam logic [15:0] REG_LOG_DATA3     = 16'h0050;
  localparam logic [15:0] REG_LOG_POP       = 16'h0054;
  localparam logic [15:0] REG_STATS_SNAP    = 16'h0060;
  localparam logic [15:0] REG_STATS_SEL     = 16'h0064;
  localparam logic [15:0] REG_STATS_LO      = 16'h0068;
  localparam logic [15:0] REG_STATS_HI      = 16'h006C;
  localparam logic [15:0] REG_CODE_SEL      = 16'h0080;
  localparam logic [15:0] REG_CODE_GEOM     = 16'h0084;
  localparam logic [15:0] REG_CODE_REGION   = 16'h0088;
  localparam logic [15:0] REG_CODE_SHORTEN  = 16'h008C;
  localparam logic [15:0] REG_CODE_PUNCTURE = 16'h0090;
  localparam logic [15:0] REG_CODE_FLAGS    = 16'h0094;
  localparam logic [15:0] REG_CODE_WEIGHTS  = 16'h0098;
  localparam logic [15:0] REG_CODE_COMMIT   = 16'h009C;
  localparam logic [15:0] REG_CODE_STATUS   = 16'h00A0;
  localparam logic [15:0] REG_CODE_VALID    = 16'h00A4;
  localparam logic [15:0] REG_CODE_INFO     = 16'h00A8;
  localparam logic [15:0] REG_POOL_ADDR     = 16'h00C0;
  localparam logic [15:0] REG_POOL_DATA     = 16'h00C4;
  localparam logic [15:0] REG_POOL_STATUS   = 16'h00C8;
  localparam logic [15:0] REG_RING_BASE     = 16'h1000;
  localparam logic [15:0] REG_RING_STRIDE   = 16'h0040;

  // Ring block offsets
  localparam logic [5:0] RING_DESC_BASE_LO = 6'h00;
  localparam logic [5:0] RING_DESC_BASE_HI = 6'h04;
  localparam logic [5:0] RING_CONFIG       = 6'h08;
  localparam logic [5:0] RING_CONTROL      = 6'h0C;
  localparam logic [5:0] RING_PRODUCER     = 6'h10;
  localparam logic [5:0] RING_CONSUMER     = 6'h14;
  localparam logic [5:0] RING_CQ_BASE_LO   = 6'h18;
  localparam logic [5:0] RING_CQ_BASE_HI   = 6'h1C;
  localparam logic [5:0] RING_CQ_HEAD      = 6'h20;
  localparam logic [5:0] RING_CQ_TAIL      = 6'h24;
  localparam logic [5:0] RING_STATUS       = 6'h28;
  localparam logic [5:0] RING_COALESCE     = 6'h2C;
  localparam logic [5:0] RING_DROPS        = 6'h30;

  localparam logic [31:0] CRN_ID_VALUE = 32'h4352_4E4C;
  localparam logic [31:0] CRN_VERSION_VALUE = 32'h0001_0000;

  // Code validation results, first broken rule
  typedef enum logic [3:0] {
    CHK_OK         = 4'd0,
    CHK_Z          = 4'd1,
    CHK_SHAPE      = 4'd2,
    CHK_COUNT      = 4'd3,
    CHK_ENTRY      = 4'd4,
    CHK_DUPLICATE  = 4'd5,
    CHK_ROW_DEG    = 4'd6,
    CHK_COL_DEG    = 4'd7,
    CHK_PARITY     = 4'd8,
    CHK_LENGTHS    = 4'd9,
    CHK_REGION     = 4'd10,
    CHK_BUSY       = 4'd11,
    CHK_ECC        = 4'd12
  } check_result_e;

endpackage
