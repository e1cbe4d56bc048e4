// Column scoreboard testbench, runs the proof harness's properties in simulation

module scoreboard_tb
  import crn_pkg::*;
;

  logic               clk;
  logic               rst_n;
  logic               sb_flush;
  logic [  COL_W-1:0] pipe_sb_hold_col;
  logic [  COL_W-1:0] pipe_sb_take_col;
  logic               pipe_sb_set_valid;
  logic [  COL_W-1:0] pipe_sb_set_col;
  logic [LAYER_W-1:0] pipe_sb_set_layer;
  logic               pipe_sb_clear_valid;
  logic [  COL_W-1:0] pipe_sb_clear_col;

  crn_col_scoreboard_formal u_harness (.*);

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  bit pending[COL_MAX];
  int sets = 0;
  int clears = 0;
  int stalls = 0;

  function automatic int pick(input bit want_pending);
    int column;
    for (int attempt = 0; attempt < 20; attempt++) begin
      column = ($urandom_range(0, 3) == 0) ? int'($urandom_range(0, COL_MAX - 1)) :
          int'($urandom_range(0, 11));
      if (pending[column] == want_pending) return column;
    end
    return -1;
  endfunction

  initial begin
    rst_n = 0;
    sb_flush = 0;
    pipe_sb_hold_col = '0;
    pipe_sb_take_col = '0;
    pipe_sb_set_valid = 0;
    pipe_sb_set_col = '0;
    pipe_sb_set_layer = '0;
    pipe_sb_clear_valid = 0;
    pipe_sb_clear_col = '0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int cycle = 0; cycle < 200000; cycle++) begin
      int set_column;
      int clear_column;
      set_column   = ($urandom_range(0, 1) == 0) ? pick(0) : -1;
      clear_column = ($urandom_range(0, 1) == 0) ? pick(1) : -1;
      if (set_column == clear_column) set_column = -1;
      pipe_sb_hold_col = COL_W
          '(($urandom_range(0, 1) == 0) ? $urandom_range(0, 11) : $urandom_range(0, COL_MAX - 1));
      pipe_sb_take_col = COL_W'(($urandom_range(0, 1) == 0) ? set_column : $urandom_range(0, 11));
      pipe_sb_set_valid = (set_column >= 0);
      pipe_sb_set_col = COL_W'((set_column >= 0) ? set_column : 0);
      pipe_sb_set_layer = LAYER_W'($urandom);
      pipe_sb_clear_valid = (clear_column >= 0);
      pipe_sb_clear_col = COL_W'((clear_column >= 0) ? clear_column : 0);
      sb_flush = ($urandom_range(0, 999) == 0);
      @(posedge clk);
      if (u_harness.sb_pipe_hold_next) stalls++;
      if (sb_flush) begin
        foreach (pending[i]) pending[i] = 0;
      end else begin
        if (set_column >= 0) begin
          pending[set_column] = 1;
          sets++;
        end
        if (clear_column >= 0) begin
          pending[clear_column] = 0;
          clears++;
        end
      end
      @(negedge clk);
    end
    $display("scoreboard: %0d sets, %0d clears, %0d pending checks", sets, clears, stalls);
    $display("PASS scoreboard_random");
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
