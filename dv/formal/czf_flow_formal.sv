// Codeword flow proof harness

module czf_flow_formal
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter bit CHECK_TOKENS = 1'b1,
    parameter bit CHECK_LATENCY = 1'b0,
    parameter int unsigned DECODE_CYCLES = 8,
    parameter int unsigned LATENCY_BOUND = 13
) (
    input logic                     clk,
    input logic                     reset_request,
    input logic [          Z_W-1:0] profile_z,
    input logic [         MB_W-1:0] profile_mb,
    input logic [         NB_W-1:0] profile_nb,
    input logic                     commit_request,
    input logic [CFG.NUM_CORES-1:0] commit_core,
    input logic [CFG.NUM_CORES-1:0] core_done,
    input logic                     m_axis_pay_tready,
    input logic [              7:0] token
);

  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned TAG_W = CFG.TAG_W;
  localparam int unsigned COUNT_W = 8;

  logic rst_n;
  logic started = 1'b0;

  // Commit stream and output ports
  czf_code_hdr_t rx_hdr;
  logic [CORES-1:0] ibuf_commit;
  czf_cw_desc_t ibuf_desc;
  logic [CORES-1:0] res_valid;
  czf_cw_result_t [CORES-1:0] res;
  logic [CORES-1:0] res_release;
  czf_obuf_rd_t [CORES-1:0] obuf_rd;
  czf_obuf_data_t [CORES-1:0] obuf_data;
  logic m_axis_pay_tvalid;
  logic [LINE_W-1:0] m_axis_pay_tdata;
  logic m_axis_pay_tlast;
  czf_pay_user_t m_axis_pay_tuser;
  logic cw_event_valid;
  czf_cw_event_t cw_event;

  // Abstract cores
  logic [CORES-1:0] holding;
  logic [CORES-1:0] decoded;
  logic [CORES-1:0] marked;
  czf_cw_desc_t [CORES-1:0] held_desc;

  // Token tracking
  logic [COUNT_W-1:0] commits;
  logic [COUNT_W-1:0] releases;
  logic [COUNT_W-1:0] packets;
  logic [7:0] token_before;
  logic commit;
  logic packet_done;
  czf_code_hdr_t hdr_before;

  // Hold reset in the first cycle, then let it come at any time
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && reset_request;

  // Keep one valid profile and one token after reset
  always_comb begin
    rx_hdr = '0;
    rx_hdr.z = profile_z;
    rx_hdr.mb = profile_mb;
    rx_hdr.nb = profile_nb;
    rx_hdr.kb = profile_nb - NB_W'(profile_mb);
  end

  always_ff @(posedge clk) begin
    hdr_before   <= rx_hdr;
    token_before <= token;
  end

  assume property (@(posedge clk) profile_z >= Z_W'(16) && 32'(profile_z) <= CFG.Z_MAX
      && profile_mb >= MB_W'(4) && 32'(profile_mb) <= CFG.MB_MAX
      && 32'(profile_nb) >= 2 * 32'(profile_mb) && 32'(profile_nb) <= CFG.NB_MAX);
  assume property (@(posedge clk) !started || (rx_hdr == hdr_before && token == token_before));

  // Commit as the dispatcher proofs guarantee: one core at a time, only a core whose buffer is
  // free, tags in order from zero and the active profile in the descriptor
  always_comb begin
    ibuf_commit = '0;
    if (commit_request) begin
      for (int core = CORES - 1; core >= 0; core--) begin
        if (commit_core[core] && !holding[core]) ibuf_commit = CORES'(1) << core;
      end
    end
    ibuf_desc = '0;
    ibuf_desc.tag = TAG_W'(commits);
    ibuf_desc.cw_index = CW_INDEX_W'(commits);
    ibuf_desc.z = profile_z;
    ibuf_desc.nb = profile_nb;
    ibuf_desc.kb = rx_hdr.kb;
  end

  assign commit = (ibuf_commit != '0);

  // Hold one codeword per core from its commit to its release, decoded after any delay. The core
  // that takes the token marks its result.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding <= '0;
      decoded <= '0;
      marked <= '0;
      held_desc <= '0;
    end else begin
      for (int core = 0; core < CORES; core++) begin
        if (ibuf_commit[core]) begin
          holding[core] <= 1'b1;
          decoded[core] <= 1'b0;
          marked[core] <= (commits == token);
          held_desc[core] <= ibuf_desc;
        end else if (res_release[core]) begin
          holding[core] <= 1'b0;
          decoded[core] <= 1'b0;
          marked[core]  <= 1'b0;
        end else if (holding[core] && core_done[core]) begin
          decoded[core] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      res_valid[core] = holding[core] && decoded[core];
      res[core] = '0;
      res[core].desc = held_desc[core];
      res[core].iterations = ITER_W'(marked[core]);
      res[core].checked = 1'b1;
    end
  end

  assign obuf_data = '0;

  // Decode within a fixed time, keep the stream ready and use the smallest profile in the latency
  // job
  logic [CORES-1:0][COUNT_W-1:0] decode_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_age <= '0;
    end else begin
      for (int core = 0; core < CORES; core++) begin
        if (ibuf_commit[core]) decode_age[core] <= '0;
        else if (holding[core] && decode_age[core] != '1)
          decode_age[core] <= decode_age[core] + 1'b1;
      end
    end
  end

  if (CHECK_LATENCY) begin : g_decode_time
    assume property (@(posedge clk) m_axis_pay_tready);
    assume property (@(posedge clk) profile_z == Z_W'(16) && profile_mb == MB_W'(4)
        && profile_nb == NB_W'(8));
    for (genvar core = 0; core < CORES; core++) begin : g_core
      assume property (@(posedge clk) !holding[core] || decoded[core]
          || 32'(decode_age[core]) < DECODE_CYCLES);
    end
  end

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

  // Count codewords at every stage
  assign packet_done = m_axis_pay_tvalid && m_axis_pay_tready && m_axis_pay_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits  <= '0;
      releases <= '0;
      packets  <= '0;
    end else begin
      if (commit && commits != '1) commits <= commits + 1'b1;
      if (res_release != '0) releases <= releases + 1'b1;
      if (packet_done) packets <= packets + 1'b1;
    end
  end

  if (CHECK_TOKENS) begin : g_tokens
    // Release and end packets only for codewords that were committed
    assert property (@(posedge clk) !rst_n || releases <= commits);
    assert property (@(posedge clk) !rst_n || packets <= releases);

    // Release the token once, from the core that holds it, and carry it to the packet of the
    // same number and to no other
    for (genvar core = 0; core < CORES; core++) begin : g_core
      assert property (@(posedge clk) !rst_n || !res_release[core]
          || (marked[core] == (releases == token)));
    end
    assert property (@(posedge clk) !rst_n || !m_axis_pay_tvalid
        || ((m_axis_pay_tuser.iterations != '0) == (packets == token)));
  end

  // Time the token from its commit to the end of its packet
  logic token_open;
  logic [COUNT_W-1:0] latency;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_open <= 1'b0;
      latency <= '0;
    end else if (commit && commits == token) begin
      token_open <= 1'b1;
      latency <= '0;
    end else if (packet_done && packets == token) begin
      token_open <= 1'b0;
    end else if (token_open && latency != '1) begin
      latency <= latency + 1'b1;
    end
  end

  if (CHECK_LATENCY) begin : g_latency
    assert property (@(posedge clk) !rst_n || !token_open || 32'(latency) <= LATENCY_BOUND);
  end

  // Reach the end of the token's packet with a token past the first codewords
  cover property (@(posedge clk) rst_n && packet_done && packets == token && token == 8'd2);

  logic unused_outputs;
  assign unused_outputs = ^{m_axis_pay_tdata, cw_event_valid, cw_event, obuf_rd};

endmodule
