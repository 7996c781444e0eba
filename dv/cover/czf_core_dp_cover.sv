// Core datapath cover points

module czf_core_dp_cover
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES,
    localparam int unsigned QUEUE_DEPTH = COLUMN_WORDS,
    localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH),
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic flush,
    input logic [LANES-1:0] push,
    input logic [LANES-1:0][QUEUE_PTR_W-1:0] wr_ptr,
    input logic [LANES-1:0][QUEUE_PTR_W-1:0] rd_addr,
    input logic [LANES-1:0][QUEUE_COUNT_W-1:0] count
);

  logic [LANES-1:0] full_lane;
  logic [LANES-1:0] bypass_lane;

  // Flag full queues and reads of the entry being written
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      full_lane[lane]   = (32'(count[lane]) == QUEUE_DEPTH);
      bypass_lane[lane] = !flush && push[lane] && (rd_addr[lane] == wr_ptr[lane]);
    end
  end

  qbuf_full :
  cover property (@(posedge clk) disable iff (!rst_n) full_lane != '0);

  qbuf_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) bypass_lane != '0);

endmodule

bind czf_core_dp czf_core_dp_cover #(
    .CFG(CFG)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .push(b1_push),
    .wr_ptr(queue_wr_ptr),
    .rd_addr(queue_rd_addr),
    .count(queue_count)
);
