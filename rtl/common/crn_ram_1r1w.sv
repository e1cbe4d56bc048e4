// Dual-port RAM wrapper, one read and one write port

module crn_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ram_rd_en,
    input  logic [ADDR_W-1:0] ram_rd_addr,
    output logic [ WIDTH-1:0] ram_rdata,
    input  logic              ram_wr_en,
    input  logic [ADDR_W-1:0] ram_wr_addr,
    input  logic [ WIDTH-1:0] ram_wdata,

    // Bits written, all unless a client packs several fields in a word
    input logic [WIDTH-1:0] ram_wr_mask = '1,

    // Fault injection, tied off in the design
    input logic              ram_flip_en,
    input logic [ADDR_W-1:0] ram_flip_addr,
    input logic [ WIDTH-1:0] ram_flip_mask
);

  localparam int FLOP_BITS_MAX = 4096;

  // Macro shapes
  localparam int MACRO_KINDS = 3;
  localparam int KIND_128X64 = 0;
  localparam int KIND_64X64 = 1;
  localparam int KIND_32X46 = 2;

  // Every macro is charged a fixed cost on top of its Liberty area for its halo
  // and pin routing, so that wide arrays land on few large macros.
  localparam int MACRO_OVERHEAD = 300;

  function automatic int macro_depth(input int kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64:  return 64;
      KIND_32X46:  return 32;
      default:     return 1;
    endcase
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      KIND_128X64: return 64;
      KIND_64X64:  return 64;
      KIND_32X46:  return 46;
      default:     return 1;
    endcase
  endfunction

  function automatic int macro_area(input int kind);
    case (kind)
      KIND_128X64: return 275;
      KIND_64X64:  return 229;
      KIND_32X46:  return 82;
      default:     return 0;
    endcase
  endfunction

  // Pick the tiling with the least area
  function automatic int pick_macro(input int depth, input int width);
    int best;
    int best_cost;
    int cost;
    best = 0;
    best_cost = 0;
    for (int kind = 0; kind < MACRO_KINDS; kind++) begin
      cost = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((width + macro_width(kind) - 1) / macro_width(kind)) *
          (macro_area(kind) + MACRO_OVERHEAD);
      if (kind == 0 || cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] ram_array[DEPTH];
    logic [WIDTH-1:0] ram_rdata_q;
    logic [WIDTH-1:0] wr_word;

    // Keep the bits outside the mask
    assign wr_word = (ram_wdata & ram_wr_mask) | (ram_array[ram_wr_addr] & ~ram_wr_mask);

    // Write, then invert the flipped bits of the same word
    always_ff @(posedge clk) begin
      if (ram_wr_en) ram_array[ram_wr_addr] <= wr_word;
      if (ram_flip_en) begin
        ram_array[ram_flip_addr] <= ram_flip_mask ^
            ((ram_wr_en && ram_wr_addr == ram_flip_addr) ? wr_word : ram_array[ram_flip_addr]);
      end
    end

    // Read, old data on a collision
    always_ff @(posedge clk) begin
      if (ram_rd_en) ram_rdata_q <= ram_array[ram_rd_addr];
    end

    assign ram_rdata = ram_rdata_q;

  end else begin : g_macros

    localparam int KIND = pick_macro(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = macro_depth(KIND);
    localparam int MACRO_WIDTH = macro_width(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [       ROW_W-1:0] macro_rd_row;
    logic [       ROW_W-1:0] macro_wr_row;
    logic [       PAD_W-1:0] macro_wdata;
    logic [       PAD_W-1:0] macro_wmask;
    logic [       PAD_W-1:0] row_rdata        [ROWS];
    logic [        ROWS-1:0] row_rd_enable;
    logic [        ROWS-1:0] row_wr_enable;
    logic                    read_fresh_q;
    logic [       WIDTH-1:0] ram_rdata_hold_q;
    logic [       WIDTH-1:0] macro_rdata;
    logic                    unused_flip;

    // Macros are flipped through their own simulation models
    assign unused_flip   = ^{ram_flip_en, ram_flip_addr, ram_flip_mask};

    // Split addresses into row and macro word
    assign macro_rd_addr = MACRO_ADDR_W'(ram_rd_addr);
    assign macro_wr_addr = MACRO_ADDR_W'(ram_wr_addr);
    assign macro_rd_row  = ROW_W'({{MACRO_ADDR_W{1'b0}}, ram_rd_addr} >> MACRO_ADDR_W);
    assign macro_wr_row  = ROW_W'({{MACRO_ADDR_W{1'b0}}, ram_wr_addr} >> MACRO_ADDR_W);
    assign macro_wdata   = PAD_W'(ram_wdata);
    assign macro_wmask   = PAD_W'(ram_wr_mask);

    for (genvar row = 0; row < ROWS; row++) begin : g_row_enable
      assign row_rd_enable[row] = ram_rd_en && (macro_rd_row == ROW_W'(row));
      assign row_wr_enable[row] = ram_wr_en && (macro_wr_row == ROW_W'(row));
    end

    // Macro tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_enable[row]),
              .raddr_in (macro_rd_addr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_wr_enable[row]),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wmask[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_enable[row]),
              .raddr_in (macro_rd_addr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_wr_enable[row]),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wmask[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_enable[row]),
              .raddr_in (macro_rd_addr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_wr_enable[row]),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wmask[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Track the row being read
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] macro_rd_row_q;

      always_ff @(posedge clk) begin
        if (ram_rd_en) macro_rd_row_q <= macro_rd_row;
      end

      assign macro_rdata = row_rdata[macro_rd_row_q][WIDTH-1:0];
    end else begin : g_one_row
      assign macro_rdata = row_rdata[0][WIDTH-1:0];
    end

    // The macro output is not valid after a cycle without read enable, so the
    // wrapper keeps its own copy of the last read word. The fresh flag needs no
    // reset because the read data is undefined before the first read.
    always_ff @(posedge clk) begin
      read_fresh_q <= ram_rd_en;
    end

    always_ff @(posedge clk) begin
      if (read_fresh_q) ram_rdata_hold_q <= macro_rdata;
    end

    assign ram_rdata = read_fresh_q ? macro_rdata : ram_rdata_hold_q;

  end

endmodule
