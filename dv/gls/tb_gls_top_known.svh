// Subsystem gate-level checks of known outputs

// Control outputs must stay known from the end of reset on. The reduction
// stands in for $isunknown, which Icarus 13 misjudges on a concatenation.
bit control_watch = 1'b0;
int control_unknown = 0;

function automatic bit control_known();
  return (^{
        irq,
        apb_pready,
        apb_pslverr,
        axi_awvalid,
        axi_wvalid,
        axi_wlast,
        axi_bready,
        axi_arvalid,
        axi_rready,
        rx_tready,
        tx_tvalid,
        tx_tlast,
        tx_tuser
      }) !== 1'bx;
endfunction

// Every output, data included, must be known from the end of reset on
bit output_watch = 1'b0;
int output_unknown = 0;

function automatic bit outputs_known();
  return (^{
        irq,
        apb_pready,
        apb_pslverr,
        apb_prdata,
        axi_awid,
        axi_awaddr,
        axi_awlen,
        axi_awsize,
        axi_awburst,
        axi_awcache,
        axi_awprot,
        axi_awvalid,
        axi_wdata,
        axi_wstrb,
        axi_wlast,
        axi_wvalid,
        axi_bready,
        axi_arid,
        axi_araddr,
        axi_arlen,
        axi_arsize,
        axi_arburst,
        axi_arcache,
        axi_arprot,
        axi_arvalid,
        axi_rready,
        rx_tready,
        tx_tvalid,
        tx_tdata,
        tx_tuser,
        tx_tdest,
        tx_tlast
      }) !== 1'bx;
endfunction

// Name the outputs that are unknown
function automatic string unknown_outputs();
  string list = "";
  if ((^irq) === 1'bx) list = {list, " irq"};
  if ((^apb_pready) === 1'bx) list = {list, " apb_pready"};
  if ((^apb_pslverr) === 1'bx) list = {list, " apb_pslverr"};
  if ((^apb_prdata) === 1'bx) list = {list, " apb_prdata"};
  if ((^axi_awid) === 1'bx) list = {list, " axi_awid"};
  if ((^axi_awaddr) === 1'bx) list = {list, " axi_awaddr"};
  if ((^axi_awlen) === 1'bx) list = {list, " axi_awlen"};
  if ((^axi_awsize) === 1'bx) list = {list, " axi_awsize"};
  if ((^axi_awburst) === 1'bx) list = {list, " axi_awburst"};
  if ((^axi_awcache) === 1'bx) list = {list, " axi_awcache"};
  if ((^axi_awprot) === 1'bx) list = {list, " axi_awprot"};
  if ((^axi_awvalid) === 1'bx) list = {list, " axi_awvalid"};
  if ((^axi_wdata) === 1'bx) list = {list, " axi_wdata"};
  if ((^axi_wstrb) === 1'bx) list = {list, " axi_wstrb"};
  if ((^axi_wlast) === 1'bx) list = {list, " axi_wlast"};
  if ((^axi_wvalid) === 1'bx) list = {list, " axi_wvalid"};
  if ((^axi_bready) === 1'bx) list = {list, " axi_bready"};
  if ((^axi_arid) === 1'bx) list = {list, " axi_arid"};
  if ((^axi_araddr) === 1'bx) list = {list, " axi_araddr"};
  if ((^axi_arlen) === 1'bx) list = {list, " axi_arlen"};
  if ((^axi_arsize) === 1'bx) list = {list, " axi_arsize"};
  if ((^axi_arburst) === 1'bx) list = {list, " axi_arburst"};
  if ((^axi_arcache) === 1'bx) list = {list, " axi_arcache"};
  if ((^axi_arprot) === 1'bx) list = {list, " axi_arprot"};
  if ((^axi_arvalid) === 1'bx) list = {list, " axi_arvalid"};
  if ((^axi_rready) === 1'bx) list = {list, " axi_rready"};
  if ((^rx_tready) === 1'bx) list = {list, " rx_tready"};
  if ((^tx_tvalid) === 1'bx) list = {list, " tx_tvalid"};
  if ((^tx_tdata) === 1'bx) list = {list, " tx_tdata"};
  if ((^tx_tuser) === 1'bx) list = {list, " tx_tuser"};
  if ((^tx_tdest) === 1'bx) list = {list, " tx_tdest"};
  if ((^tx_tlast) === 1'bx) list = {list, " tx_tlast"};
  return list;
endfunction

always @(negedge clk) begin
  #0.5;
  if (output_watch && !outputs_known()) begin
    if (output_unknown == 0)
      $display("  note at cycle %0d: unknown output%s", cycle, unknown_outputs());
    output_unknown = output_unknown + 1;
  end
  if (control_watch && !control_known()) begin
    if (control_unknown == 0)
      $display("  error at cycle %0d: unknown control output%s", cycle, unknown_outputs());
    control_unknown = control_unknown + 1;
  end
end
