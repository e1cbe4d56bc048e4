// Channel buffer load bus

module crn_load_bus
  import crn_pkg::*;
#(
    parameter int NUM_CORES = 4
) (
    input logic clk,
    input logic rst_n,

    // Line frames
    input  logic       ingr_load_valid,
    output logic       load_ingr_ready,
    input  load_beat_t ingr_load_beat,

    // Memory frames
    input  logic       mem_load_valid,
    output logic       load_mem_ready,
    input  load_beat_t mem_load_beat,

    // Recovery copies, taken in the cycle they arrive
    input logic       copy_load_valid,
    input load_beat_t copy_load_beat,

    // Cores
    output logic       [NUM_CORES-1:0] load_core_valid,
    output load_beat_t                 load_core_beat
);

  logic       pick_line;
  logic       pick_mem;
  logic       last_mem_q;
  logic       bus_valid_q;
  load_beat_t bus_beat_q;

  // Rotate between line and memory beats while no copy holds the bus
  always_comb begin
    pick_line = 1'b0;
    pick_mem  = 1'b0;
    if (!copy_load_valid) begin
      if (ingr_load_valid && mem_load_valid) begin
        pick_line = last_mem_q;
        pick_mem  = !last_mem_q;
      end else begin
        pick_line = ingr_load_valid;
        pick_mem  = mem_load_valid;
      end
    end
  end

  assign load_ingr_ready = pick_line;
  assign load_mem_ready  = pick_mem;

  // Register the granted beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valid_q <= 1'b0;
      last_mem_q  <= 1'b0;
    end else begin
      bus_valid_q <= copy_load_valid || pick_line || pick_mem;
      if (pick_line || pick_mem) last_mem_q <= pick_mem;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_load_valid) bus_beat_q <= copy_load_beat;
    else if (pick_line) bus_beat_q <= ingr_load_beat;
    else if (pick_mem) bus_beat_q <= mem_load_beat;
  end

  // Steer the beat to its core
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign load_core_valid[c] = bus_valid_q && bus_beat_q.core == CORE_W'(c);
  end

  assign load_core_beat = bus_beat_q;

endmodule
