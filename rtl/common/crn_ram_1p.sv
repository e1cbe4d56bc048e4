// One-port RAM wrapper

module crn_ram_1p #(
    parameter  int DEPTH      = 256,
    parameter  int WIDTH      = 32,
    // Keep the last read word on the output until the next read
    parameter  bit HOLD_RDATA = 1'b1,
    localparam int ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ram_en,
    input  logic              ram_we,
    input  logic [ADDR_W-1:0] ram_addr,
    input  logic [ WIDTH-1:0] ram_wdata,
    output logic [ WIDTH-1:0] ram_rdata,

    // Fault injection, tied off in the design
    input logic              ram_flip_en,
    input logic [ADDR_W-1:0] ram_flip_addr,
    input logic [ WIDTH-1:0] ram_flip_mask
);

  localparam int FLOP_BITS_MAX = 4096;

  // Macro shapes
  localparam int MACRO_KINDS = 9;
  localparam int KIND_256X256 = 0;
  localparam int KIND_64X256 = 1;
  localparam int KIND_2048X39 = 2;
  localparam int KIND_256X32 = 3;
  localparam int KIND_256X34 = 4;
  localparam int KIND_128X64 = 5;
  localparam int KIND_64X21 = 6;
  localparam int KIND_64X25 = 7;
  localparam int KIND_64X28 = 8;

  // Every macro is charged a fixed cost on top of its Liberty area for its halo
  // and pin routing, so that wide arrays land on few large macros.
  localparam int MACRO_OVERHEAD = 300;

  function automatic int macro_depth(input int kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 64;
      KIND_2048X39: return 2048;
      KIND_256X32:  return 256;
      KIND_256X34:  return 256;
      KIND_128X64:  return 128;
      KIND_64X21:   return 64;
      KIND_64X25:   return 64;
      KIND_64X28:   return 64;
      default:      return 1;
    endcase
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 256;
      KIND_2048X39: return 39;
      KIND_256X32:  return 32;
      KIND_256X34:  return 34;
      KIND_128X64:  return 64;
      KIND_64X21:   return 21;
      KIND_64X25:   return 25;
      KIND_64X28:   return 28;
      default:      return 1;
    endcase
  endfunction

  function automatic int macro_area(input int kind);
    case (kind)
      KIND_256X256: return 2752;
      KIND_64X256:  return 1517;
      KIND_2048X39: return 3354;
      KIND_256X32:  return 344;
      KIND_256X34:  return 365;
      KIND_128X64:  return 344;
      KIND_64X21:   return 56;
      KIND_64X25:   return 67;
      KIND_64X28:   return 75;
      default:      return 0;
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

    // Write, then invert the flipped bits of the same word
    always_ff @(posedge clk) begin
      if (ram_en && ram_we) ram_array[ram_addr] <= ram_wdata;
      if (ram_flip_en) begin
        ram_array[ram_flip_addr] <= ram_flip_mask ^
            ((ram_en && ram_we && ram_addr == ram_flip_addr) ? ram_wdata : ram_array[ram_flip_addr]);
      end
    end

    // Read
    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) ram_rdata_q <= ram_array[ram_addr];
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

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] macro_row;
    logic [       PAD_W-1:0] macro_wdata;
    logic [       PAD_W-1:0] row_rdata        [ROWS];
    logic [        ROWS-1:0] row_enable;
    logic [       WIDTH-1:0] macro_rdata;
    logic                    unused_flip;

    // Macros are flipped through their own simulation models
    assign unused_flip = ^{ram_flip_en, ram_flip_addr, ram_flip_mask};

    // Split address into row and macro word
    assign macro_addr  = MACRO_ADDR_W'(ram_addr);
    assign macro_row   = ROW_W'({{MACRO_ADDR_W{1'b0}}, ram_addr} >> MACRO_ADDR_W);
    assign macro_wdata = PAD_W'(ram_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row_enable
      assign row_enable[row] = ram_en && (macro_row == ROW_W'(row));
    end

    // Macro tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X21) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X25) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end
      end
    end

    // Track the row being read
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] macro_row_q;

      always_ff @(posedge clk) begin
        if (ram_en) macro_row_q <= macro_row;
      end

      assign macro_rdata = row_rdata[macro_row_q][WIDTH-1:0];
    end else begin : g_one_row
      assign macro_rdata = row_rdata[0][WIDTH-1:0];
    end

    // The macro output is not valid after a cycle without chip enable, so the
    // wrapper keeps its own copy of the last read word. The fresh flag needs no
    // reset because the read data is undefined before the first read. A user
    // that takes every word in the cycle after its read turns the copy off.
    if (HOLD_RDATA) begin : g_hold
      logic             read_fresh_q;
      logic [WIDTH-1:0] ram_rdata_hold_q;

      always_ff @(posedge clk) begin
        read_fresh_q <= ram_en && !ram_we;
      end

      always_ff @(posedge clk) begin
        if (read_fresh_q) ram_rdata_hold_q <= macro_rdata;
      end

      assign ram_rdata = read_fresh_q ? macro_rdata : ram_rdata_hold_q;
    end else begin : g_no_hold
      assign ram_rdata = macro_rdata;
    end

  end

endmodule
