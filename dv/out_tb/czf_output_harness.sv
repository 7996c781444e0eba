// Output unit harness

module czf_output_harness
  import czf_pkg::*;
#(
    localparam int unsigned CORES = CZF_CFG.NUM_CORES,
    localparam int unsigned LANES = CZF_CFG.LANES,
    localparam int unsigned TAG_W = CZF_CFG.TAG_W
) (
    input logic clk,
    input logic rst_n,

    // Results, one field per core
    input  logic [CORES-1:0]                 res_valid,
    input  logic [CORES-1:0][     TAG_W-1:0] res_tag,
    input  logic [CORES-1:0][CW_INDEX_W-1:0] res_cw_index,
    input  logic [CORES-1:0][  AW_LEN_W-1:0] res_align_len,
    input  logic [CORES-1:0][       Z_W-1:0] res_z,
    input  logic [CORES-1:0][      NB_W-1:0] res_nb,
    input  logic [CORES-1:0][      NB_W-1:0] res_kb,
    input  logic [CORES-1:0][    ITER_W-1:0] res_iterations,
    input  logic [CORES-1:0]                 res_checked,
    input  logic [CORES-1:0]                 res_uncorrectable,
    input  logic [CORES-1:0][ CW_BITS_W-1:0] res_corrected,
    output logic [CORES-1:0]                 res_release,

    // Output buffer reads
    output logic [CORES-1:0][LANES-1:0]                    obuf_enable,
    output logic [CORES-1:0][LANES-1:0][       WORD_W-1:0] obuf_address,
    input  logic [CORES-1:0][LANES-1:0][CZF_CFG.Z_MAX-1:0] obuf_data,

    // Payload stream
    output logic                      m_axis_pay_tvalid,
    input  logic                      m_axis_pay_tready,
    output logic [CZF_CFG.LINE_W-1:0] m_axis_pay_tdata,
    output logic                      m_axis_pay_tlast,
    output logic [    PAY_USER_W-1:0] m_axis_pay_tuser,

    // Statistics event
    output logic                 cw_event_valid,
    output logic                 event_uncorrectable,
    output logic [   ITER_W-1:0] event_iterations,
    output logic [CW_BITS_W-1:0] event_corrected,
    output logic [CW_BITS_W-1:0] event_code_bits
);

  czf_cw_result_t [CORES-1:0] res;
  czf_obuf_rd_t [CORES-1:0] obuf_rd;
  czf_obuf_data_t [CORES-1:0] obuf_words;
  czf_pay_user_t user;
  czf_cw_event_t cw_event;

  // Pack the result fields
  always_comb begin
    for (int core = 0; core < int'(CORES); core++) begin
      res[core] = '0;
      res[core].desc.tag = res_tag[core];
      res[core].desc.cw_index = res_cw_index[core];
      res[core].desc.align_len = res_align_len[core];
      res[core].desc.z = res_z[core];
      res[core].desc.nb = res_nb[core];
      res[core].desc.kb = res_kb[core];
      res[core].iterations = res_iterations[core];
      res[core].checked = res_checked[core];
      res[core].uncorrectable = res_uncorrectable[core];
      res[core].corrected = res_corrected[core];
      obuf_enable[core] = obuf_rd[core].enable;
      obuf_address[core] = obuf_rd[core].address;
      obuf_words[core] = obuf_data[core];
    end
  end

  czf_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .res_valid(res_valid),
      .res(res),
      .res_release(res_release),
      .obuf_rd(obuf_rd),
      .obuf_data(obuf_words),
      .m_axis_pay_tvalid(m_axis_pay_tvalid),
      .m_axis_pay_tready(m_axis_pay_tready),
      .m_axis_pay_tdata(m_axis_pay_tdata),
      .m_axis_pay_tlast(m_axis_pay_tlast),
      .m_axis_pay_tuser(user),
      .cw_event_valid(cw_event_valid),
      .cw_event(cw_event)
  );

  assign m_axis_pay_tuser = user;
  assign event_uncorrectable = cw_event.uncorrectable;
  assign event_iterations = cw_event.iterations;
  assign event_corrected = cw_event.corrected;
  assign event_code_bits = cw_event.code_bits;

endmodule
