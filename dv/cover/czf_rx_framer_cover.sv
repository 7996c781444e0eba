// Receive framer cover points

module czf_rx_framer_cover
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned LINE_W = CFG.LINE_W
) (
    input logic clk,
    input logic rst_n,

    input czf_rx_state_e state,
    input logic rx_hold,
    input logic hunt_event,
    input logic check_event,
    input logic [LINE_OFFSET_W-1:0] base_offset,
    input logic [AW_LEN_W-1:0] aw_len
);

  czf_rx_state_e last_state;
  logic last_hold;
  logic found;

  // Register the state of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_state <= RX_OFF;
      last_hold  <= 1'b0;
    end else begin
      last_state <= state;
      last_hold  <= rx_hold;
    end
  end

  off_to_hunt :
  cover property (@(posedge clk) disable iff (!rst_n) (last_state == RX_OFF) && (state == RX_HUNT));

  hunt_to_off :
  cover property (@(posedge clk) disable iff (!rst_n) (last_state == RX_HUNT) && (state == RX_OFF));

  hunt_to_presync :
  cover property (@(posedge clk) disable iff (!rst_n)
      (last_state == RX_HUNT) && (state == RX_PRESYNC));

  presync_to_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      (last_state == RX_PRESYNC) && (state == RX_OFF));

  presync_to_hunt_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      (last_state == RX_PRESYNC) && (state == RX_HUNT) && last_hold);

  presync_to_hunt_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
      (last_state == RX_PRESYNC) && (state == RX_HUNT) && !last_hold);

  presync_to_lock :
  cover property (@(posedge clk) disable iff (!rst_n)
      (last_state == RX_PRESYNC) && (state == RX_LOCK));

  lock_to_off :
  cover property (@(posedge clk) disable iff (!rst_n) (last_state == RX_LOCK) && (state == RX_OFF));

  lock_to_hunt :
  cover property (@(posedge clk) disable iff (!rst_n)
      (last_state == RX_LOCK) && (state == RX_HUNT));

  // Cover every start position from which the word runs into the next beat
  assign found = hunt_event || check_event;

  for (genvar offset = LINE_W - AW_MAX + 1; offset < LINE_W; offset++) begin : g_straddle
    aw_straddle :
    cover property (@(posedge clk) disable iff (!rst_n)
        found && (base_offset == LINE_OFFSET_W'(offset)) && (32'(aw_len) > LINE_W - offset));
  end

endmodule

bind czf_rx_framer czf_rx_framer_cover #(
    .CFG(CFG)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .rx_hold(rx_hold),
    .hunt_event((state == RX_HUNT) && ctrl.rx_enable && stage_move[CHECK_STAGE] && hunt_found && !rx_hold),
    .check_event(stage_move[CHECK_STAGE] && at_check && check_match),
    .base_offset(base_offset),
    .aw_len(aw_len)
);
