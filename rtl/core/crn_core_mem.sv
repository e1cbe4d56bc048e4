// Decoder core memories with slice parity

module crn_core_mem
  import crn_pkg::*;
#(
    parameter  int LANES    = 256,
    parameter  int BUFFERS  = 3,
    parameter  int SIDE_W   = 27,
    localparam int ACC_W    = LANES * 6,
    localparam int ACC_P    = (ACC_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int MSG_W    = LANES * 2 * EDGES_PER_MSG_WORD,
    localparam int MSG_P    = (MSG_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int CHAN_W   = LANES * 2,
    localparam int CHAN_P   = (CHAN_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int LBUF_W   = LANES * 8 + SIDE_W,
    localparam int LBUF_P   = (LBUF_W + PARITY_SLICE - 1) / PARITY_SLICE,
    localparam int LBUF_A_W = $clog2(LAYER_BUF_DEPTH)
) (
    input logic clk,

    // Accumulators and decisions
    input  logic             core_acc_rd_en,
    input  logic [COL_W-1:0] core_acc_rd_col,
    output logic [ACC_W-1:0] acc_core_rd_word,
    output logic [ACC_P-1:0] acc_core_rd_parity,
    input  logic             core_acc_wr_en,
    input  logic [COL_W-1:0] core_acc_wr_col,
    input  logic [ACC_W-1:0] core_acc_wr_word,

    // Messages
    input  logic                  core_msg_en,
    input  logic                  core_msg_we,
    input  logic [MSG_ADDR_W-1:0] core_msg_addr,
    input  logic [     MSG_W-1:0] core_msg_wr_word,
    output logic [     MSG_W-1:0] msg_core_rd_word,
    output logic [     MSG_P-1:0] msg_core_rd_parity,

    // Channel buffers
    input  logic [BUFFERS-1:0]             core_chan_en,
    input  logic [BUFFERS-1:0]             core_chan_we,
    input  logic [BUFFERS-1:0][ COL_W-1:0] core_chan_addr,
    input  logic [BUFFERS-1:0][CHAN_W-1:0] core_chan_wr_word,
    output logic [BUFFERS-1:0][CHAN_W-1:0] chan_core_rd_word,
    output logic [BUFFERS-1:0][CHAN_P-1:0] chan_core_rd_parity,

    // Layer buffer
    input  logic                core_lbuf_rd_en,
    input  logic [LBUF_A_W-1:0] core_lbuf_rd_addr,
    output logic [  LBUF_W-1:0] lbuf_core_rd_word,
    output logic [  LBUF_P-1:0] lbuf_core_rd_parity,
    input  logic                core_lbuf_wr_en,
    input  logic [LBUF_A_W-1:0] core_lbuf_wr_addr,
    input  logic [  LBUF_W-1:0] core_lbuf_wr_word
);

  logic [ACC_P-1:0] acc_wr_parity;
  logic [MSG_P-1:0] msg_wr_parity;
  logic [BUFFERS-1:0][CHAN_P-1:0] chan_wr_parity;
  logic [LBUF_P-1:0] lbuf_wr_parity;

  // Accumulators and decisions
  crn_parity_gen #(
      .DATA_W(ACC_W)
  ) u_acc_parity (
      .parity_data(core_acc_wr_word),
      .parity_bits(acc_wr_parity)
  );

  crn_ram_1r1w #(
      .DEPTH(COL_MAX),
      .WIDTH(ACC_W + ACC_P)
  ) u_acc_ram (
      .clk          (clk),
      .ram_rd_en    (core_acc_rd_en),
      .ram_rd_addr  (core_acc_rd_col),
      .ram_rdata    ({acc_core_rd_parity, acc_core_rd_word}),
      .ram_wr_en    (core_acc_wr_en),
      .ram_wr_addr  (core_acc_wr_col),
      .ram_wdata    ({acc_wr_parity, core_acc_wr_word}),
      .ram_flip_en  (1'b0),
      .ram_flip_addr('0),
      .ram_flip_mask('0)
  );

  // Messages
  crn_parity_gen #(
      .DATA_W(MSG_W)
  ) u_msg_parity (
      .parity_data(core_msg_wr_word),
      .parity_bits(msg_wr_parity)
  );

  // Both readers take the word in the cycle after the read
  crn_ram_1p #(
      .DEPTH     (MSG_WORDS),
      .WIDTH     (MSG_W + MSG_P),
      .HOLD_RDATA(1'b0)
  ) u_msg_ram (
      .clk          (clk),
      .ram_en       (core_msg_en),
      .ram_we       (core_msg_we),
      .ram_addr     (core_msg_addr),
      .ram_wdata    ({msg_wr_parity, core_msg_wr_word}),
      .ram_rdata    ({msg_core_rd_parity, msg_core_rd_word}),
      .ram_flip_en  (1'b0),
      .ram_flip_addr('0),
      .ram_flip_mask('0)
  );

  // Channel buffers
  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_chan
    crn_parity_gen #(
        .DATA_W(CHAN_W)
    ) u_chan_parity (
        .parity_data(core_chan_wr_word[buffer]),
        .parity_bits(chan_wr_parity[buffer])
    );

    crn_ram_1p #(
        .DEPTH(COL_MAX),
        .WIDTH(CHAN_W + CHAN_P)
    ) u_chan_ram (
        .clk          (clk),
        .ram_en       (core_chan_en[buffer]),
        .ram_we       (core_chan_we[buffer]),
        .ram_addr     (core_chan_addr[buffer]),
        .ram_wdata    ({chan_wr_parity[buffer], core_chan_wr_word[buffer]}),
        .ram_rdata    ({chan_core_rd_parity[buffer], chan_core_rd_word[buffer]}),
        .ram_flip_en  (1'b0),
        .ram_flip_addr('0),
        .ram_flip_mask('0)
    );
  end

  // Layer buffer
  crn_parity_gen #(
      .DATA_W(LBUF_W)
  ) u_lbuf_parity (
      .parity_data(core_lbuf_wr_word),
      .parity_bits(lbuf_wr_parity)
  );

  crn_ram_1r1w #(
      .DEPTH(LAYER_BUF_DEPTH),
      .WIDTH(LBUF_W + LBUF_P)
  ) u_lbuf_ram (
      .clk          (clk),
      .ram_rd_en    (core_lbuf_rd_en),
      .ram_rd_addr  (core_lbuf_rd_addr),
      .ram_rdata    ({lbuf_core_rd_parity, lbuf_core_rd_word}),
      .ram_wr_en    (core_lbuf_wr_en),
      .ram_wr_addr  (core_lbuf_wr_addr),
      .ram_wdata    ({lbuf_wr_parity, core_lbuf_wr_word}),
      .ram_flip_en  (1'b0),
      .ram_flip_addr('0),
      .ram_flip_mask('0)
  );

endmodule
