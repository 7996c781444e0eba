// Output unit at half the line width

// Layout cut of czf_output. The unit is laid out whole, from its own RTL, with the line
// width of the layout configuration halved to 128 bits, because at 256 bits it has about
// 42,500 cells after the flow's synthesis. The read group and the accumulator follow the
// line width, so they are halved with it, while the cores, lanes and Z_MAX stay those of
// the layout configuration. The unit's registers stay where they are: the result and the
// read data go into registers, and the beats come out of the FIFO.
//
// The package's LINE_COUNT_W and LINE_OFFSET_W stay those of 256-bit lines, so the
// sideband keeps its width and the payload tail is taken modulo 256. This cut is for
// layout and is not a working 128-bit output unit.
module czf_output_half
  import czf_pkg::*;
#(
    localparam czf_cfg_t CFG = half_line(CZF_CFG),
    localparam int unsigned CORES = CFG.NUM_CORES
) (
    input logic clk,
    input logic rst_n,

    input  logic           [CORES-1:0] res_valid,
    input  czf_cw_result_t [CORES-1:0] res,
    output logic           [CORES-1:0] res_release,
    output czf_obuf_rd_t   [CORES-1:0] obuf_rd,
    input  czf_obuf_data_t [CORES-1:0] obuf_data,

    output logic                     m_axis_pay_tvalid,
    input  logic                     m_axis_pay_tready,
    output logic     [CFG.LINE_W-1:0] m_axis_pay_tdata,
    output logic                     m_axis_pay_tlast,
    output czf_pay_user_t            m_axis_pay_tuser,

    output logic          cw_event_valid,
    output czf_cw_event_t cw_event
);

  function automatic czf_cfg_t half_line(input czf_cfg_t cfg);
    czf_cfg_t half;
    half = cfg;
    half.LINE_W = cfg.LINE_W / 2;
    return half;
  endfunction

  czf_output #(
      .CFG(CFG)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .res_valid(res_valid),
      .res(res),
      .res_release(res_release),
      .obuf_rd(obuf_rd),
      .obuf_data(obuf_data),
      .m_axis_pay_tvalid(m_axis_pay_tvalid),
      .m_axis_pay_tready(m_axis_pay_tready),
      .m_axis_pay_tdata(m_axis_pay_tdata),
      .m_axis_pay_tlast(m_axis_pay_tlast),
      .m_axis_pay_tuser(m_axis_pay_tuser),
      .cw_event_valid(cw_event_valid),
      .cw_event(cw_event)
  );

endmodule
