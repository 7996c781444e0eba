// Output ordering assertions for simulation

module czf_output_props
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned GROUP_W = (CFG.Z_MAX > CFG.LINE_W) ? CFG.Z_MAX : CFG.LINE_W,
    localparam int unsigned GROUP_FIT = GROUP_W / CFG.Z_MAX,
    localparam int unsigned GROUP_MIN = (GROUP_FIT > CFG.LANES) ? CFG.LANES : GROUP_FIT,
    localparam int unsigned READS_MAX = (CFG.NB_MAX - 4 + GROUP_MIN - 1) / GROUP_MIN,
    localparam bit PROVED = (CFG == CZF_CFG_LAYOUT),
    parameter int unsigned RELEASE_BOUND = READS_MAX + 2 + (PROVED ? 0 : 8),
    parameter int unsigned PACKET_BOUND = 7 + (PROVED ? 0 : 8),
    parameter int unsigned STEP_BOUND = 2 + (PROVED ? 0 : 8),
    parameter int unsigned WAIT_BOUND = READS_MAX * (STEP_BOUND + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic           [CFG.NUM_CORES-1:0] res_valid,
    input czf_cw_result_t [CFG.NUM_CORES-1:0] res,
    input logic           [CFG.NUM_CORES-1:0] res_release,
    input czf_obuf_rd_t   [CFG.NUM_CORES-1:0] obuf_rd,
    input logic                               m_axis_pay_tvalid,
    input logic                               m_axis_pay_tready,
    input logic                               m_axis_pay_tlast,
    input czf_pay_user_t                      m_axis_pay_tuser,
    input logic                               issue
);

  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned TAG_W = CFG.TAG_W;
  localparam int unsigned QUEUE = 16;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);
  localparam int unsigned TALLY_W = 8;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  logic [TAG_W-1:0] expect_tag;
  logic released;
  logic packet_done;
  logic waiting;
  czf_cw_result_t released_res;
  logic [TALLY_W-1:0] outstanding;
  logic [TALLY_W-1:0] wait_cycles;
  logic [WAIT_W-1:0] wait_ready;
  logic [TALLY_W-1:0] step_ready;
  logic [TALLY_W-1:0] gap_cycles;
  czf_cw_result_t queue[QUEUE];
  logic [QUEUE_W-1:0] head;
  logic [QUEUE_W-1:0] tail;

  assign released = (res_release != '0);
  assign packet_done = m_axis_pay_tvalid && m_axis_pay_tready && m_axis_pay_tlast;

  always_comb begin
    waiting = 1'b0;
    released_res = '0;
    for (int core = 0; core < CORES; core++) begin
      if (res_valid[core] && res[core].desc.tag == expect_tag && res[core].checked) waiting = 1'b1;
      if (res_release[core]) released_res = res[core];
    end
  end

  // Queue the released results until their packets end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_tag <= '0;
      outstanding <= '0;
      wait_cycles <= '0;
      wait_ready <= '0;
      step_ready <= '0;
      gap_cycles <= '0;
      head <= '0;
      tail <= '0;
    end else begin
      if (released) begin
        expect_tag <= expect_tag + 1'b1;
        tail <= tail + 1'b1;
      end
      if (packet_done) head <= head + 1'b1;
      outstanding <= outstanding + TALLY_W'(released) - TALLY_W'(packet_done);
      if (waiting && !released && m_axis_pay_tready) wait_cycles <= wait_cycles + 1'b1;
      else wait_cycles <= '0;
      if (outstanding != '0 && !packet_done && m_axis_pay_tready) gap_cycles <= gap_cycles + 1'b1;
      else gap_cycles <= '0;

      // Count ready cycles of a wait under backpressure, in all and since the last read issue
      if (!waiting || released) wait_ready <= '0;
      else if (m_axis_pay_tready) wait_ready <= wait_ready + 1'b1;
      if (!waiting || released || issue) step_ready <= '0;
      else if (m_axis_pay_tready) step_ready <= step_ready + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (released) queue[tail] <= released_res;
  end

  // Fields the checks do not use
  logic unused_fields;
  assign unused_fields = ^{m_axis_pay_tuser, res};

  // Release one waiting result at a time, the one with the next tag
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(res_release))
  else $error("czf_output_props: two results released at once");

  for (genvar core = 0; core < CORES; core++) begin : g_core
    assert property (@(posedge clk) disable iff (!rst_n)
        res_release[core] |-> res_valid[core] && res[core].desc.tag == expect_tag)
    else $error("czf_output_props: release out of tag order");

    assert property (@(posedge clk) disable iff (!rst_n)
        obuf_rd[core] != '0 |->
        res_valid[core] && res[core].desc.tag == expect_tag + TAG_W'(released))
    else $error("czf_output_props: read from a result that is not the oldest unreleased one");
  end

  // End packets only for released codewords, in release order. The uncorrectable flag
  // is decided after the release, so it is checked against the model, not here.
  assert property (@(posedge clk) disable iff (!rst_n) packet_done |-> outstanding != '0)
  else $error("czf_output_props: packet end without a released codeword");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_pay_tvalid && outstanding != '0 |->
      m_axis_pay_tuser.cw_index == queue[head].desc.cw_index
      && m_axis_pay_tuser.iterations == queue[head].iterations
      && (m_axis_pay_tlast || !m_axis_pay_tuser.uncorrectable))
  else $error("czf_output_props: packet status does not match its released result");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) < QUEUE)
  else $error("czf_output_props: more released codewords pending than the queue holds");

  // Release and end packets within the proved bounds while the stream is ready
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_cycles) <= RELEASE_BOUND)
  else $error("czf_output_props: next result waited too long for its release");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(gap_cycles) <= PACKET_BOUND)
  else $error("czf_output_props: released codeword waited too long for its packet end");

  // Issue the next read of a waiting result within the proved number of ready cycles under
  // backpressure, and release it within that number for each read group
  assert property (@(posedge clk) disable iff (!rst_n) 32'(step_ready) <= STEP_BOUND)
  else $error("czf_output_props: waiting result went too many ready cycles without a read");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_ready) <= WAIT_BOUND)
  else $error("czf_output_props: waiting result went too many ready cycles without its release");

endmodule

bind czf_output czf_output_props #(
    .CFG(CFG)
) u_output_props (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res_valid),
    .res(res),
    .res_release(res_release),
    .obuf_rd(obuf_rd),
    .m_axis_pay_tvalid(m_axis_pay_tvalid),
    .m_axis_pay_tready(m_axis_pay_tready),
    .m_axis_pay_tlast(m_axis_pay_tlast),
    .m_axis_pay_tuser(m_axis_pay_tuser),
    .issue(issue)
);
