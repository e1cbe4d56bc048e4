// Dual-port RAM wrapper fault injection

// The injector forces the wrapper's own flip port from inside, so these
// testbench-only constructs are kept out of the design's lint.
// verilator lint_save
// verilator lint_off BLKSEQ

module crn_ram_1r1w_flip #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    parameter  int FLOP_BITS_MAX = 4096,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              ram_rd_en,
    input logic [ADDR_W-1:0] ram_rd_addr,
    input logic              ram_wr_en,
    input logic [ADDR_W-1:0] ram_wr_addr
);

  localparam bit FLOPS = DEPTH * WIDTH <= FLOP_BITS_MAX;

  int wrapper_id;

  // Register under the wrapper's own path
  initial
    wrapper_id = crn_macro_pkg::register_wrapper(crn_macro_pkg::parent_of($sformatf("%m")), DEPTH,
                                                 WIDTH, FLOPS);

  // Invert one bit of the flop array at the next rising edge
  if (FLOPS) begin : g_flops
    always @(crn_macro_pkg::wrapper_flip_seq) begin
      if (crn_macro_pkg::wrapper_flip_id == wrapper_id) begin
        force crn_ram_1r1w.ram_flip_en = 1'b1;
        force crn_ram_1r1w.ram_flip_addr = ADDR_W'(crn_macro_pkg::wrapper_flip_addr);
        force crn_ram_1r1w.ram_flip_mask = WIDTH'(1) << crn_macro_pkg::wrapper_flip_bit;

        // Hold through the next rising edge, also when the request came in
        // the time step of a falling edge
        @(posedge clk);
        @(negedge clk);
        release crn_ram_1r1w.ram_flip_en;
        release crn_ram_1r1w.ram_flip_addr;
        release crn_ram_1r1w.ram_flip_mask;
      end
    end

    // Follow watched words of the flop array
    always @(posedge clk) begin
      if (crn_macro_pkg::wrapper_armed[wrapper_id] != 0) begin
        if (ram_rd_en) crn_macro_pkg::saw_access(1'b1, wrapper_id, int'(ram_rd_addr), 1'b0);
        // A read of the written word in the same cycle still sees the flipped data
        if (ram_wr_en && !(ram_rd_en && ram_rd_addr == ram_wr_addr))
          crn_macro_pkg::saw_access(1'b1, wrapper_id, int'(ram_wr_addr), 1'b1);
      end
    end
  end

endmodule

bind crn_ram_1r1w crn_ram_1r1w_flip #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_flip (
    .clk        (clk),
    .ram_rd_en  (ram_rd_en),
    .ram_rd_addr(ram_rd_addr),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr)
);

// verilator lint_restore
