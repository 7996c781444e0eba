// Output unit cover points

module czf_output_cover
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned CORES = CFG.NUM_CORES
) (
    input logic clk,
    input logic rst_n,

    input logic [CORES-1:0] res_valid,
    input logic m_axis_pay_tvalid,
    input logic m_axis_pay_tready
);

  // Take the point from six-core builds only, because the layout build has two cores
  if (CORES == 6) begin : g_six
    six_cores_done_output_stalled :
    cover property (@(posedge clk) disable iff (!rst_n)
        (res_valid == '1) && m_axis_pay_tvalid && !m_axis_pay_tready);
  end

endmodule

bind czf_output czf_output_cover #(
    .CFG(CFG)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res_valid),
    .m_axis_pay_tvalid(m_axis_pay_tvalid),
    .m_axis_pay_tready(m_axis_pay_tready)
);
