// Profile switch drain assertions for simulation

module czf_switch_props
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 tx_hold,
    input logic                                 tx_held,
    input logic                                 rx_hold,
    input logic                                 rx_held,
    input logic                                 dispatch_idle,
    input czf_core_status_t [CFG.NUM_CORES-1:0] core_status,
    input logic                                 tx_sched_valid,
    input logic                                 rx_sched_valid,
    input czf_code_hdr_t                        tx_hdr,
    input czf_code_hdr_t                        rx_hdr,
    input logic                                 tx_switch_done,
    input logic                                 rx_switch_done
);

  logic rx_drained;
  logic rx_drained_before;
  logic tx_drained_before;
  logic rx_quiet;
  logic tx_quiet;

  always_comb begin
    rx_drained = rx_held && dispatch_idle;
    for (int core = 0; core < int'(CFG.NUM_CORES); core++) begin
      if (!core_status[core].idle || !core_status[core].ibuf_free) rx_drained = 1'b0;
    end
  end

  // Mark a hold window once its side has been drained for two cycles in a row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_drained_before <= 1'b0;
      tx_drained_before <= 1'b0;
      rx_quiet <= 1'b0;
      tx_quiet <= 1'b0;
    end else begin
      rx_drained_before <= rx_hold && rx_drained;
      tx_drained_before <= tx_hold && tx_held;
      rx_quiet <= rx_hold && (rx_quiet || (rx_drained && rx_drained_before));
      tx_quiet <= tx_hold && (tx_quiet || (tx_held && tx_drained_before));
    end
  end

  // Broadcast and change the header only inside a drained hold window
  assert property (@(posedge clk) disable iff (!rst_n) rx_sched_valid |-> rx_hold && rx_quiet)
  else $error("czf_switch_props: receive broadcast before the receive side drained");

  assert property (@(posedge clk) disable iff (!rst_n) tx_sched_valid |-> tx_hold && tx_quiet)
  else $error("czf_switch_props: transmit broadcast before the encoder was held");

  assert property (@(posedge clk) disable iff (!rst_n) !$stable(rx_hdr) |-> $past(rx_hold) && rx_quiet)
  else $error("czf_switch_props: receive header changed outside a drained hold");

  assert property (@(posedge clk) disable iff (!rst_n) !$stable(tx_hdr) |-> $past(tx_hold) && tx_quiet)
  else $error("czf_switch_props: transmit header changed outside a held window");

  // Release the hold only after the broadcast, and stay drained through it
  assert property (@(posedge clk) disable iff (!rst_n) $fell(rx_hold) |-> rx_switch_done)
  else $error("czf_switch_props: receive hold released without a switch");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(tx_hold) |-> tx_switch_done)
  else $error("czf_switch_props: transmit hold released without a switch");

  assert property (@(posedge clk) disable iff (!rst_n) rx_sched_valid |-> rx_drained)
  else $error("czf_switch_props: receive side ran during its broadcast");

  assert property (@(posedge clk) disable iff (!rst_n) tx_sched_valid |-> tx_held)
  else $error("czf_switch_props: transmit side ran during its broadcast");

endmodule

bind czf_switch czf_switch_props #(
    .CFG(CFG)
) u_switch_props (
    .clk(clk),
    .rst_n(rst_n),
    .tx_hold(tx_hold),
    .tx_held(tx_held),
    .rx_hold(rx_hold),
    .rx_held(rx_held),
    .dispatch_idle(dispatch_idle),
    .core_status(core_status),
    .tx_sched_valid(tx_sched_valid),
    .rx_sched_valid(rx_sched_valid),
    .tx_hdr(tx_hdr),
    .rx_hdr(rx_hdr),
    .tx_switch_done(tx_switch_done),
    .rx_switch_done(rx_switch_done)
);
