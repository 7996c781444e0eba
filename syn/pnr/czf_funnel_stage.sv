// Dispatcher lane funnel

// Layout slice of the dispatcher. The two window registers stand for front_llr and
// back_llr, loaded here as a plain two-beat shift, and the output register stands for
// the lane's ibuf_wr.llr.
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
    input  logic [ LINE_W-1:0][LLR_W-1:0] beat,
    input  logic [PLACE_W-1:0]            offset,
    output logic [   SIZE-1:0][LLR_W-1:0] lane_llr
);

  logic [LINE_W-1:0][LLR_W-1:0] front_llr;
  logic [LINE_W-1:0][LLR_W-1:0] back_llr;
  logic [PLACE_W-1:0] offset_a;
  logic [SIZE-1:0][LLR_W-1:0] cut;

  // Load the window and the offset
  always_ff @(posedge clk) begin
    back_llr  <= beat;
    front_llr <= back_llr;
    offset_a  <= offset;
  end

  czf_rx_funnel #(
      .IN_N   (2 * LINE_W),
      .OUT_N  (SIZE),
      .ELEM_W (LLR_W),
      .SHIFT_W(PLACE_W)
  ) u_funnel (
      .data_in ({back_llr, front_llr}),
      .shift   (offset_a),
      .data_out(cut)
  );

  // Register the lane's block
  always_ff @(posedge clk) lane_llr <= cut;

endmodule
