// Transmit unit

module czf_tx
  import czf_pkg::*;
  import czf_tx_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type ctrl_t = czf_ctrl_t,
    parameter type hdr_t = czf_code_hdr_t,
    parameter type sched_t = czf_sched_entry_t,
    parameter type txc_user_t = czf_txc_user_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  ctrl_t                      ctrl,
    input  hdr_t                       tx_hdr,
    input  logic                       tx_sched_valid,
    input  sched_t                     tx_sched_entry,
    input  logic                       tx_hold,
    output logic                       tx_held,
    output logic                       tx_idle,
    input  logic                       s_axis_txp_tvalid,
    output logic                       s_axis_txp_tready,
    input  logic      [CFG.LINE_W-1:0] s_axis_txp_tdata,
    output logic                       m_axis_txc_tvalid,
    input  logic                       m_axis_txc_tready,
    output logic      [CFG.LINE_W-1:0] m_axis_txc_tdata,
    output txc_user_t                  m_axis_txc_tuser
);

  logic seq_idle;
  logic seq_held;
  logic framer_busy;
  logic encoder_busy;
  logic short_busy;
  logic gearbox_busy;
  logic framer_stopped;

  logic slot_valid;
  logic slot_ready;
  czf_tx_slot_t slot;
  logic enc_slot_ready;
  logic gbx_slot_ready;
  logic full_slot_ready;
  logic short_slot_ready;

  logic [1:0] bank_valid;
  logic [1:0][CFG.MB_MAX-1:0][CFG.Z_MAX-1:0] bank;
  logic [1:0] bank_release;
  logic [1:0] bank_fill;

  logic short_valid;
  logic short_ready;
  logic [SHORT_ENDS-1:0][SHORT_PAR_W-1:0] short_par;

  czf_tx_framer #(
      .CFG(CFG),
      .ctrl_t(ctrl_t),
      .hdr_t(hdr_t),
      .slot_t(czf_tx_slot_t)
  ) u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .hdr(tx_hdr),
      .hold(tx_hold),
      .seq_idle(seq_idle),
      .seq_held(seq_held),
      .busy(framer_busy),
      .s_axis_txp_tvalid(s_axis_txp_tvalid),
      .s_axis_txp_tready(s_axis_txp_tready),
      .s_axis_txp_tdata(s_axis_txp_tdata),
      .slot_valid(slot_valid),
      .slot_ready(slot_ready),
      .slot(slot)
  );

  assign framer_stopped = seq_idle || seq_held;

  // Every slot goes to its encoder and to the line queue in the same cycle
  assign slot_ready = enc_slot_ready && gbx_slot_ready;
  assign enc_slot_ready = slot.short_cw ? short_slot_ready : full_slot_ready;

  czf_encoder #(
      .CFG(CFG),
      .hdr_t(hdr_t),
      .sched_t(sched_t),
      .slot_t(czf_tx_slot_t)
  ) u_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .hdr(tx_hdr),
      .sched_valid(tx_sched_valid),
      .sched_entry(tx_sched_entry),
      .slot_valid(slot_valid && gbx_slot_ready && !slot.short_cw),
      .slot_ready(full_slot_ready),
      .slot(slot),
      .bank_valid(bank_valid),
      .bank(bank),
      .bank_release(bank_release),
      .bank_fill(bank_fill),
      .busy(encoder_busy)
  );

  czf_tx_short_encoder #(
      .CFG(CFG),
      .hdr_t(hdr_t),
      .sched_t(sched_t),
      .slot_t(czf_tx_slot_t)
  ) u_short_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .hdr(tx_hdr),
      .sched_valid(tx_sched_valid),
      .sched_entry(tx_sched_entry),
      .slot_valid(slot_valid && gbx_slot_ready && slot.short_cw),
      .slot_ready(short_slot_ready),
      .slot(slot),
      .par_valid(short_valid),
      .par_ready(short_ready),
      .par(short_par),
      .busy(short_busy)
  );

  czf_tx_gearbox #(
      .CFG(CFG),
      .hdr_t(hdr_t),
      .slot_t(czf_tx_slot_t),
      .txc_user_t(txc_user_t)
  ) u_gearbox (
      .clk(clk),
      .rst_n(rst_n),
      .hdr(tx_hdr),
      .slot_valid(slot_valid && enc_slot_ready),
      .slot_ready(gbx_slot_ready),
      .slot(slot),
      .bank_valid(bank_valid),
      .bank(bank),
      .bank_release(bank_release),
      .bank_fill(bank_fill),
      .short_valid(short_valid),
      .short_ready(short_ready),
      .short_par(short_par),
      .flush(framer_stopped),
      .busy(gearbox_busy),
      .m_axis_txc_tvalid(m_axis_txc_tvalid),
      .m_axis_txc_tready(m_axis_txc_tready),
      .m_axis_txc_tdata(m_axis_txc_tdata),
      .m_axis_txc_tuser(m_axis_txc_tuser)
  );

  // Side status
  logic drained;

  assign drained = !framer_busy && !encoder_busy && !short_busy && !gearbox_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_held <= 1'b0;
      tx_idle <= 1'b1;
    end else begin
      tx_held <= tx_hold && (seq_idle || seq_held) && drained;
      tx_idle <= seq_idle && drained;
    end
  end

`ifndef SYNTHESIS
  // Switch protocol
  assert property (@(posedge clk) disable iff (!rst_n) tx_sched_valid |-> tx_held)
  else $error("czf_tx: schedule broadcast while the side runs");
  assert property (@(posedge clk) disable iff (!rst_n) tx_held |-> !slot_valid)
  else $error("czf_tx: slot in flight while held");
`endif

endmodule
