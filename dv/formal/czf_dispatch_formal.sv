// Dispatcher ownership proof harness

module czf_dispatch_formal
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter bit CHECK_OWNER = 1'b1,
    parameter bit CHECK_BLOCKS = 1'b1
) (
    input logic                                    clk,
    input logic                                    reset_request,
    input logic [          Z_W-1:0]                profile_z,
    input logic [         MB_W-1:0]                profile_mb,
    input logic [         NB_W-1:0]                profile_nb,
    input logic                                    beat_valid,
    input logic                                    beat_cw_start,
    input logic                                    beat_cw_last,
    input logic [ LINE_COUNT_W-1:0]                beat_count,
    input logic [CFG.NUM_CORES-1:0]                ibuf_free,
    input logic [CFG.NUM_CORES-1:0]                core_idle,
    input logic [CFG.NUM_CORES-1:0][CFG.TAG_W-1:0] decode_tag
);

  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned CORE_W = (CORES > 1) ? $clog2(CORES) : 1;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TAG_W = CFG.TAG_W;
  localparam int unsigned STEP_W = $clog2(LANES + 1);
  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned SF_W = 17;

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

  logic open;
  logic [CORE_W-1:0] owner;
  logic [NB_W-1:0] next_block;
  logic [TAG_W-1:0] commit_count;
  logic [CORES-1:0] free_before;
  logic [CORES-1:0] commit_before;
  logic [CORES-1:0] loaded;
  czf_code_hdr_t hdr_before;
  logic [CORE_W-1:0] write_core;
  logic write;
  logic [STEP_W-1:0] write_blocks;
  logic [LANES-1:0] expect_enable;
  logic in_order;
  logic stalled;
  logic in_run;
  logic [SF_W-1:0] sf_left;
  logic [SF_W-1:0] sf_size;
  logic beat_take;
  logic run_unaligned;
  czf_rx_beat_t beat_before;

  // Hold reset in the first cycle, then let it come at any time
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && reset_request;

  // Build a profile header and cut the LLRs
  always_comb begin
    rx_hdr = '0;
    rx_hdr.z = profile_z;
    rx_hdr.mb = profile_mb;
    rx_hdr.nb = profile_nb;
    rx_hdr.kb = profile_nb - NB_W'(profile_mb);
    beat = '0;
    beat.cw_start = beat_cw_start;
    beat.cw_last = beat_cw_last;
    beat.count = beat_count;
    for (int core = 0; core < CORES; core++) begin
      core_status[core].ibuf_free = ibuf_free[core];
      core_status[core].idle = core_idle[core];
      core_status[core].decode_tag = decode_tag[core];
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

  // Take valid profiles only, changed while the dispatcher is idle and no beat is offered
  always_ff @(posedge clk) hdr_before <= rx_hdr;

  assume property (@(posedge clk) profile_z >= Z_W'(16) && 32'(profile_z) <= CFG.Z_MAX
      && profile_mb >= MB_W'(4) && 32'(profile_mb) <= CFG.MB_MAX
      && 32'(profile_nb) >= 2 * 32'(profile_mb) && 32'(profile_nb) <= CFG.NB_MAX);
  assume property (@(posedge clk) !started || rx_hdr == hdr_before
      || (dispatch_idle && !beat_valid && (!in_run || sf_left == '0)));

  // Hold a stalled beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled <= 1'b0;
      beat_before <= '0;
    end else begin
      stalled <= beat_valid && !beat_ready;
      beat_before <= beat;
    end
  end

  assume property (@(posedge clk) !stalled || (beat_valid && beat == beat_before));

  // Deliver runs of whole superframes of 8*nb*z LLRs, as the framer does. A run starts with a
  // cw_start beat, and ends with a cw_last beat or, at the end of a beat, with the next run's start.
  assign sf_size = SF_W'(32'(rx_hdr.nb) * 32'(rx_hdr.z) * CW_PER_SF);
  assign beat_take = beat_valid && beat_ready;

  assume property (@(posedge clk) !beat_valid || !(beat_cw_start && beat_cw_last));
  assume property (@(posedge clk) !beat_valid || !beat_cw_start
      || (beat_count != '0 && 32'(beat_count) <= LINE_W && (!in_run || sf_left == '0)));
  assume property (@(posedge clk) !beat_valid || !beat_cw_last
      || (in_run && SF_W'(beat_count) == sf_left && 32'(sf_left) < LINE_W));
  assume property (@(posedge clk) !beat_valid || beat_cw_start || beat_cw_last
      || (in_run && 32'(beat_count) == LINE_W));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_unaligned <= 1'b0;
    else if (beat_take && beat_cw_start) run_unaligned <= (32'(beat_count) != LINE_W);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run  <= 1'b0;
      sf_left <= '0;
    end else if (rx_hdr != hdr_before) begin
      in_run  <= 1'b0;
      sf_left <= '0;
    end else if (beat_take) begin
      if (beat_cw_start) begin
        in_run  <= 1'b1;
        sf_left <= sf_size - SF_W'(beat_count);
      end else if (beat_cw_last) begin
        in_run  <= 1'b0;
        sf_left <= '0;
      end else if (32'(sf_left) >= LINE_W) begin
        sf_left <= sf_left - SF_W'(LINE_W);
      end else if (sf_left == '0) begin
        sf_left <= sf_size - SF_W'(LINE_W);
      end else begin
        sf_left <= sf_left + sf_size - SF_W'(LINE_W);
      end
    end
  end

  // Drop ibuf_free in the cycle after a commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_before   <= '0;
      commit_before <= '0;
    end else begin
      free_before   <= ibuf_free;
      commit_before <= ibuf_commit;
    end
  end

  assume property (@(posedge clk) (commit_before & ibuf_free) == '0);

  // Track the open codeword, its owner and its next block
  always_comb begin
    write = (ibuf_wr_valid != '0);
    write_core = '0;
    for (int core = CORES - 1; core >= 0; core--) begin
      if (ibuf_wr_valid[core]) write_core = CORE_W'(core);
    end
    write_blocks = '0;
    for (int lane = 0; lane < LANES; lane++)
    write_blocks = write_blocks + STEP_W'(ibuf_wr.enable[lane]);
  end

  // Expect the next blocks in order, block 8*address+lane on each lane
  always_comb begin
    in_order = (write_blocks != '0);
    expect_enable = '0;
    for (int step = 0; step < LANES; step++) begin
      logic [  NB_W-1:0] block;
      logic [LANE_W-1:0] lane;
      block = next_block + NB_W'(step);
      lane  = block[LANE_W-1:0];
      if (STEP_W'(step) < write_blocks) begin
        expect_enable[lane] = 1'b1;
        if (ibuf_wr.address[lane] != block[LANE_W+:WORD_W]) in_order = 1'b0;
      end
    end
    if (ibuf_wr.enable != expect_enable) in_order = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      owner <= '0;
      next_block <= '0;
      commit_count <= '0;
      loaded <= '0;
    end else begin
      if (write && !open) owner <= write_core;
      if (ibuf_commit != '0) begin
        open <= 1'b0;
        next_block <= '0;
        commit_count <= commit_count + 1'b1;
      end else if (write) begin
        open <= 1'b1;
        next_block <= next_block + NB_W'(write_blocks);
      end
      loaded <= (loaded & ~ibuf_free) | ibuf_commit;
    end
  end

  // Dispatcher state used by the invariants
  logic active;
  logic [CORE_W-1:0] active_core;
  logic [TAG_W-1:0] tag_next;
  logic [CORES-1:0] active_mask;
  logic commit;

  assign active = u_dispatch.active;
  assign active_core = u_dispatch.active_core;
  assign tag_next = u_dispatch.tag_next;
  assign active_mask = active ? (CORES'(1) << active_core) : '0;
  assign commit = (ibuf_commit != '0);

  // Invariants of the codeword state, proved with the properties
  assert property (@(posedge clk) !write || ibuf_wr_valid == (CORES'(1) << active_core));
  assert property (@(posedge clk) !write || active || commit);
  assert property (@(posedge clk) !commit || (!active && ibuf_commit == ibuf_wr_valid));
  assert property (@(posedge clk) !active || open || write);
  assert property (@(posedge clk) active || commit || !open);
  assert property (@(posedge clk) !open || owner == active_core);
  assert property (@(posedge clk) u_dispatch.claimed == (active_mask | ibuf_commit));
  assert property (@(posedge clk) commit_count == tag_next - TAG_W'(active || commit));
  assert property (@(posedge clk) !active || u_dispatch.cur_tag == tag_next - 1'b1);
  assert property (@(posedge clk) (loaded & active_mask) == '0);
  assert property (@(posedge clk) dispatch_idle || (u_dispatch.profile_z == rx_hdr.z
      && u_dispatch.profile_nb == rx_hdr.nb && u_dispatch.profile_kb == rx_hdr.kb));
  assert property (@(posedge clk) !commit || (ibuf_desc.z == rx_hdr.z
      && ibuf_desc.nb == rx_hdr.nb && ibuf_desc.kb == rx_hdr.kb));

  // A plan writes the blocks from start on, in order, ends the codeword at nb, and takes every
  // block that fits in the window from its position
  localparam int unsigned PLACE_W = LINE_OFFSET_W + 1;
  localparam int unsigned MULT_W = $clog2(LANES * CFG.Z_MAX + LINE_W);

  typedef struct packed {
    logic ok;
    logic [LINE_OFFSET_W-1:0] position;
  } plan_check_t;

  function automatic plan_check_t plan_check(
      input logic [LANES-1:0] enable, input logic [LANES-1:0][WORD_W-1:0] address,
      input logic [LANES-1:0][PLACE_W-1:0] offset, input logic first, input logic span,
      input logic advance, input logic advance_both, input logic cw_end,
      input logic [LINE_OFFSET_W-1:0] after_position, input logic [NB_W-1:0] after_block,
      input logic [NB_W-1:0] after_left, input logic [NB_W-1:0] start, input logic [NB_W-1:0] nb,
      input logic [LANES:0][MULT_W-1:0] multiples);
    plan_check_t check;
    logic [STEP_W-1:0] count;
    logic [NB_W:0] stop;
    logic [PLACE_W-1:0] position;
    logic [MULT_W-1:0] reach;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) count = count + STEP_W'(enable[lane]);
    position = offset[start[LANE_W-1:0]];
    stop = (NB_W + 1)'(start) + (NB_W + 1)'(count);
    reach = MULT_W'(position) + multiples[count];
    check.position = position[LINE_OFFSET_W-1:0];
    check.ok = (count != '0) && (stop <= (NB_W + 1)'(nb)) && (first == (start == '0))
        && (cw_end == (stop == (NB_W + 1)'(nb))) && !position[LINE_OFFSET_W]
        && (reach <= MULT_W'(2 * LINE_W)) && (after_position == reach[LINE_OFFSET_W-1:0])
        && (span == (reach > MULT_W'(LINE_W))) && (advance == (reach >= MULT_W'(LINE_W)))
        && (advance_both == (reach == MULT_W'(2 * LINE_W)))
        && (32'(count) == LANES || cw_end
        || MULT_W'(position) + multiples[count + 1'b1] > MULT_W'(2 * LINE_W));
    for (int step = 0; step < LANES; step++) begin
      logic [NB_W-1:0] block;
      block = start + NB_W'(step);
      if (STEP_W'(step) < count) begin
        if (!enable[block[LANE_W-1:0]] || address[block[LANE_W-1:0]] != block[LANE_W+:WORD_W]
            || offset[block[LANE_W-1:0]] != PLACE_W'(MULT_W'(position) + multiples[step])) begin
          check.ok = 1'b0;
        end
      end else if (enable[block[LANE_W-1:0]]) begin
        check.ok = 1'b0;
      end
    end
    if (cw_end) check.ok = check.ok && (after_block == '0) && (after_left == nb);
    else check.ok = check.ok && (after_block == NB_W'(stop)) && (after_left == nb - NB_W'(stop));
    return check;
  endfunction

  logic plan_settled;
  logic plan_loaded;
  logic plans_linked;
  logic [NB_W-1:0] now_start;
  logic [NB_W-1:0] next_start;
  logic [STEP_W-1:0] now_count;
  plan_check_t now_check;
  plan_check_t next_check;

  assign plan_loaded = active || (u_dispatch.plan_settle >= 3'd2);
  assign plan_settled = active || (u_dispatch.plan_settle >= 3'd3);
  assign now_start = active ? next_block + (write ? NB_W'(write_blocks) : '0) : '0;
  always_comb begin
    now_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      now_count = now_count + STEP_W'(u_dispatch.plan_now.lane_enable[lane]);
    end
  end
  assign next_start = u_dispatch.plan_now.cw_end ? '0 : now_start + NB_W'(now_count);
  assign now_check = plan_check(u_dispatch.plan_now.lane_enable,
      u_dispatch.plan_now.lane_address, u_dispatch.plan_now.lane_offset,
      u_dispatch.plan_now.first, u_dispatch.plan_now.span, u_dispatch.plan_now.advance,
      u_dispatch.plan_now.advance_both, u_dispatch.plan_now.cw_end, u_dispatch.plan_now.next_position,
      u_dispatch.plan_now.next_block, u_dispatch.plan_now.next_left, now_start,
      u_dispatch.profile_nb, u_dispatch.multiple);
  assign next_check = plan_check(u_dispatch.plan_next.lane_enable,
      u_dispatch.plan_next.lane_address, u_dispatch.plan_next.lane_offset,
      u_dispatch.plan_next.first, u_dispatch.plan_next.span, u_dispatch.plan_next.advance,
      u_dispatch.plan_next.advance_both, u_dispatch.plan_next.cw_end, u_dispatch.plan_next.next_position,
      u_dispatch.plan_next.next_block, u_dispatch.plan_next.next_left, next_start,
      u_dispatch.profile_nb, u_dispatch.multiple);

  // The next plan follows the current one, except after a reload from a new run position
  assign plans_linked = active || (u_dispatch.reload_age == 2'd2)
      || (u_dispatch.front_valid && !u_dispatch.front_cw_start)
      || (!u_dispatch.front_valid && in_run);

  if (CHECK_OWNER) begin : g_owner
    // Write and commit one core at a time
    assert property (@(posedge clk) (ibuf_wr_valid & (ibuf_wr_valid - 1'b1)) == '0);
    assert property (@(posedge clk) (ibuf_commit & (ibuf_commit - 1'b1)) == '0);

    // Keep a codeword's writes and commit on its owner
    assert property (@(posedge clk) !(open && write) || write_core == owner);
    assert property (@(posedge clk) ibuf_commit == '0
        || (open && ibuf_commit[owner]) || (!open && ibuf_commit == ibuf_wr_valid));

    // Start only on a core that was free, and never write a loaded buffer
    assert property (@(posedge clk) !(write && !open) || free_before[write_core]);
    assert property (@(posedge clk) (ibuf_wr_valid & loaded) == '0);

    // Tag commits in delivery order from zero, with the active profile
    assert property (@(posedge clk) ibuf_commit == '0 || (ibuf_desc.tag == commit_count
        && ibuf_desc.z == rx_hdr.z && ibuf_desc.nb == rx_hdr.nb && ibuf_desc.kb == rx_hdr.kb));
  end

  if (CHECK_BLOCKS) begin : g_blocks
    // Invariants of the step plans
    assert property (@(posedge clk) open || next_block == '0);
    for (genvar k = 0; k <= LANES; k++) begin : g_multiple
      assert property (@(posedge clk) !(active || u_dispatch.plan_settle != '0)
          || 32'(u_dispatch.multiple[k]) == k * 32'(u_dispatch.profile_z));
    end
    assert property (@(posedge clk) !u_dispatch.back_valid || u_dispatch.front_valid);
    assert property (@(posedge clk) !u_dispatch.front_valid
        || !(u_dispatch.front_cw_start && u_dispatch.front_cw_last));
    assert property (@(posedge clk) !u_dispatch.back_valid
        || !(u_dispatch.back_cw_start && u_dispatch.back_cw_last));
    assert property (@(posedge clk) !(u_dispatch.front_valid && u_dispatch.front_cw_last) || !in_run
        || (u_dispatch.back_valid && u_dispatch.back_cw_start));
    assert property (@(posedge clk) !u_dispatch.back_valid || in_run == !u_dispatch.back_cw_last);
    assert property (@(posedge clk) !u_dispatch.front_valid || u_dispatch.back_valid
        || in_run == !u_dispatch.front_cw_last);
    assert property (@(posedge clk) !plan_loaded || now_check.ok);
    assert property (@(posedge clk) !plan_settled || !plans_linked || (next_check.ok
        && next_check.position == u_dispatch.plan_now.next_position));
    assert property (@(posedge clk) !active || u_dispatch.plan_settle == '1);
    assert property (@(posedge clk) u_dispatch.reload_age != 2'd3);
    assert property (@(posedge clk) u_dispatch.plan_settle == '0
        || (u_dispatch.profile_z == hdr_before.z && u_dispatch.profile_nb == hdr_before.nb));
    assert property (@(posedge clk) (u_dispatch.front_valid ? u_dispatch.front_cw_start : !in_run)
        || u_dispatch.plan_settle == '1);
    assert property (@(posedge clk) u_dispatch.plan_settle == '0 || u_dispatch.reload_age == '0
        || (u_dispatch.plan_now.first && now_check.position == u_dispatch.plan_source));
    assert property (@(posedge clk) !plan_settled || active || u_dispatch.front_valid || !in_run
        || now_check.position == '0);

    // Write every block of a codeword once, in order, then commit
    assert property (@(posedge clk) !write || in_order);
    assert property (@(posedge clk) !write
        || 32'(next_block) + 32'(write_blocks) <= 32'(rx_hdr.nb));
    assert property (@(posedge clk) ibuf_commit == '0 || ((open || write)
        && 32'(next_block) + 32'(write ? write_blocks : '0) == 32'(rx_hdr.nb)));
  end

  // Reach a second codeword committed to the second core, a third codeword, and a commit in a
  // run that starts inside a beat
  cover property (@(posedge clk) rst_n && ibuf_commit[1] && commit_count == TAG_W'(1));
  cover property (@(posedge clk) rst_n && commit_count == TAG_W'(3));
  cover property (@(posedge clk) rst_n && commit && run_unaligned);

endmodule
