// Output ordering proof harness

module czf_output_formal
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter bit CHECK_RELEASE = 1'b1,
    parameter bit CHECK_PACKETS = 1'b1,
    parameter bit CHECK_PROGRESS = 1'b1,
    parameter int unsigned RELEASE_BOUND = 32,
    parameter int unsigned PACKET_BOUND = 32,
    parameter int unsigned OUTSTANDING_MAX = 8
) (
    input logic                                   clk,
    input logic                                   reset_request,
    input logic           [CFG.NUM_CORES-1:0]     res_valid,
    input czf_cw_result_t [CFG.NUM_CORES-1:0]     res,
    input logic                                   m_axis_pay_tready
);

  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned TAG_W = CFG.TAG_W;
  localparam int unsigned COUNT_W = 8;

  logic rst_n;
  logic started = 1'b0;

  logic [CORES-1:0] res_release;
  czf_obuf_rd_t [CORES-1:0] obuf_rd;
  czf_obuf_data_t [CORES-1:0] obuf_data;
  logic m_axis_pay_tvalid;
  logic [CFG.LINE_W-1:0] m_axis_pay_tdata;
  logic m_axis_pay_tlast;
  czf_pay_user_t m_axis_pay_tuser;
  logic cw_event_valid;
  czf_cw_event_t cw_event;

  logic [TAG_W-1:0] expect_tag;
  logic [CW_INDEX_W-1:0] packet_index;
  logic [COUNT_W-1:0] outstanding;
  logic [COUNT_W-1:0] wait_cycles;
  logic [COUNT_W-1:0] gap_cycles;
  logic released;
  logic packet_done;
  logic waiting;

  // Hold reset in the first cycle, then let it come at any time
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && reset_request;

  // Cut the payload
  assign obuf_data = '0;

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

  // Core side: a result stays put until its release
  logic [CORES-1:0] held;
  czf_cw_result_t [CORES-1:0] held_res;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else held <= res_valid & ~res_release;
  end

  always_ff @(posedge clk) held_res <= res;

  for (genvar core = 0; core < CORES; core++) begin : g_core
    logic [Z_W-1:0] z;
    logic [NB_W-1:0] kb;
    logic [AW_LEN_W-1:0] align_len;
    logic legal;

    assign z = res[core].desc.z;
    assign kb = res[core].desc.kb;
    assign align_len = res[core].desc.align_len;
    assign legal = (z >= Z_W'(16)) && (32'(z) <= CFG.Z_MAX)
        && (kb >= NB_W'(4)) && (32'(kb) <= CFG.NB_MAX - 4)
        && ((align_len == '0) || ((align_len >= AW_LEN_W'(AW_MIN))
        && (32'(align_len) <= AW_MAX) && (32'(align_len) < 32'(kb) * 32'(z))))
        && (res[core].desc.cw_index == res[core].desc.tag[CW_INDEX_W-1:0]);

    assume property (@(posedge clk) rst_n || !res_valid[core]);
    assume property (@(posedge clk) !held[core] || (res_valid[core] && res[core] == held_res[core]));
    assume property (@(posedge clk) !res_valid[core] || legal);

    // Release goes to a waiting result with the next tag
    if (CHECK_RELEASE) begin : g_release
      assert property (@(posedge clk) !res_release[core]
          || (res_valid[core] && res[core].desc.tag == expect_tag));
      assert property (@(posedge clk) obuf_rd[core] == '0
          || (res_valid[core] && res[core].desc.tag == expect_tag));
    end
  end

  // Tags shown at the same time are distinct
  for (genvar first = 0; first < CORES; first++) begin : g_first
    for (genvar second = first + 1; second < CORES; second++) begin : g_second
      assume property (@(posedge clk) !(res_valid[first] && res_valid[second])
          || res[first].desc.tag != res[second].desc.tag);
    end
  end

  // Count releases, packets and waiting time
  assign released = (res_release != '0);
  assign packet_done = m_axis_pay_tvalid && m_axis_pay_tready && m_axis_pay_tlast;

  always_comb begin
    waiting = 1'b0;
    for (int core = 0; core < CORES; core++) begin
      if (res_valid[core] && res[core].desc.tag == expect_tag) waiting = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_tag <= '0;
      packet_index <= '0;
      outstanding <= '0;
      wait_cycles <= '0;
      gap_cycles <= '0;
    end else begin
      if (released) expect_tag <= expect_tag + 1'b1;
      if (packet_done) packet_index <= packet_index + 1'b1;
      outstanding <= outstanding + COUNT_W'(released) - COUNT_W'(packet_done);
      if (waiting && !released && m_axis_pay_tready) wait_cycles <= wait_cycles + 1'b1;
      else wait_cycles <= '0;
      if (outstanding != '0 && !packet_done && m_axis_pay_tready) gap_cycles <= gap_cycles + 1'b1;
      else gap_cycles <= '0;
    end
  end

  // One release at a time
  if (CHECK_RELEASE) begin : g_release
    assert property (@(posedge clk) (res_release & (res_release - 1'b1)) == '0);
  end

  // A packet ends only for a released codeword, and packets keep release order
  if (CHECK_PACKETS) begin : g_packets
    assert property (@(posedge clk) !packet_done || outstanding != '0);
    assert property (@(posedge clk) 32'(outstanding) <= OUTSTANDING_MAX);
    assert property (@(posedge clk) !m_axis_pay_tvalid
        || m_axis_pay_tuser.cw_index == packet_index);
  end

  // Progress while the stream is ready
  if (CHECK_PROGRESS) begin : g_progress
    assert property (@(posedge clk) 32'(wait_cycles) <= RELEASE_BOUND);
    assert property (@(posedge clk) 32'(gap_cycles) <= PACKET_BOUND);
  end

endmodule
