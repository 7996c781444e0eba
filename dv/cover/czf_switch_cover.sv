// Profile switch cover points

module czf_switch_cover (
    input logic clk,
    input logic rst_n,

    input logic select_valid,
    input logic select_rx,
    input logic tx_switch_done,
    input logic rx_switch_done
);

  logic tx_selected;
  logic rx_selected;

  // Count only switches that a select started, not the load after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_selected <= 1'b0;
      rx_selected <= 1'b0;
    end else begin
      if (select_valid && !select_rx) tx_selected <= 1'b1;
      else if (tx_switch_done) tx_selected <= 1'b0;
      if (select_valid && select_rx) rx_selected <= 1'b1;
      else if (rx_switch_done) rx_selected <= 1'b0;
    end
  end

  tx_profile_switch :
  cover property (@(posedge clk) disable iff (!rst_n) tx_switch_done && tx_selected);

  rx_profile_switch :
  cover property (@(posedge clk) disable iff (!rst_n) rx_switch_done && rx_selected);

endmodule

bind czf_switch czf_switch_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .select_valid(select_valid),
    .select_rx(select_rx),
    .tx_switch_done(tx_switch_done),
    .rx_switch_done(rx_switch_done)
);
