// Bus load monitor of the uncorrectable error tests

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int F2_LINE_RING = 0;
localparam int F2_MEM_RING = 1;
localparam int F2_TX_RING = 4;
localparam int F2_POINT_LIMIT = 200000;
localparam int F2_FLIP_TRIES = 200;
localparam int F2_SETTLE_CYCLES = 3000;
localparam int F2_SLICE_BITS = 64;

// Track bursts in flight at the port
int f2_reads_max = 0;
int f2_writes_max = 0;
int f2_reads_by_id[1 << AXI_ID_W];
int f2_reads_by_id_at_max[1 << AXI_ID_W];

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    foreach (f2_reads_by_id[id]) f2_reads_by_id[id] = 0;
  end else begin
    if (axi_arvalid && axi_arready) f2_reads_by_id[axi_arid]++;
    if (axi_rvalid && axi_rready && axi_rlast) f2_reads_by_id[axi_rid]--;
    if (cov_reads_in_flight > f2_reads_max) begin
      f2_reads_max = cov_reads_in_flight;
      f2_reads_by_id_at_max = f2_reads_by_id;
    end
    if (cov_writes_in_flight > f2_writes_max) f2_writes_max = cov_writes_in_flight;
  end
end
