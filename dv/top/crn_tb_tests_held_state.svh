// Monitors of the held TX abort test

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

// Each round posts job A and job B on TX ring 4 and, once B's payload read
// is on the bus, job C on TX ring 5. The sink holds A's last beat (or the
// beat before it) with tx_tready low, and ring 4 is aborted at a point of
// the round's mode:
//
//   0  A's last beat offered and held, the abort while it waits
//   1  the beat before A's last held; the abort write starts and that beat
//      is let go 0, 2, 4 or 6 cycles later, so the abort lands around A's
//      last beat being queued and offered
//   2  A's last beat offered and held; the abort write starts and the beat
//      is let go 1, 3, 5 or 7 cycles later, so the abort lands around the
//      beat being taken
//   3  the beat before A's last held, the abort while it waits
//
// Round r runs mode r mod 4 with variant r div 4. Odd variants give B's
// payload read and encode 3,000 cycles more to end before C is posted.
// Expected (interface.rst, Transmit jobs, abort of a TX ring): A completes OK
// with its whole frame when its last beat was offered at or before the
// abort, and otherwise either so or ABORTED with a cut frame, because the
// ports cannot show whether the last beat was queued. B sends no beat, no
// data beat and no discard beat, and completes ABORTED with the generation
// of its code, after its payload has been read in full; only when B's first
// beat was already offered at the abort may B be cut instead. C completes
// OK with its whole frame, after A's.

localparam int HELD_TX_RING = 4;
localparam int HELD_OTHER_RING = 5;
localparam int HELD_MODES = 4;
localparam int HELD_WAIT_LIMIT = 40000;
localparam int HELD_C_READ_WAIT = 3000;
localparam int HELD_ENCODE_WAIT = 3000;
localparam int HELD_AFTER_ABORT = 200;
localparam logic [63:0] HELD_NONE = '1;

// Monitors of one round
bit          held_on = 1'b0;
int          held_lasts = 0;
logic [RING_W-1:0] held_dest = '0;
logic [63:0] held_abort_cycle = HELD_NONE;
logic [63:0] held_offer_cycle = HELD_NONE;
logic [63:0] held_b_offer_cycle = HELD_NONE;
logic [47:0] held_b_lo = '0;
logic [47:0] held_b_hi = '0;
logic [47:0] held_c_lo = '0;
logic [47:0] held_c_hi = '0;
logic [63:0] held_b_read_first = HELD_NONE;
logic [63:0] held_b_read_last = HELD_NONE;
int unsigned held_b_read_bytes = 0;
logic [63:0] held_c_read_first = HELD_NONE;

// Results over the rounds
int unsigned held_rounds_run = 0;
int unsigned held_rounds_waiting = 0;
int unsigned held_b_silent = 0;
int unsigned held_b_sent = 0;
string       held_cases[$];

always @(posedge clk) begin
  if (held_on) begin
    // A's last beat is the first TLAST without TUSER of the round
    if (tx_tvalid && tx_tlast && !tx_tuser && held_lasts == 0 && held_offer_cycle == HELD_NONE)
      held_offer_cycle = cycle;
    // Any beat of ring 4 once A's frame has ended belongs to B
    if (tx_tvalid && held_lasts >= 1 && tx_tdest == held_dest && held_b_offer_cycle == HELD_NONE)
      held_b_offer_cycle = cycle;
    if (tx_tvalid && tx_tready && tx_tlast) held_lasts++;
    if (apb_psel && apb_penable && apb_pready && apb_pwrite
        && apb_paddr == ring_reg(HELD_TX_RING, RING_CONTROL) && apb_pwdata[1]
        && held_abort_cycle == HELD_NONE)
      held_abort_cycle = cycle;
    if (axi_arvalid && axi_arready && axi_araddr >= held_b_lo && axi_araddr <= held_b_hi) begin
      if (held_b_read_first == HELD_NONE) held_b_read_first = cycle;
      held_b_read_last = cycle;
      held_b_read_bytes += (int'(axi_arlen) + 1) * 32;
    end
    if (axi_arvalid && axi_arready && axi_araddr >= held_c_lo && axi_araddr <= held_c_hi
        && held_c_read_first == HELD_NONE)
      held_c_read_first = cycle;
  end
end
