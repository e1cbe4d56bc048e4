// Random check of one 1R1W RAM wrapper shape

module ram_1r1w_check #(
    parameter int    DEPTH = 32,
    parameter int    WIDTH = 64,
    parameter int    OPS   = 4000,
    parameter string NAME  = "ram_1r1w"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              ram_rd_en;
  logic [ADDR_W-1:0] ram_rd_addr;
  logic [ WIDTH-1:0] ram_rdata;
  logic              ram_wr_en;
  logic [ADDR_W-1:0] ram_wr_addr;
  logic [ WIDTH-1:0] ram_wdata;

  logic [ WIDTH-1:0] model       [DEPTH];
  bit                written     [DEPTH];

  crn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk        (clk),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rdata  (ram_rdata),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wdata  (ram_wdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int chunk = 0; chunk * 32 < WIDTH; chunk++) word[chunk*32+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    logic [WIDTH-1:0] expect_word;
    bit               expect_known;
    int               reads;
    int               collisions;
    int               rd_address;
    int               wr_address;
    done = 0;
    errors = 0;
    reads = 0;
    collisions = 0;
    ram_rd_en = 0;
    ram_wr_en = 0;
    ram_rd_addr = '0;
    ram_wr_addr = '0;
    ram_wdata = '0;
    foreach (written[i]) written[i] = 0;
    expect_known = 0;
    expect_word  = '0;
    repeat (2) @(posedge clk);
    for (int op = 0; op < OPS; op++) begin
      rd_address = int'($urandom_range(0, DEPTH - 1));
      wr_address = int'($urandom_range(0, DEPTH - 1));
      // Collide often to check old data on read-during-write
      if ($urandom_range(0, 3) == 0) wr_address = rd_address;
      ram_wr_en   = (op < DEPTH) || ($urandom_range(0, 1) == 1);
      ram_rd_en   = (op >= DEPTH) && ($urandom_range(0, 3) != 0);
      ram_rd_addr = ADDR_W'(rd_address);
      ram_wr_addr = ADDR_W'(wr_address);
      ram_wdata   = random_word();
      @(posedge clk);
      #1;
      if (ram_rd_en) begin
        expect_known = written[rd_address];
        expect_word  = model[rd_address];
        reads++;
        if (ram_wr_en && wr_address == rd_address) collisions++;
      end
      if (ram_wr_en) begin
        model[wr_address]   = ram_wdata;
        written[wr_address] = 1;
      end
      if (expect_known && ram_rdata !== expect_word) begin
        errors++;
        if (errors < 5) $display("%s: op %0d read mismatch", NAME, op);
      end
    end
    ram_rd_en = 0;
    ram_wr_en = 0;
    @(posedge clk);
    $display("%s: %0d operations, %0d checked reads, %0d collisions, %0d errors", NAME, OPS, reads,
             collisions, errors);
    done = 1;
  end

endmodule
