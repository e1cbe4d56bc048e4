// Encoder definitions

package crn_enc_pkg;
  import crn_pkg::*;

  // Rotators, one per circulant of an information column
  localparam int ENC_SLOTS = COL_DEG_MAX;

  // Table banks, kept per code and replaced least recently used first
  localparam int ENC_BANKS = 4;
  localparam int ENC_BANK_W = 2;

  // Information beats of one job
  localparam int ENC_BEAT_IDX_W = 9;
  localparam int ENC_OFFSET_W = $clog2(AXI_DATA_W);
  localparam int ENC_CRC_BYTES_W = $clog2(BEAT_BYTES + 1);

  // One circulant of an information column
  typedef struct packed {
    logic               valid;
    logic [LAYER_W-1:0] row;
    logic [SHIFT_W-1:0] shift;
  } enc_slot_t;

  // Code geometry and sent positions the core needs for one job
  typedef struct packed {
    logic [Z_W-1:0]     z;
    logic [COL_W-1:0]   k_b;
    logic [MB_W-1:0]    m_b;
    logic [LAYER_W-1:0] parity_row;
    logic [SHIFT_W-1:0] parity_shift;
    logic [LEN_W-1:0]   info_limit;
    logic [LEN_W-1:0]   parity_limit;
    logic               parity_sent;
  } enc_geom_t;

  // Transmit job from the intake to the packer
  typedef struct packed {
    logic [ENC_BANK_W-1:0]      bank;
    logic                       crc_en;
    enc_geom_t                  geom;
    logic [BEATS_W-1:0]         mem_beats;
    logic [ENC_BEAT_IDX_W-1:0]  info_beats;
    logic [ENC_BEAT_IDX_W-1:0]  crc_beat;
    logic [ENC_OFFSET_W-1:0]    crc_offset;
    logic [ENC_CRC_BYTES_W-1:0] tail_bytes;
  } enc_pack_t;

  // Transmit job from the intake to the egress
  typedef struct packed {
    logic                  encode;
    status_e               status;
    logic [RING_W-1:0]     ring;
    logic [ROB_SLOT_W-1:0] slot;
    logic [RING_IDX_W-1:0] desc_index;
    logic [31:0]           tag;
    logic [CODE_ID_W-1:0]  code_id;
    logic [GEN_W-1:0]      generation;
    logic [RING_W-1:0]     dest;
    logic [Z_W-1:0]        z;
    logic [COL_W-1:0]      k_b;
    logic [NB_W-1:0]       n_b;
    logic [LEN_W-1:0]      length;
  } enc_job_t;

  // Kept lanes of a column: positions below the limit, at most Z
  function automatic logic [Z_W-1:0] enc_keep(input logic [LEN_W-1:0] limit,
                                              input logic [LEN_W-1:0] pos, input logic [Z_W-1:0] z);
    logic [LEN_W-1:0] room;
    room = limit - pos;
    if (limit <= pos) return '0;
    return (room < LEN_W'(z)) ? Z_W'(room) : z;
  endfunction

endpackage
