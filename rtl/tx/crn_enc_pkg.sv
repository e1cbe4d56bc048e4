// Encoder definitions

package crn_enc_pkg;
  import crn_pkg::*;

  // Rotators, one per circulant of an information column
  localparam int ENC_SLOTS = COL_DEG_MAX;

  // Table banks, one for the core and one to build into
  localparam int ENC_BANKS = 2;
  localparam int ENC_BANK_W = 1;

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

  // Code geometry the core needs for one job
  typedef struct packed {
    logic [Z_W-1:0]     z;
    logic [COL_W-1:0]   k_b;
    logic [MB_W-1:0]    m_b;
    logic [LAYER_W-1:0] parity_row;
    logic [SHIFT_W-1:0] parity_shift;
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
    logic [LEN_W-1:0]      info_limit;
    logic [LEN_W-1:0]      parity_limit;
    logic [LEN_W-1:0]      length;
  } enc_job_t;

endpackage
