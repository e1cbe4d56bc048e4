// Memory frame source for the load bus

module crn_mem_src
  import crn_pkg::*;
#(
    parameter int DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // Frames to read
    input  logic                  disp_mem_valid,
    output logic                  mem_disp_ready,
    input  logic [    CORE_W-1:0] disp_mem_core,
    input  logic [CHAN_SEL_W-1:0] disp_mem_buffer,
    input  logic [AXI_ADDR_W-1:0] disp_mem_addr,
    input  logic [      NB_W-1:0] disp_mem_n_b,
    input  logic [       Z_W-1:0] disp_mem_z,

    // DMA read client
    output logic         mem_dma_rd_req_valid,
    input  logic         dma_mem_rd_req_ready,
    output dma_req_t     mem_dma_rd_req,
    input  logic         dma_mem_rd_valid,
    output logic         mem_dma_rd_ready,
    // The frame end is counted here, so the last flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rd_data_t dma_mem_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Load bus source
    output logic       mem_load_valid,
    input  logic       load_mem_ready,
    output load_beat_t mem_load_beat,

    // Frame loaded
    output logic              mem_disp_done,
    output logic [CORE_W-1:0] mem_disp_done_core,
    output logic [CHAN_SEL_W-1:0] mem_disp_done_buffer,
    output logic              mem_disp_done_error,
    output logic              mem_disp_done_ecc
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef struct packed {
    logic [CORE_W-1:0]     core;
    logic [CHAN_SEL_W-1:0] buffer;
    logic [AXI_ADDR_W-1:0] addr;
    logic [NB_W-1:0]       n_b;
    logic [LANES_MAX-1:0]  lane_mask;
  } frame_t;

  frame_t     [    DEPTH-1:0] frame_q;
  logic       [    PTR_W-1:0] fill_ptr_q;
  logic       [    PTR_W-1:0] issue_ptr_q;
  logic       [    PTR_W-1:0] recv_ptr_q;
  logic       [      PTR_W:0] held_count_q;
  logic       [      PTR_W:0] issued_count_q;
  logic       [LANES_MAX-1:0] enqueue_mask;
  logic                       enqueue;
  logic                       issue;
  logic                       beat_take;
  logic                       half_q;
  logic       [    COL_W-1:0] col_q;
  logic                       error_q;
  logic                       bus_error_q;
  logic       [LANES_MAX-1:0] hard_q;
  logic                       column_end;
  logic                       frame_end;

  // Output word
  logic                       out_valid_q;
  load_beat_t                 out_beat_q;
  logic                       out_error_q;
  logic                       out_ecc_q;
  logic                       out_take;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Lanes below Z
  always_comb begin
    for (int lane = 0; lane < LANES_MAX; lane++) begin
      enqueue_mask[lane] = Z_W'(lane) < disp_mem_z;
    end
  end

  // Queue frames
  assign mem_disp_ready = held_count_q != (PTR_W + 1)'(DEPTH);
  assign enqueue = disp_mem_valid && mem_disp_ready;
  assign issue = mem_dma_rd_req_valid && dma_mem_rd_req_ready;

  always_ff @(posedge clk) begin
    if (enqueue) begin
      frame_q[fill_ptr_q].core      <= disp_mem_core;
      frame_q[fill_ptr_q].buffer    <= disp_mem_buffer;
      frame_q[fill_ptr_q].addr      <= disp_mem_addr;
      frame_q[fill_ptr_q].n_b       <= disp_mem_n_b;
      frame_q[fill_ptr_q].lane_mask <= enqueue_mask;
    end
  end

  // Request two beats per column
  assign mem_dma_rd_req_valid = issued_count_q != held_count_q;
  assign mem_dma_rd_req.addr = frame_q[issue_ptr_q].addr;
  assign mem_dma_rd_req.beats = BEATS_W'({frame_q[issue_ptr_q].n_b, 1'b0});

  // Take hard beats freely and erase beats when the output word is free
  assign mem_dma_rd_ready = issued_count_q != '0 && (!half_q || !out_valid_q || out_take);
  assign beat_take = dma_mem_rd_valid && mem_dma_rd_ready;
  assign column_end = beat_take && half_q;
  assign frame_end = column_end && col_q == COL_W'(frame_q[recv_ptr_q].n_b - 1'b1);
  assign out_take = out_valid_q && load_mem_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ptr_q     <= '0;
      issue_ptr_q    <= '0;
      recv_ptr_q     <= '0;
      held_count_q   <= '0;
      issued_count_q <= '0;
      half_q         <= 1'b0;
      col_q          <= '0;
      error_q        <= 1'b0;
      bus_error_q    <= 1'b0;
    end else begin
      if (enqueue) fill_ptr_q <= next_ptr(fill_ptr_q);
      if (issue) issue_ptr_q <= next_ptr(issue_ptr_q);
      if (frame_end) recv_ptr_q <= next_ptr(recv_ptr_q);
      if (enqueue != frame_end) begin
        held_count_q <= enqueue ? held_count_q + 1'b1 : held_count_q - 1'b1;
      end
      if (issue != frame_end) begin
        issued_count_q <= issue ? issued_count_q + 1'b1 : issued_count_q - 1'b1;
      end
      if (beat_take) begin
        half_q <= !half_q;
        if (frame_end) begin
          col_q       <= '0;
          error_q     <= 1'b0;
          bus_error_q <= 1'b0;
        end else begin
          if (column_end) col_q <= col_q + 1'b1;
          error_q     <= error_q || dma_mem_rd_data.error;
          bus_error_q <= bus_error_q || (dma_mem_rd_data.error && !dma_mem_rd_data.ecc);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && !half_q) hard_q <= dma_mem_rd_data.data & frame_q[recv_ptr_q].lane_mask;
  end

  // Column word to the load bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      if (column_end) out_valid_q <= 1'b1;
      else if (out_take) out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (column_end) begin
      out_beat_q.core       <= frame_q[recv_ptr_q].core;
      out_beat_q.buffer     <= frame_q[recv_ptr_q].buffer;
      out_beat_q.col        <= col_q;
      out_beat_q.last       <= frame_end;
      out_beat_q.word.hard  <= hard_q;
      out_beat_q.word.erase <= dma_mem_rd_data.data & frame_q[recv_ptr_q].lane_mask;
      out_error_q           <= error_q || dma_mem_rd_data.error;
      out_ecc_q             <= !(bus_error_q || (dma_mem_rd_data.error && !dma_mem_rd_data.ecc));
    end
  end

  assign mem_load_valid       = out_valid_q;
  assign mem_load_beat        = out_beat_q;

  // Report the frame once its last column is on the bus
  assign mem_disp_done        = out_take && out_beat_q.last;
  assign mem_disp_done_core   = out_beat_q.core;
  assign mem_disp_done_buffer = out_beat_q.buffer;
  assign mem_disp_done_error  = out_error_q;
  assign mem_disp_done_ecc    = out_error_q && out_ecc_q;

endmodule
