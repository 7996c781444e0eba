// Chuzhou-FEC top level

module czf_top
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type pay_user_t = czf_pay_user_t,
    parameter type txc_user_t = czf_txc_user_t
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq,

    // Receive LLRs
    input  logic                                   s_axis_llr_tvalid,
    output logic                                   s_axis_llr_tready,
    input  logic [CFG.LINE_W*CFG.LLR_W-1:0] s_axis_llr_tdata,

    // Decoded payload
    output logic                    m_axis_pay_tvalid,
    input  logic                    m_axis_pay_tready,
    output logic [CFG.LINE_W-1:0] m_axis_pay_tdata,
    output logic                    m_axis_pay_tlast,
    output pay_user_t               m_axis_pay_tuser,

    // Transmit payload
    input  logic                    s_axis_txp_tvalid,
    output logic                    s_axis_txp_tready,
    input  logic [CFG.LINE_W-1:0] s_axis_txp_tdata,

    // Coded line
    output logic                    m_axis_txc_tvalid,
    input  logic                    m_axis_txc_tready,
    output logic [CFG.LINE_W-1:0] m_axis_txc_tdata,
    output txc_user_t               m_axis_txc_tuser
);

endmodule
