// Framer testbench wrapper

module czf_framer_harness
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG
) (
    input logic clk,
    input logic rst_n,

    input logic                rx_enable,
    input logic [  AW_MAX-1:0] aw_word,
    input logic [AW_LEN_W-1:0] aw_len,
    input logic [   TOL_W-1:0] tolerance,
    input logic [ COUNT_W-1:0] presync,
    input logic [ COUNT_W-1:0] loss,
    input logic [     Z_W-1:0] hdr_z,
    input logic [    MB_W-1:0] hdr_mb,
    input logic [    NB_W-1:0] hdr_nb,

    input logic rx_hold,
    output logic rx_held,
    output logic rx_idle,
    output logic [1:0] rx_state,
    output logic ev_lock_gained,
    output logic ev_lock_lost,
    output logic ev_superframe,
    output logic [AW_LEN_W-1:0] ev_aw_errors,

    input  logic                            s_axis_llr_tvalid,
    output logic                            s_axis_llr_tready,
    input  logic [CFG.LINE_W*CFG.LLR_W-1:0] s_axis_llr_tdata,

    input logic dispatch_mode,

    output logic                            beat_valid,
    input  logic                            beat_ready,
    output logic                            beat_taken,
    output logic                            input_loaded,
    output logic [CFG.LINE_W*CFG.LLR_W-1:0] beat_llr,
    output logic [        LINE_COUNT_W-1:0] beat_count,
    output logic                            beat_cw_start,
    output logic                            beat_cw_last,
    output logic [          CW_INDEX_W-1:0] beat_cw_index,
    output logic [            AW_LEN_W-1:0] beat_align_len,

    output logic [                CFG.NUM_CORES-1:0] ibuf_wr_valid,
    output logic [                    CFG.LANES-1:0] ibuf_wr_enable,
    output logic [             CFG.LANES*WORD_W-1:0] ibuf_wr_address,
    output logic [CFG.LANES*CFG.Z_MAX*CFG.LLR_W-1:0] ibuf_wr_llr,
    output logic [                CFG.NUM_CORES-1:0] ibuf_commit,
    output logic [                    CFG.TAG_W-1:0] desc_tag,
    output logic [                   CW_INDEX_W-1:0] desc_cw_index,
    output logic [                     AW_LEN_W-1:0] desc_align_len,
    output logic [                          Z_W-1:0] desc_z,
    output logic [                         NB_W-1:0] desc_nb,
    output logic [                         NB_W-1:0] desc_kb,
    input  logic [                CFG.NUM_CORES-1:0] core_ibuf_free,
    input  logic [                CFG.NUM_CORES-1:0] core_idle,
    input  logic [      CFG.NUM_CORES*CFG.TAG_W-1:0] core_decode_tag,
    output logic                                     dispatch_idle
);

  czf_ctrl_t ctrl;
  czf_code_hdr_t rx_hdr;
  czf_rx_event_t rx_event;
  czf_rx_state_e state;
  czf_rx_beat_t beat;
  logic framer_ready;
  logic dispatch_ready;
  czf_ibuf_wr_t ibuf_wr;
  czf_cw_desc_t ibuf_desc;
  czf_core_status_t [CFG.NUM_CORES-1:0] core_status;

  always_comb begin
    ctrl = '0;
    ctrl.rx_enable = rx_enable;
    ctrl.aw_word = aw_word;
    ctrl.aw_len = aw_len;
    ctrl.tolerance = tolerance;
    ctrl.presync = presync;
    ctrl.loss = loss;
    rx_hdr = '0;
    rx_hdr.z = hdr_z;
    rx_hdr.mb = hdr_mb;
    rx_hdr.nb = hdr_nb;
    rx_hdr.kb = hdr_nb - NB_W'(hdr_mb);
  end

  czf_rx_framer #(
      .CFG(CFG)
  ) u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .rx_hdr(rx_hdr),
      .rx_hold(rx_hold),
      .rx_held(rx_held),
      .rx_idle(rx_idle),
      .rx_state(state),
      .rx_event(rx_event),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata(s_axis_llr_tdata),
      .beat_valid(beat_valid),
      .beat_ready(framer_ready),
      .beat(beat)
  );

  assign framer_ready = dispatch_mode ? dispatch_ready : beat_ready;
  assign beat_taken   = beat_valid && framer_ready;
  assign input_loaded = u_framer.load_input;

  always_comb begin
    for (int c = 0; c < CFG.NUM_CORES; c++) begin
      core_status[c].ibuf_free = core_ibuf_free[c];
      core_status[c].idle = core_idle[c];
      core_status[c].decode_tag = core_decode_tag[c*CFG.TAG_W+:CFG.TAG_W];
    end
  end

  czf_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .rx_hdr(rx_hdr),
      .beat_valid(beat_valid && dispatch_mode),
      .beat_ready(dispatch_ready),
      .beat(beat),
      .ibuf_wr_valid(ibuf_wr_valid),
      .ibuf_wr(ibuf_wr),
      .ibuf_commit(ibuf_commit),
      .ibuf_desc(ibuf_desc),
      .core_status(core_status),
      .dispatch_idle(dispatch_idle)
  );

  assign ibuf_wr_enable = ibuf_wr.enable;
  assign ibuf_wr_address = ibuf_wr.address;
  assign ibuf_wr_llr = ibuf_wr.llr;
  assign desc_tag = ibuf_desc.tag;
  assign desc_cw_index = ibuf_desc.cw_index;
  assign desc_align_len = ibuf_desc.align_len;
  assign desc_z = ibuf_desc.z;
  assign desc_nb = ibuf_desc.nb;
  assign desc_kb = ibuf_desc.kb;

  assign rx_state = state;
  assign ev_lock_gained = rx_event.lock_gained;
  assign ev_lock_lost = rx_event.lock_lost;
  assign ev_superframe = rx_event.superframe;
  assign ev_aw_errors = rx_event.aw_errors;
  assign beat_llr = beat.llr;
  assign beat_count = beat.count;
  assign beat_cw_start = beat.cw_start;
  assign beat_cw_last = beat.cw_last;
  assign beat_cw_index = beat.cw_index;
  assign beat_align_len = beat.align_len;

endmodule
