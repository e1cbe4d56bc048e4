// Decoder core column stream probe

// verilator lint_save
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off BLKSEQ
module crn_tb_core_probe
  import crn_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             core_disp_done_valid,
    input logic             unld_core_start,
    input logic             core_unld_valid,
    input logic             unld_core_ready,
    input logic [COL_W-1:0] core_unld_col,
    input logic             core_disp_unld_done,
    input logic             unld_core_release,
    input logic             disp_core_kill
);

  // Count the events of the column stream
  always @(posedge clk) begin
    if (rst_n) begin
      if (core_disp_done_valid) begin
        crn_tb_probe_pkg::done_count[CORE_ID]++;
        crn_tb_probe_pkg::columns_taken[CORE_ID] = 0;
      end
      if (unld_core_start) begin
        crn_tb_probe_pkg::unload_starts[CORE_ID]++;
        crn_tb_probe_pkg::columns_taken[CORE_ID] = 0;
      end
      if (core_unld_valid && unld_core_ready) begin
        crn_tb_probe_pkg::last_column[CORE_ID] = int'(core_unld_col);
        crn_tb_probe_pkg::columns_taken[CORE_ID]++;
      end
      if (core_disp_unld_done) crn_tb_probe_pkg::unload_done_count[CORE_ID]++;
      if (unld_core_release) crn_tb_probe_pkg::release_count[CORE_ID]++;
    end
  end

endmodule
// verilator lint_restore
