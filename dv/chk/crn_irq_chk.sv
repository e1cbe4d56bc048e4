// Interrupt checker

module crn_irq_chk
  import crn_pkg::*;
#(
    parameter int IRQ_W = 20
) (
    input logic             clk,
    input logic             rst_n,
    input logic [IRQ_W-1:0] status_q,
    input logic [IRQ_W-1:0] status_set,
    input logic [IRQ_W-1:0] regs_irq_clear,
    input logic [IRQ_W-1:0] regs_irq_enable,
    input logic             irq
);

  // The output follows status and enable by one register
  irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(status_q & regs_irq_enable)));

  for (genvar i = 0; i < IRQ_W; i++) begin : g_bit
    // A bit rises only from its own event
    bit_set_cause :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        status_q[i]
    ) |-> $past(
        status_set[i]
    ));

    // A bit falls only when software clears it
    bit_clear_cause :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        status_q[i]
    ) |-> $past(
        regs_irq_clear[i]
    ));
  end

endmodule

bind crn_irq crn_irq_chk u_irq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .status_q(status_q),
    .status_set(status_set),
    .regs_irq_clear(regs_irq_clear),
    .regs_irq_enable(regs_irq_enable),
    .irq(irq)
);
