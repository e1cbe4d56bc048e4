// Abort phase monitor of the sweeps

// Lint sees partly read register words as unused
/* verilator lint_off UNUSEDSIGNAL */

localparam int SWEEP_LINE_RING = 0;
localparam int SWEEP_MEM_RING = 1;
localparam int SWEEP_TX_RING = 4;
localparam int SWEEP_STATE_WAIT = 100000;
localparam int SWEEP_PHASE_WAIT = 100000;
localparam int SWEEP_DESC_SETTLE = 400;
localparam int SWEEP_SERVICE_SETTLE = 200;
localparam logic [31:0] SWEEP_RING_BITS = 32'h0000_FFFF;

// Abort phases seen at the APB port, classified as the abort cover group does
bit          sweep_watch = 1'b0;
int unsigned sweep_phase_hits[string];
bit          sweep_discarded[int];
int unsigned sweep_completed_at_arm[NUM_RINGS];
int unsigned sweep_desc_errors = 0;
int unsigned sweep_cpl_errors = 0;

function automatic void sweep_note_abort(input int ring);
  string kind;
  string phases[$];
  string text = "";
  case (ring_kind[ring])
    int'(RING_RX_LINE): kind = "line";
    int'(RING_RX_MEM): kind = "mem";
    default: kind = "tx";
  endcase
  if (ring_pending[ring].size() == 0) begin
    phases.push_back("idle");
  end else begin
    if (kind == "tx" && cov_tx_in_frame) phases.push_back("egress");
    if (kind == "line" && !u_rx.frame_start && rx_tdest == RING_W'(ring)) phases.push_back("frame");
    if (kind != "tx" && cov_core_busy(ring, 1'b0, 1'b0)) phases.push_back("decode");
    if (kind != "tx" && cov_core_busy(ring, 1'b0, 1'b1)) phases.push_back("redecode");
    if (kind != "tx" && cov_core_busy(ring, 1'b1, 1'b0)) phases.push_back("unload");
    if (phases.size() == 0) phases.push_back("waiting");
  end
  foreach (phases[i]) begin
    string key;
    key = {kind, "_", phases[i]};
    sweep_phase_hits[key] = sweep_phase_hits.exists(key) ? sweep_phase_hits[key] + 1 : 1;
    text = {text, " ", phases[i]};
  end
  $display("[%0d] %s: abort of ring %0d (%s) with %0d jobs pending, phase:%s", cycle, test_name,
           ring, kind, ring_pending[ring].size(), text);
endfunction

always @(posedge clk) begin
  automatic int offset = int'(apb_paddr) - int'(REG_RING_BASE);
  if (sweep_watch && rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr
      && apb_pwdata[1] && offset >= 0 && offset < int'(REG_RING_STRIDE) * NUM_RINGS
      && offset % int'(REG_RING_STRIDE) == int'(RING_CONTROL)) begin
    sweep_note_abort(offset / int'(REG_RING_STRIDE));
  end
end
