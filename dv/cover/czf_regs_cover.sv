// Interrupt cause cover points

module czf_regs_cover
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [IRQ_W-1:0] irq_set
);

  irq_lock_gained :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_LOCK_GAINED]);

  irq_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_LOCK_LOST]);

  irq_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_UNCORRECTABLE]);

  irq_validation_done :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_VALIDATION_DONE]);

  irq_rx_switch_done :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_RX_SWITCH_DONE]);

  irq_tx_switch_done :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_TX_SWITCH_DONE]);

endmodule

bind czf_regs czf_regs_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .irq_set(irq_set)
);
