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
    input  logic                            s_axis_llr_tvalid,
    output logic                            s_axis_llr_tready,
    input  logic [CFG.LINE_W*CFG.LLR_W-1:0] s_axis_llr_tdata,

    // Decoded payload
    output logic                       m_axis_pay_tvalid,
    input  logic                       m_axis_pay_tready,
    output logic      [CFG.LINE_W-1:0] m_axis_pay_tdata,
    output logic                       m_axis_pay_tlast,
    output pay_user_t                  m_axis_pay_tuser,

    // Transmit payload
    input  logic                  s_axis_txp_tvalid,
    output logic                  s_axis_txp_tready,
    input  logic [CFG.LINE_W-1:0] s_axis_txp_tdata,

    // Coded line
    output logic                       m_axis_txc_tvalid,
    input  logic                       m_axis_txc_tready,
    output logic      [CFG.LINE_W-1:0] m_axis_txc_tdata,
    output txc_user_t                  m_axis_txc_tuser
);

  // Ignore APB protection
  logic unused_pprot;

  assign unused_pprot = ^pprot;

  // Synchronize the reset release
  logic rst_sync_n;

  czf_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Connect registers and profiles
  czf_ctrl_t ctrl;
  czf_code_hdr_t tx_hdr;
  czf_code_hdr_t rx_hdr;
  logic tx_sched_valid;
  czf_sched_entry_t tx_sched_entry;
  logic rx_sched_valid;
  czf_sched_entry_t rx_sched_entry;
  logic tx_hold;
  logic tx_held;
  logic tx_idle;
  logic rx_hold;
  logic rx_held;
  logic rx_idle;
  czf_rx_state_e rx_state;
  czf_rx_event_t rx_event;
  logic cw_event_valid;
  czf_cw_event_t cw_event;
  logic dispatch_idle;
  czf_core_status_t [CFG.NUM_CORES-1:0] core_status;
  czf_regs_pkg::czf_prof_req_t prof_req;
  czf_regs_pkg::czf_prof_rsp_t prof_rsp;
  czf_regs_pkg::czf_prof_state_t prof_state;
  logic ready;

  assign ready = prof_state.ready;

  czf_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .ctrl(ctrl),
      .tx_idle(tx_idle),
      .rx_idle(rx_idle),
      .rx_state(rx_state),
      .rx_event(rx_event),
      .cw_event_valid(cw_event_valid),
      .cw_event(cw_event),
      .prof_req(prof_req),
      .prof_rsp(prof_rsp),
      .prof_state(prof_state)
  );

  czf_profile #(
      .CFG(CFG)
  ) u_profile (
      .clk(clk),
      .rst_n(rst_sync_n),
      .prof_req(prof_req),
      .prof_rsp(prof_rsp),
      .prof_state(prof_state),
      .aw_len(ctrl.aw_len),
      .tx_hdr(tx_hdr),
      .rx_hdr(rx_hdr),
      .tx_sched_valid(tx_sched_valid),
      .tx_sched_entry(tx_sched_entry),
      .rx_sched_valid(rx_sched_valid),
      .rx_sched_entry(rx_sched_entry),
      .tx_hold(tx_hold),
      .tx_held(tx_held),
      .rx_hold(rx_hold),
      .rx_held(rx_held),
      .dispatch_idle(dispatch_idle),
      .core_status(core_status)
  );

  // Close the transmit streams until the block is ready
  logic txp_tvalid;
  logic txp_tready;
  logic txc_tvalid;
  logic txc_tready;

  assign txp_tvalid = s_axis_txp_tvalid && ready;
  assign s_axis_txp_tready = txp_tready && ready;
  assign m_axis_txc_tvalid = txc_tvalid && ready;
  assign txc_tready = m_axis_txc_tready && ready;

  czf_tx #(
      .CFG(CFG),
      .txc_user_t(txc_user_t)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl(ctrl),
      .tx_hdr(tx_hdr),
      .tx_sched_valid(tx_sched_valid),
      .tx_sched_entry(tx_sched_entry),
      .tx_hold(tx_hold),
      .tx_held(tx_held),
      .tx_idle(tx_idle),
      .s_axis_txp_tvalid(txp_tvalid),
      .s_axis_txp_tready(txp_tready),
      .s_axis_txp_tdata(s_axis_txp_tdata),
      .m_axis_txc_tvalid(txc_tvalid),
      .m_axis_txc_tready(txc_tready),
      .m_axis_txc_tdata(m_axis_txc_tdata),
      .m_axis_txc_tuser(m_axis_txc_tuser)
  );

  // Frame and dispatch received codewords
  logic llr_tvalid;
  logic llr_tready;
  logic beat_valid;
  logic beat_ready;
  czf_rx_beat_t beat;

  assign llr_tvalid = s_axis_llr_tvalid && ready;
  assign s_axis_llr_tready = llr_tready && ready;

  czf_rx_framer #(
      .CFG(CFG)
  ) u_rx_framer (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl(ctrl),
      .rx_hdr(rx_hdr),
      .rx_hold(rx_hold),
      .rx_held(rx_held),
      .rx_idle(rx_idle),
      .rx_state(rx_state),
      .rx_event(rx_event),
      .s_axis_llr_tvalid(llr_tvalid),
      .s_axis_llr_tready(llr_tready),
      .s_axis_llr_tdata(s_axis_llr_tdata),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat)
  );

  logic [CFG.NUM_CORES-1:0] ibuf_wr_valid;
  czf_ibuf_wr_t ibuf_wr;
  logic [CFG.NUM_CORES-1:0] ibuf_commit;
  czf_cw_desc_t ibuf_desc;

  czf_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rx_hdr(rx_hdr),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat),
      .ibuf_wr_valid(ibuf_wr_valid),
      .ibuf_wr(ibuf_wr),
      .ibuf_commit(ibuf_commit),
      .ibuf_desc(ibuf_desc),
      .core_status(core_status),
      .dispatch_idle(dispatch_idle)
  );

  // Decode on every core
  logic [CFG.NUM_CORES-1:0] res_valid;
  czf_cw_result_t [CFG.NUM_CORES-1:0] res;
  logic [CFG.NUM_CORES-1:0] res_release;
  czf_obuf_rd_t [CFG.NUM_CORES-1:0] obuf_rd;
  czf_obuf_data_t [CFG.NUM_CORES-1:0] obuf_data;

  for (genvar core = 0; core < int'(CFG.NUM_CORES); core++) begin : gen_core
    // The iteration pulse is only for the core testbench
    /* verilator lint_off PINCONNECTEMPTY */
    czf_core #(
        .CFG(CFG)
    ) u_core (
        .clk(clk),
        .rst_n(rst_sync_n),
        .hdr(rx_hdr),
        .sched_valid(rx_sched_valid),
        .sched_entry(rx_sched_entry),
        .ibuf_wr_valid(ibuf_wr_valid[core]),
        .ibuf_wr(ibuf_wr),
        .ibuf_commit(ibuf_commit[core]),
        .ibuf_desc(ibuf_desc),
        .status(core_status[core]),
        .res_valid(res_valid[core]),
        .res(res[core]),
        .res_release(res_release[core]),
        .obuf_rd(obuf_rd[core]),
        .obuf_data(obuf_data[core]),
        .iteration_start()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Release payload in order
  logic pay_tvalid;
  logic pay_tready;

  assign m_axis_pay_tvalid = pay_tvalid && ready;
  assign pay_tready = m_axis_pay_tready && ready;

  czf_output #(
      .CFG(CFG),
      .pay_user_t(pay_user_t)
  ) u_output (
      .clk(clk),
      .rst_n(rst_sync_n),
      .res_valid(res_valid),
      .res(res),
      .res_release(res_release),
      .obuf_rd(obuf_rd),
      .obuf_data(obuf_data),
      .m_axis_pay_tvalid(pay_tvalid),
      .m_axis_pay_tready(pay_tready),
      .m_axis_pay_tdata(m_axis_pay_tdata),
      .m_axis_pay_tlast(m_axis_pay_tlast),
      .m_axis_pay_tuser(m_axis_pay_tuser),
      .cw_event_valid(cw_event_valid),
      .cw_event(cw_event)
  );

`ifndef SYNTHESIS
  // Check streams are closed before ready
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      !ready |-> !s_axis_llr_tready && !s_axis_txp_tready && !m_axis_txc_tvalid &&
      !m_axis_pay_tvalid && !pready);

  // Check ready never falls outside reset
  assert property (@(posedge clk) disable iff (!rst_sync_n) ready |=> ready);

  // Check output streams hold while stalled
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      m_axis_pay_tvalid && !m_axis_pay_tready |=> m_axis_pay_tvalid && $stable(
      m_axis_pay_tdata
  ) && $stable(
      m_axis_pay_tlast
  ) && $stable(
      m_axis_pay_tuser
  ))
  else $error("czf_top: payload beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      m_axis_txc_tvalid && !m_axis_txc_tready |=> m_axis_txc_tvalid && $stable(
      m_axis_txc_tdata
  ) && $stable(
      m_axis_txc_tuser
  ))
  else $error("czf_top: coded beat changed while stalled");
`endif

endmodule
