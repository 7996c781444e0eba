// Dispatcher to payload flow harness

module czf_chain_formal
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter int unsigned RUN_STEP = 1
) (
    input logic                                    clk,
    input logic                                    beat_valid,
    input logic                                    beat_cw_start,
    input logic                                    beat_cw_last,
    input logic [ LINE_COUNT_W-1:0]                beat_count,
    input logic [CFG.NUM_CORES-1:0]                read_request,
    input logic [CFG.NUM_CORES-1:0]                done_request,
    input logic [CFG.NUM_CORES-1:0]                core_idle,
    input logic [CFG.NUM_CORES-1:0][CFG.TAG_W-1:0] decode_tag,
    input logic                                    m_axis_pay_tready,
    input logic [              7:0]                token
);

  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned LLR_W = CFG.LLR_W;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned PHASE_W = 7;

  // Smallest valid profile, one codeword in half a beat
  localparam int unsigned PROFILE_Z = 16;
  localparam int unsigned PROFILE_MB = 4;
  localparam int unsigned PROFILE_NB = 8;
  localparam int unsigned CW_LLRS = PROFILE_Z * PROFILE_NB;
  localparam int unsigned SF_LLRS = CW_LLRS * CW_PER_SF;
  localparam int unsigned SF_W = 11;

  logic rst_n;
  logic started = 1'b0;

  czf_code_hdr_t rx_hdr;
  logic beat_ready;
  czf_rx_beat_t beat;
  logic [CORES-1:0] ibuf_wr_valid;
  czf_ibuf_wr_t ibuf_wr;
  logic [CORES-1:0] ibuf_commit;
  czf_cw_desc_t ibuf_desc;
  czf_core_status_t [CORES-1:0] core_status;
  logic dispatch_idle;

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

  // Reset in the first cycle only
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // Keep the token for the whole run
  logic [7:0] token_before;

  always_ff @(posedge clk) token_before <= token;
  assume property (@(posedge clk) !started || token == token_before);

  // Hold a stalled beat
  logic stalled;
  logic beat_take;
  logic [2:0] flags_before;
  logic [LINE_COUNT_W-1:0] count_before;

  assign beat_take = beat_valid && beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stalled <= 1'b0;
    else stalled <= beat_valid && !beat_ready;
  end

  always_ff @(posedge clk) begin
    flags_before <= {beat_valid, beat_cw_start, beat_cw_last};
    count_before <= beat_count;
  end

  assume property (@(posedge clk) !stalled
      || ({beat_valid, beat_cw_start, beat_cw_last} == flags_before && beat_count == count_before));

  // Deliver runs of whole superframes, as the framer does
  logic in_run;
  logic [SF_W-1:0] sf_left;

  assume property (@(posedge clk) !beat_valid || !(beat_cw_start && beat_cw_last));
  assume property (@(posedge clk) !beat_valid || !beat_cw_start || 32'(beat_count) % RUN_STEP == 0);
  assume property (@(posedge clk) !beat_valid || !beat_cw_start
      || (beat_count != '0 && 32'(beat_count) <= LINE_W && (!in_run || sf_left == '0)));
  assume property (@(posedge clk) !beat_valid || !beat_cw_last
      || (in_run && SF_W'(beat_count) == sf_left && 32'(sf_left) < LINE_W));
  assume property (@(posedge clk) !beat_valid || beat_cw_start || beat_cw_last
      || (in_run && 32'(beat_count) == LINE_W));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run  <= 1'b0;
      sf_left <= '0;
    end else if (beat_take) begin
      if (beat_cw_start) begin
        in_run  <= 1'b1;
        sf_left <= SF_W'(SF_LLRS - 32'(beat_count));
      end else if (beat_cw_last) begin
        in_run  <= 1'b0;
        sf_left <= '0;
      end else if (32'(sf_left) >= LINE_W) begin
        sf_left <= sf_left - SF_W'(LINE_W);
      end else if (sf_left == '0) begin
        sf_left <= SF_W'(SF_LLRS - LINE_W);
      end else begin
        sf_left <= sf_left + SF_W'(SF_LLRS - LINE_W);
      end
    end
  end

  // Number the input codewords. Beat position 0 lies at offset phase of codeword base_cw, and the
  // codewords before a run's first LLR belong to no one.
  logic [COUNT_W-1:0] run_cw;
  logic [COUNT_W-1:0] base_cw;
  logic [PHASE_W-1:0] phase;
  logic [COUNT_W-1:0] beat_base;
  logic [PHASE_W-1:0] beat_phase;
  logic [LINE_COUNT_W-1:0] first_valid;
  logic [LINE_W-1:0] beat_mark;
  logic [PHASE_W+1:0] last_offset;

  always_comb begin
    if (beat_cw_start) begin
      beat_phase  = PHASE_W'(beat_count);
      first_valid = LINE_COUNT_W'(LINE_W) - beat_count;
      if (32'(beat_count) == LINE_W) beat_base = run_cw;
      else if (32'(beat_count) >= CW_LLRS) beat_base = run_cw - 1'b1;
      else beat_base = run_cw - 2'd2;
    end else begin
      beat_phase  = phase;
      beat_base   = base_cw;
      first_valid = '0;
    end
    for (int position = 0; position < LINE_W; position++) begin
      logic [PHASE_W+1:0] offset;
      logic [COUNT_W-1:0] cw;
      offset = (PHASE_W + 2)'(beat_phase) + (PHASE_W + 2)'(position);
      cw = beat_base + COUNT_W'(offset[PHASE_W+:2]);
      beat_mark[position] = (32'(position) >= 32'(first_valid)) && (cw == token)
          && (!beat_cw_last || 32'(position) < 32'(beat_count));
    end
  end

  assign last_offset = (PHASE_W + 2)'(beat_phase) + (PHASE_W + 2)'(beat_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cw  <= '0;
      base_cw <= '0;
      phase   <= '0;
    end else if (beat_take) begin
      if (beat_cw_last) begin
        run_cw <= beat_base + COUNT_W'(last_offset[PHASE_W+:2]);
      end else begin
        base_cw <= beat_base + COUNT_W'(LINE_W / CW_LLRS);
        run_cw  <= beat_base + COUNT_W'(LINE_W / CW_LLRS);
        phase   <= beat_phase;
      end
    end
  end

  // Give the token's LLRs the value 1 and every other LLR the value 0
  always_comb begin
    rx_hdr = '0;
    rx_hdr.z = Z_W'(PROFILE_Z);
    rx_hdr.mb = MB_W'(PROFILE_MB);
    rx_hdr.nb = NB_W'(PROFILE_NB);
    rx_hdr.kb = NB_W'(PROFILE_NB - PROFILE_MB);
    beat = '0;
    beat.cw_start = beat_cw_start;
    beat.cw_last = beat_cw_last;
    beat.count = beat_count;
    for (int position = 0; position < LINE_W; position++) begin
      beat.llr[position] = LLR_W'(beat_mark[position]);
    end
  end

  czf_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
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

  // Abstract cores. A core holds a decoding codeword and one queued behind it. Its input buffer
  // frees once the decoding codeword has been read, and the result waits for its release.
  logic [CORES-1:0][1:0] held;
  logic [CORES-1:0] read_done;
  logic [CORES-1:0] decoded;
  logic [CORES-1:0][1:0] marked;
  czf_cw_desc_t [CORES-1:0][1:0] held_desc;
  logic [CORES-1:0] write_mark;
  logic [CORES-1:0] write_plain;
  logic [CORES-1:0] seen_mark;
  logic [CORES-1:0] seen_plain;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      write_mark[core]  = 1'b0;
      write_plain[core] = 1'b0;
      if (ibuf_wr_valid[core]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int t = 0; t < PROFILE_Z; t++) begin
            if (ibuf_wr.enable[lane]) begin
              if (ibuf_wr.llr[lane][t] == LLR_W'(1)) write_mark[core] = 1'b1;
              else write_plain[core] = 1'b1;
            end
          end
        end
      end
      core_status[core].ibuf_free = !held[core][0] || (!held[core][1] && read_done[core]);
      core_status[core].idle = core_idle[core];
      core_status[core].decode_tag = decode_tag[core];
      res_valid[core] = held[core][0] && decoded[core];
      res[core] = '0;
      res[core].desc = held_desc[core][0];
      res[core].iterations = ITER_W'(marked[core][0]);
      res[core].checked = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      read_done <= '0;
      decoded <= '0;
      marked <= '0;
      held_desc <= '0;
      seen_mark <= '0;
      seen_plain <= '0;
    end else begin
      for (int core = 0; core < CORES; core++) begin
        logic mark;
        mark = seen_mark[core] || write_mark[core];
        if (ibuf_commit[core]) begin
          seen_mark[core]  <= 1'b0;
          seen_plain[core] <= 1'b0;
        end else begin
          seen_mark[core]  <= mark;
          seen_plain[core] <= seen_plain[core] || write_plain[core];
        end

        // Release the decoding codeword and move the queued one up
        if (res_release[core]) begin
          held[core] <= {1'b0, held[core][1]};
          marked[core] <= {1'b0, marked[core][1]};
          held_desc[core][0] <= held_desc[core][1];
          read_done[core] <= 1'b0;
          decoded[core] <= 1'b0;
          if (ibuf_commit[core]) begin
            held[core][held[core][1]] <= 1'b1;
            marked[core][held[core][1]] <= mark;
            held_desc[core][held[core][1]] <= ibuf_desc;
          end
        end else begin
          if (ibuf_commit[core]) begin
            held[core][held[core][0]] <= 1'b1;
            marked[core][held[core][0]] <= mark;
            held_desc[core][held[core][0]] <= ibuf_desc;
          end
          if (held[core][0]) begin
            if (read_request[core]) read_done[core] <= 1'b1;
            if ((read_done[core] || read_request[core]) && done_request[core]) begin
              decoded[core] <= 1'b1;
            end
          end
        end
      end
    end
  end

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

  // Count codewords at every stage
  logic [COUNT_W-1:0] commits;
  logic [COUNT_W-1:0] releases;
  logic [COUNT_W-1:0] packets;
  logic commit;
  logic packet_done;

  assign commit = (ibuf_commit != '0);
  assign packet_done = m_axis_pay_tvalid && m_axis_pay_tready && m_axis_pay_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits  <= '0;
      releases <= '0;
      packets  <= '0;
    end else begin
      if (commit) commits <= commits + 1'b1;
      if (res_release != '0) releases <= releases + 1'b1;
      if (packet_done) packets <= packets + 1'b1;
    end
  end

  // Commit the LLRs of exactly one input codeword, the one of the same number
  for (genvar core = 0; core < CORES; core++) begin : g_core
    assert property (@(posedge clk) !rst_n || !ibuf_commit[core]
        || (!((seen_mark[core] || write_mark[core]) && (seen_plain[core] || write_plain[core]))
        && ((seen_mark[core] || write_mark[core]) == (commits == token))));
  end

  // Release and end packets only for committed codewords, the token as its own number
  assert property (@(posedge clk) !rst_n || releases <= commits);
  assert property (@(posedge clk) !rst_n || packets <= releases);
  for (genvar core = 0; core < CORES; core++) begin : g_release
    assert property (@(posedge clk) !rst_n || !res_release[core]
        || (marked[core][0] == (releases == token)));
  end
  assert property (@(posedge clk) !rst_n || !m_axis_pay_tvalid
      || ((m_axis_pay_tuser.iterations != '0) == (packets == token)));

  // Reach the end of the token's packet with a token past the first codewords
  cover property (@(posedge clk) rst_n && packet_done && packets == token && token == 8'd2);

  logic unused_outputs;
  assign unused_outputs = ^{m_axis_pay_tdata, cw_event_valid, cw_event, obuf_rd, dispatch_idle};

endmodule
