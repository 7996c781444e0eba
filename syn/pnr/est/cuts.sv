module czf_output_cutx import czf_pkg::*; #(
    parameter int unsigned CUT_Z = 32, parameter int unsigned CUT_LINE = 256,
    localparam czf_cfg_t CFG = cut_cfg(CUT_Z, CUT_LINE)
) (
    input logic clk, input logic rst_n,
    input  logic [CFG.NUM_CORES-1:0] res_valid,
    input  czf_cw_result_t [CFG.NUM_CORES-1:0] res,
    output logic [CFG.NUM_CORES-1:0] res_release,
    output czf_obuf_rd_t [CFG.NUM_CORES-1:0] obuf_rd,
    input  logic [CFG.NUM_CORES-1:0][CFG.LANES-1:0][CFG.Z_MAX-1:0] obuf_data,
    output logic m_axis_pay_tvalid, input logic m_axis_pay_tready,
    output logic [CFG.LINE_W-1:0] m_axis_pay_tdata, output logic m_axis_pay_tlast,
    output czf_pay_user_t m_axis_pay_tuser,
    output logic cw_event_valid, output czf_cw_event_t cw_event);
  function automatic czf_cfg_t cut_cfg(input int unsigned z, input int unsigned line);
    czf_cfg_t cfg = CZF_CFG; cfg.Z_MAX = z; cfg.LINE_W = line; return cfg;
  endfunction
  czf_output #(.CFG(CFG), .obuf_data_t(logic [CFG.LANES-1:0][CFG.Z_MAX-1:0])) u_output (.*);
endmodule
module czf_output_z32 import czf_pkg::*; (input logic clk, input logic rst_n,
    input logic [1:0] res_valid, input czf_cw_result_t [1:0] res, output logic [1:0] res_release,
    output czf_obuf_rd_t [1:0] obuf_rd, input logic [1:0][7:0][31:0] obuf_data,
    output logic m_axis_pay_tvalid, input logic m_axis_pay_tready, output logic [255:0] m_axis_pay_tdata,
    output logic m_axis_pay_tlast, output czf_pay_user_t m_axis_pay_tuser, output logic cw_event_valid,
    output czf_cw_event_t cw_event);
  czf_output_cutx #(.CUT_Z(32), .CUT_LINE(256)) u (.*);
endmodule
module czf_output_l128 import czf_pkg::*; (input logic clk, input logic rst_n,
    input logic [1:0] res_valid, input czf_cw_result_t [1:0] res, output logic [1:0] res_release,
    output czf_obuf_rd_t [1:0] obuf_rd, input logic [1:0][7:0][63:0] obuf_data,
    output logic m_axis_pay_tvalid, input logic m_axis_pay_tready, output logic [127:0] m_axis_pay_tdata,
    output logic m_axis_pay_tlast, output czf_pay_user_t m_axis_pay_tuser, output logic cw_event_valid,
    output czf_cw_event_t cw_event);
  czf_output_cutx #(.CUT_Z(64), .CUT_LINE(128)) u (.*);
endmodule
