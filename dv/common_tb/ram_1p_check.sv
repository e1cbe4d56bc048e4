// Random check of one one-port RAM wrapper shape

module ram_1p_check #(
    parameter int    DEPTH = 64,
    parameter int    WIDTH = 32,
    parameter int    OPS   = 4000,
    parameter string NAME  = "ram_1p"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;
  logic [ WIDTH-1:0] ram_rdata;

  logic [ WIDTH-1:0] model     [DEPTH];
  bit                written   [DEPTH];

  crn_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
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
    int               address;
    done = 0;
    errors = 0;
    reads = 0;
    ram_en = 0;
    ram_we = 0;
    ram_addr = '0;
    ram_wdata = '0;
    foreach (written[i]) written[i] = 0;
    expect_known = 0;
    expect_word  = '0;
    repeat (2) @(posedge clk);
    for (int op = 0; op < OPS; op++) begin
      int choice;
      choice  = int'($urandom_range(0, 9));
      address = int'($urandom_range(0, DEPTH - 1));
      // Bias early traffic towards writes so reads find data
      if (op < DEPTH || choice < 4) begin
        ram_en = 1;
        ram_we = 1;
        ram_addr = ADDR_W'(address);
        ram_wdata = random_word();
      end else if (choice < 8) begin
        ram_en   = 1;
        ram_we   = 0;
        ram_addr = ADDR_W'(address);
      end else begin
        ram_en = 0;
        ram_we = ($urandom_range(0, 1) == 1);
        ram_addr = ADDR_W'($urandom);
        ram_wdata = random_word();
      end
      @(posedge clk);
      #1;
      // Read data of a read issued last cycle, or held data after an idle cycle
      if (ram_en && !ram_we) begin
        expect_known = written[address];
        expect_word  = model[address];
        reads++;
      end else if (ram_en && ram_we) begin
        model[address]   = ram_wdata;
        written[address] = 1;
        expect_known     = 0;
      end
      if (expect_known && ram_rdata !== expect_word) begin
        errors++;
        if (errors < 5) $display("%s: op %0d read mismatch", NAME, op);
      end
    end
    ram_en = 0;
    @(posedge clk);
    $display("%s: %0d operations, %0d checked reads, %0d errors", NAME, OPS, reads, errors);
    done = 1;
  end

endmodule
