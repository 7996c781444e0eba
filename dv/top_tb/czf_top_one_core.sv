// One-core top for early end-to-end runs

module czf_top_one_core
  import czf_pkg::*;
(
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
    input  logic                   s_axis_llr_tvalid,
    output logic                   s_axis_llr_tready,
    input  logic [LLR_TDATA_W-1:0] s_axis_llr_tdata,

    // Decoded payload
    output logic                               m_axis_pay_tvalid,
    input  logic                               m_axis_pay_tready,
    output logic          [CZF_CFG.LINE_W-1:0] m_axis_pay_tdata,
    output logic                               m_axis_pay_tlast,
    output czf_pay_user_t                      m_axis_pay_tuser,

    // Transmit payload
    input  logic                      s_axis_txp_tvalid,
    output logic                      s_axis_txp_tready,
    input  logic [CZF_CFG.LINE_W-1:0] s_axis_txp_tdata,

    // Coded line
    output logic                               m_axis_txc_tvalid,
    input  logic                               m_axis_txc_tready,
    output logic          [CZF_CFG.LINE_W-1:0] m_axis_txc_tdata,
    output czf_txc_user_t                      m_axis_txc_tuser
);

  // Configuration with a single decoder core
  function automatic czf_cfg_t one_core_cfg();
    czf_cfg_t cfg;
    cfg = CZF_CFG;
    cfg.NUM_CORES = 1;
    return cfg;
  endfunction

  localparam czf_cfg_t OneCoreCfg = one_core_cfg();

  czf_top #(
      .CFG(OneCoreCfg)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata(s_axis_llr_tdata),
      .m_axis_pay_tvalid(m_axis_pay_tvalid),
      .m_axis_pay_tready(m_axis_pay_tready),
      .m_axis_pay_tdata(m_axis_pay_tdata),
      .m_axis_pay_tlast(m_axis_pay_tlast),
      .m_axis_pay_tuser(m_axis_pay_tuser),
      .s_axis_txp_tvalid(s_axis_txp_tvalid),
      .s_axis_txp_tready(s_axis_txp_tready),
      .s_axis_txp_tdata(s_axis_txp_tdata),
      .m_axis_txc_tvalid(m_axis_txc_tvalid),
      .m_axis_txc_tready(m_axis_txc_tready),
      .m_axis_txc_tdata(m_axis_txc_tdata),
      .m_axis_txc_tuser(m_axis_txc_tuser)
  );

endmodule
