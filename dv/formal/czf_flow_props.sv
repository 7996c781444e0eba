// Codeword flow assertions for simulation

module czf_flow_props
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG
) (
    input logic                             clk,
    input logic                             rst_n,
    input czf_code_hdr_t                    rx_hdr,
    input logic                             beat_valid,
    input logic                             beat_ready,
    input czf_rx_beat_t                     beat,
    input logic         [CFG.NUM_CORES-1:0] ibuf_commit,
    input logic         [CFG.NUM_CORES-1:0] res_release,
    input logic                             pay_tvalid,
    input logic                             pay_tready,
    input logic                             pay_tlast
);

  localparam int unsigned LINE_W = CFG.LINE_W;

  // The shortest codeword (Z 16, nb 8) holds 128 LLRs, so the two-beat window and the step in
  // flight hold at most five codewords that have arrived whole but are not yet committed
  localparam int unsigned CW_MIN = 128;
  localparam int unsigned WINDOW_CODEWORDS = 2 * LINE_W / CW_MIN + 1;

  int unsigned cw_size;
  int unsigned cw_left;
  int unsigned cw_left_now;
  int unsigned delivered;
  int unsigned completed;
  int unsigned cw_in;
  int unsigned commits;
  int unsigned releases;
  int unsigned packets;

  assign cw_size = 32'(rx_hdr.nb) * 32'(rx_hdr.z);

  // Count the codewords that have arrived whole
  always_comb begin
    cw_left_now = beat.cw_start ? cw_size : cw_left;
    delivered = (beat.cw_start || beat.cw_last) ? 32'(beat.count) : LINE_W;
    completed = 0;
    if (cw_size != 0 && cw_left_now <= delivered) begin
      completed = 1 + (delivered - cw_left_now) / cw_size;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_left <= 0;
      cw_in <= 0;
      commits <= 0;
      releases <= 0;
      packets <= 0;
    end else begin
      if (beat_valid && beat_ready) begin
        cw_in <= cw_in + completed;
        cw_left <= completed == 0 ? cw_left_now - delivered
            : cw_size - (delivered - cw_left_now) % cw_size;
      end
      if (ibuf_commit != '0) commits <= commits + 1;
      if (res_release != '0) releases <= releases + 1;
      if (pay_tvalid && pay_tready && pay_tlast) packets <= packets + 1;
    end
  end

  // Commit, release and end packets in step, and hold no more codewords than the window
  assert property (@(posedge clk) disable iff (!rst_n) commits <= cw_in)
  else $error("czf_flow_props: codeword committed before its last LLR arrived");

  assert property (@(posedge clk) disable iff (!rst_n) cw_in - commits <= WINDOW_CODEWORDS)
  else $error("czf_flow_props: dispatcher holds more whole codewords than its window");

  assert property (@(posedge clk) disable iff (!rst_n) releases <= commits)
  else $error("czf_flow_props: more releases than commits");

  assert property (@(posedge clk) disable iff (!rst_n) packets <= releases)
  else $error("czf_flow_props: more packets than releases");

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_ready && beat.cw_last |-> cw_left_now == delivered
      || (cw_left_now < delivered && (delivered - cw_left_now) % cw_size == 0))
  else $error("czf_flow_props: run ended inside a codeword");

endmodule

bind czf_top czf_flow_props #(
    .CFG(CFG)
) u_flow_props (
    .clk(clk),
    .rst_n(rst_sync_n),
    .rx_hdr(rx_hdr),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .beat(beat),
    .ibuf_commit(ibuf_commit),
    .res_release(res_release),
    .pay_tvalid(pay_tvalid),
    .pay_tready(pay_tready),
    .pay_tlast(m_axis_pay_tlast)
);
