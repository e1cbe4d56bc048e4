// Transmit egress sink model

// Model state changes at once inside clocked processes, only port outputs are
// scheduled with nonblocking assignments.
/* verilator lint_off BLKSEQ */

// Counters and settings start from declared values, and line addresses drop
// their byte offset.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module crn_tb_tx_sink
  import crn_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic [63:0]         cycle,
  input  logic                tx_tvalid,
  input  logic                tx_tlast,
  input  logic [STREAM_W-1:0] tx_tdata,
  input  logic                tx_tuser,
  input  logic [RING_W-1:0]   tx_tdest,
  output logic                tx_tready
);

  typedef struct {
    logic [RING_W-1:0]   dest;
    bit                  cut;
    bit                  claimed;
    logic [63:0]         first_cycle;
    logic [63:0]         last_cycle;
    logic [STREAM_W-1:0] data[$];
  } frame_t;

  // Settings, changed by the test
  int unsigned ready_pct = 80;

  // TREADY stays low once the open frame holds this many beats, 0 for never
  int unsigned hold_at_beat = 0;

  // Received frames
  frame_t      frames[$];
  frame_t      current;
  int unsigned error_count = 0;
  int unsigned beats_seen = 0;
  int unsigned valid_cycles = 0;
  bit          held = 1'b0;
  logic [STREAM_W+RING_W+1:0] held_payload;

  function automatic bit in_frame();
    return current.data.size() > 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current.data.delete();
      held = 1'b0;
      tx_tready <= 1'b0;
    end else begin
      if (held && (!tx_tvalid || {tx_tdata, tx_tdest, tx_tlast, tx_tuser} != held_payload)) begin
        error_count++;
        $display("[%0t] ERROR tx: TVALID dropped or payload changed before TREADY", $time);
      end
      held = tx_tvalid && !tx_tready;
      held_payload = {tx_tdata, tx_tdest, tx_tlast, tx_tuser};
      if (tx_tvalid) valid_cycles++;
      if (tx_tvalid && tx_tready) begin
        beats_seen++;
        if (current.data.size() > 0 && tx_tdest != current.dest) begin
          error_count++;
          $display("[%0t] ERROR tx: TDEST changed inside a frame", $time);
        end
        if (tx_tuser && !tx_tlast) begin
          error_count++;
          $display("[%0t] ERROR tx: TUSER without TLAST", $time);
        end
        if (current.data.size() == 0) current.first_cycle = cycle;
        current.dest = tx_tdest;
        current.data.push_back(tx_tdata);
        if (tx_tlast) begin
          current.cut = tx_tuser;
          current.claimed = 1'b0;
          current.last_cycle = cycle;
          frames.push_back(current);
          current.data.delete();
        end
      end
      if (hold_at_beat != 0 && current.data.size() >= hold_at_beat) tx_tready <= 1'b0;
      else tx_tready <= $urandom_range(99) < ready_pct;
    end
  end

endmodule
