// Issue stage checker

module crn_check_issue_chk
  import crn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               pipe_issue_clear,
    input logic               valid_p0,
    input logic               issue_p0,
    input logic               take_p0,
    input logic               pending_p0,
    input code_entry_t        entry_p0,
    input logic [COL_MAX-1:0] sb_pending_q
);

  // The flag looked up a cycle ahead equals the scoreboard bit of the waiting entry
  issue_pending_exact :
  assert property (@(posedge clk) disable iff (!rst_n || pipe_issue_clear)
      valid_p0 |-> pending_p0 == sb_pending_q[entry_p0.col]);

  // An entry issues only from a full register and never with its column pending
  issue_from_valid :
  assert property (@(posedge clk) disable iff (!rst_n) issue_p0 |-> valid_p0 && !pending_p0);

  // A waiting entry holds
  issue_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n || pipe_issue_clear)
      valid_p0 && !issue_p0 && !take_p0 |=> valid_p0 && $stable(entry_p0));


  // Last issued entry, cleared with the pipeline
  logic [COL_W-1:0] issued_col_q;
  logic             issued_eol_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_col_q <= '0;
      issued_eol_q <= 1'b0;
    end else if (pipe_issue_clear) begin
      issued_eol_q <= 1'b0;
    end else if (issue_p0) begin
      issued_col_q <= entry_p0.col;
      issued_eol_q <= entry_p0.eol;
    end
  end

  // Same column last in one layer and first in the next
  c_adjacent_layers :
  cover property (@(posedge clk) disable iff (!rst_n || pipe_issue_clear)
      issue_p0 && issued_eol_q && entry_p0.col == issued_col_q);

  c_adjacent_stall :
  cover property (@(posedge clk) disable iff (!rst_n || pipe_issue_clear)
      valid_p0 && pending_p0 && issued_eol_q && entry_p0.col == issued_col_q);

endmodule

bind crn_check_issue crn_check_issue_chk u_check_issue_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pipe_issue_clear(pipe_issue_clear),
    .valid_p0        (valid_p0),
    .issue_p0        (issue_p0),
    .take_p0         (take_p0),
    .pending_p0      (pending_p0),
    .entry_p0        (entry_p0),
    .sb_pending_q    (u_scoreboard.pending_q)
);
