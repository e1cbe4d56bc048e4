// Random check of one 1R1W RAM wrapper shape

module ram_1r1w_check #(
    parameter int    DEPTH = 32,
    parameter int    WIDTH = 64,
    parameter int    OPS   = 4000,
    parameter string NAME  = "ram_1r1w",
    parameter int    FLIPS = 24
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
      .clk          (clk),
      .ram_rd_en    (ram_rd_en),
      .ram_rd_addr  (ram_rd_addr),
      .ram_rdata    (ram_rdata),
      .ram_wr_en    (ram_wr_en),
      .ram_wr_addr  (ram_wr_addr),
      .ram_wdata    (ram_wdata),
      .ram_flip_en(1'b0),
      .ram_flip_addr('0),
      .ram_flip_mask('0)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int chunk = 0; chunk * 32 < WIDTH; chunk++) word[chunk*32+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  string own_path;

  initial own_path = $sformatf("%m");

  // Registry entry of the wrapper under test, -1 when absent
  function automatic int find_own();
    foreach (crn_macro_pkg::wrappers[i])
      if (crn_macro_pkg::wrappers[i].path == {own_path, ".u_ram"}) return i;
    return -1;
  endfunction

  // Flip bits through the wrapper's address map, some in the cycle of a write
  // to the same word, and read each word back
  task automatic flip_check();
    int wrapper;
    int flipped;
    int watched;
    wrapper = find_own();
    flipped = 0;
    watched = 0;
    #1;
    if (wrapper < 0) begin
      errors++;
      $display("%s: wrapper not registered for flips", NAME);
      return;
    end
    for (int n = 0; n < FLIPS; n++) begin
      int address;
      int bit_index;
      bit with_write;
      bit flops;
      int id;
      int watch_addr;
      int watch;
      address = int'($urandom_range(0, DEPTH - 1));
      bit_index = int'($urandom_range(0, WIDTH - 1));
      with_write = (n % 3 == 0);
      ram_wr_en = with_write;
      ram_wr_addr = ADDR_W'(address);
      ram_wdata = random_word();
      ram_rd_en = 0;
      while (crn_macro_pkg::flip_lock) begin
        @(posedge clk);
        #1;
      end
      crn_macro_pkg::flip_lock = 1'b1;
      if (!crn_macro_pkg::request_flip(wrapper, address, bit_index, flops, id, watch_addr)) begin
        errors++;
        $display("%s: no tile holds word %0d bit %0d", NAME, address, bit_index);
        crn_macro_pkg::flip_lock = 1'b0;
        continue;
      end
      @(posedge clk);
      #1;
      crn_macro_pkg::clear_flip();
      crn_macro_pkg::flip_lock = 1'b0;
      if (with_write) begin
        model[address] = ram_wdata;
        written[address] = 1;
      end
      model[address][bit_index] = ~model[address][bit_index];
      watch = crn_macro_pkg::arm_watch(flops, id, watch_addr);
      ram_wr_en = 0;
      ram_rd_en = 1;
      ram_rd_addr = ADDR_W'(address);
      @(posedge clk);
      #1;
      ram_rd_en = 0;
      if (written[address] && ram_rdata !== model[address]) begin
        errors++;
        if (errors < 5) begin
          $display("%s: flip of word %0d bit %0d not read back", NAME, address, bit_index);
          $display("  read     %h", ram_rdata);
          $display("  expected %h", model[address]);
        end
      end
      if (crn_macro_pkg::watches[watch].state == 2) watched++;
      flipped++;
    end
    if (watched != flipped) begin
      errors++;
      $display("%s: %0d of %0d flipped words seen read by their watch", NAME, watched, flipped);
    end
    $display("%s: %0d flips through the %s, %0d errors", NAME, flipped,
             string'(crn_macro_pkg::wrappers[wrapper].flops ? "flip port" : "macro models"), errors);
  endtask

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
    flip_check();
    done = 1;
  end

endmodule
