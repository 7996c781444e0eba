// Dispatcher lane funnel

// Layout slice of the dispatcher. The window register stands for back_llr and front_llr
// and the output register for the lane's ibuf_wr.llr. The window is shifted in one LLR
// per cycle, because every port that ends in a flop needs about ten hold buffers
// against the minimum input delay.
module czf_funnel_stage
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned LINE_W = CFG.LINE_W,
    localparam int unsigned LLR_W = CFG.LLR_W,
    localparam int unsigned SIZE = CFG.Z_MAX,
    localparam int unsigned PLACE_W = LINE_OFFSET_W + 1
) (
    input  logic                          clk,
    input  logic [  LLR_W-1:0]            llr,
    input  logic [PLACE_W-1:0]            offset,
    output logic [   SIZE-1:0][LLR_W-1:0] lane_llr
);

  logic [2*LINE_W-1:0][LLR_W-1:0] window;
  logic [PLACE_W-1:0] offset_a;
  logic [SIZE-1:0][LLR_W-1:0] cut;

  // Shift the window and load the offset
  always_ff @(posedge clk) begin
    window   <= {llr, window[2*LINE_W-1:1]};
    offset_a <= offset;
  end

  czf_rx_funnel #(
      .IN_N   (2 * LINE_W),
      .OUT_N  (SIZE),
      .ELEM_W (LLR_W),
      .SHIFT_W(PLACE_W)
  ) u_funnel (
      .data_in (window),
      .shift   (offset_a),
      .data_out(cut)
  );

  // Register the lane's block
  always_ff @(posedge clk) lane_llr <= cut;

endmodule
