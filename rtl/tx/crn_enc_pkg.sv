// Encoder definitions

package crn_enc_pkg;
  import crn_pkg::*;

  // Rotators, one per circulant of an information column
  localparam int ENC_SLOTS = COL_DEG_MAX;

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
