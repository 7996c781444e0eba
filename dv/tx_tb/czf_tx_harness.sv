// Transmit unit test harness

module czf_tx_harness
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                tx_enable,
    input logic [  AW_MAX-1:0] aw_word,
    input logic [AW_LEN_W-1:0] aw_len,

    input logic [ Z_W-1:0] hdr_z,
    input logic [MB_W-1:0] hdr_mb,
    input logic [NB_W-1:0] hdr_nb,

    input logic               sched_valid,
    input logic [  ROW_W-1:0] sched_position,
    input logic [  ROW_W-1:0] sched_row,
    input logic [ENTRY_W-1:0] sched_index,
    input logic [  COL_W-1:0] sched_column,
    input logic [SHIFT_W-1:0] sched_shift,
    input logic               sched_last,

    input  logic tx_hold,
    output logic tx_held,
    output logic tx_idle,

    input  logic                      s_axis_txp_tvalid,
    output logic                      s_axis_txp_tready,
    input  logic [CZF_CFG.LINE_W-1:0] s_axis_txp_tdata,

    output logic                      m_axis_txc_tvalid,
    input  logic                      m_axis_txc_tready,
    output logic [CZF_CFG.LINE_W-1:0] m_axis_txc_tdata,
    output logic                      sf_start,
    output logic [ LINE_OFFSET_W-1:0] sf_offset,

    output logic framer_stopping
);

  czf_ctrl_t ctrl;
  czf_code_hdr_t hdr;
  czf_sched_entry_t entry;
  czf_txc_user_t user;

  always_comb begin
    ctrl = '0;
    ctrl.tx_enable = tx_enable;
    ctrl.aw_word = aw_word;
    ctrl.aw_len = aw_len;

    hdr = '0;
    hdr.z = hdr_z;
    hdr.mb = hdr_mb;
    hdr.nb = hdr_nb;
    hdr.kb = hdr_nb - NB_W'(hdr_mb);

    entry.position = sched_position;
    entry.row = sched_row;
    entry.index = sched_index;
    entry.column = sched_column;
    entry.shift = sched_shift;
    entry.last = sched_last;
  end

  assign sf_start = user.sf_start;
  assign sf_offset = user.sf_offset;

  // Show that the framer has taken a stop
  assign framer_stopping = u_tx.seq_idle;

  czf_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .tx_hdr(hdr),
      .tx_sched_valid(sched_valid),
      .tx_sched_entry(entry),
      .tx_hold(tx_hold),
      .tx_held(tx_held),
      .tx_idle(tx_idle),
      .s_axis_txp_tvalid(s_axis_txp_tvalid),
      .s_axis_txp_tready(s_axis_txp_tready),
      .s_axis_txp_tdata(s_axis_txp_tdata),
      .m_axis_txc_tvalid(m_axis_txc_tvalid),
      .m_axis_txc_tready(m_axis_txc_tready),
      .m_axis_txc_tdata(m_axis_txc_tdata),
      .m_axis_txc_tuser(user)
  );

endmodule
