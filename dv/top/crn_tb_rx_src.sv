// Line stream source model

// Model state changes at once inside clocked processes, only port outputs are
// scheduled with nonblocking assignments.
/* verilator lint_off BLKSEQ */

// Counters and settings start from declared values, and line addresses drop
// their byte offset.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module crn_tb_rx_src
  import crn_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic [63:0]         cycle,
  output logic                rx_tvalid,
  output logic                rx_tlast,
  output logic [STREAM_W-1:0] rx_tdata,
  output logic [STREAM_W-1:0] rx_tuser,
  output logic [RING_W-1:0]   rx_tdest,
  input  logic                rx_tready
);

  typedef struct {
    logic [STREAM_W-1:0] data;
    logic [STREAM_W-1:0] user;
    logic [RING_W-1:0]   dest;
    logic                last;
    int unsigned         pause;
  } beat_t;

  // Settings, changed by the test
  int unsigned gap_pct = 20;
  int unsigned frame_gap_pct = 0;
  int unsigned pause_pct = 0;
  int unsigned pause_min = 1;
  int unsigned pause_max = 200;

  // Progress
  beat_t       beats[$];
  int unsigned beats_sent = 0;
  int unsigned frames_sent = 0;
  int unsigned frames_queued = 0;
  logic [63:0] last_tlast_cycle = '0;
  logic [63:0] first_beat_cycle[$];
  int unsigned error_count = 0;
  bit          frame_start = 1'b1;
  int unsigned hold = 0;
  int unsigned pauses_taken = 0;
  int unsigned pause_cycles = 0;

  // Queue one frame, TLAST on its last beat
  task automatic push_frame(input logic [RING_W-1:0] dest, input logic [STREAM_W-1:0] data[$],
                            input logic [STREAM_W-1:0] user[$]);
    int unsigned none[$];
    push_frame_paused(dest, data, user, none);
  endtask

  // Queue one frame with a pause in cycles before each listed beat; beats
  // without an entry get a random pause at pause_pct
  task automatic push_frame_paused(input logic [RING_W-1:0] dest,
                                   input logic [STREAM_W-1:0] data[$],
                                   input logic [STREAM_W-1:0] user[$], input int unsigned pause[$]);
    foreach (data[i]) begin
      beat_t beat;
      beat.data = data[i];
      beat.user = user[i];
      beat.dest = dest;
      beat.last = i == data.size() - 1;
      beat.pause = 0;
      if (i < pause.size()) beat.pause = pause[i];
      else if (pause_pct > 0 && $urandom_range(99) < pause_pct)
        beat.pause = $urandom_range(pause_max, pause_min);
      beats.push_back(beat);
    end
    frames_queued++;
  endtask

  function automatic bit idle();
    return beats.size() == 0 && !rx_tvalid;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats.delete();
      frame_start = 1'b1;
      hold = 0;
      rx_tvalid <= 1'b0;
      rx_tlast <= 1'b0;
      rx_tdata <= '0;
      rx_tuser <= '0;
      rx_tdest <= '0;
    end else begin
      if (rx_tvalid && rx_tready) begin
        if (frame_start) first_beat_cycle.push_back(cycle);
        frame_start = rx_tlast;
        beats_sent++;
        if (rx_tlast) begin
          frames_sent++;
          last_tlast_cycle = cycle;
        end
        void'(beats.pop_front());
      end
      if (rx_tvalid && !rx_tready) begin
        rx_tvalid <= 1'b1;
      end else if (hold > 0 || (beats.size() > 0 && beats[0].pause > 0)) begin
        // Start or continue a pause before the next beat
        if (hold == 0) begin
          hold = beats[0].pause;
          beats[0].pause = 0;
          pauses_taken++;
        end
        hold--;
        pause_cycles++;
        rx_tvalid <= 1'b0;
        rx_tdata <= {$urandom(), $urandom()};
        rx_tlast <= 1'b0;
      end else if (beats.size() > 0 && $urandom_range(99) >= gap_pct
                   && !(frame_start && $urandom_range(99) < frame_gap_pct)) begin
        rx_tvalid <= 1'b1;
        rx_tdata <= beats[0].data;
        rx_tuser <= beats[0].user;
        rx_tdest <= beats[0].dest;
        rx_tlast <= beats[0].last;
      end else begin
        rx_tvalid <= 1'b0;
        rx_tdata <= {$urandom(), $urandom()};
        rx_tlast <= 1'b0;
      end
    end
  end

endmodule
