// Codeword dispatcher

module czf_dispatch
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type hdr_t = czf_code_hdr_t,
    parameter type beat_t = czf_rx_beat_t,
    parameter type ibuf_wr_t = czf_ibuf_wr_t,
    parameter type desc_t = czf_cw_desc_t,
    parameter type status_t = czf_core_status_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  hdr_t                         rx_hdr,
    input  logic                         beat_valid,
    output logic                         beat_ready,
    input  beat_t                        beat,
    output logic     [CFG.NUM_CORES-1:0] ibuf_wr_valid,
    output ibuf_wr_t                     ibuf_wr,
    output logic     [CFG.NUM_CORES-1:0] ibuf_commit,
    output desc_t                        ibuf_desc,
    input  status_t  [CFG.NUM_CORES-1:0] core_status,
    output logic                         dispatch_idle
);

  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned LLR_W = CFG.LLR_W;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned CORE_W = (CORES > 1) ? $clog2(CORES) : 1;
  localparam int unsigned TAG_W = CFG.TAG_W;
  localparam int unsigned MULT_W = $clog2(LANES * CFG.Z_MAX + CFG.LINE_W);
  localparam int unsigned PLACE_W = LINE_OFFSET_W + 1;
  localparam int unsigned STEP_W = $clog2(LANES + 1);
  localparam int unsigned POOL = 1 << CORE_W;

  typedef logic [LINE_W-1:0][LLR_W-1:0] llr_beat_t;

  // One cycle of block writes, planned a cycle ahead
  typedef struct packed {
    logic first;
    logic span;
    logic advance;
    logic advance_both;
    logic cw_end;
    logic [LANES-1:0] lane_enable;
    logic [LANES-1:0][WORD_W-1:0] lane_address;
    logic [LANES-1:0][PLACE_W-1:0] lane_offset;
    logic [LINE_OFFSET_W-1:0] next_position;
    logic [NB_W-1:0] next_left;
    logic [NB_W-1:0] next_block;
  } plan_t;

  // Profile
  logic [Z_W-1:0] profile_z;
  logic [NB_W-1:0] profile_nb;
  logic [NB_W-1:0] profile_kb;
  logic [LANES:0][MULT_W-1:0] multiple;
  logic [2:0] plan_settle;

  // Beat window
  llr_beat_t front_llr;
  llr_beat_t back_llr;
  logic front_valid;
  logic back_valid;
  logic [AW_LEN_W-1:0] front_align_len;
  logic [LINE_COUNT_W-1:0] front_count;
  logic front_cw_start;
  logic front_cw_last;
  logic [AW_LEN_W-1:0] back_align_len;
  logic [LINE_COUNT_W-1:0] back_count;
  logic back_cw_start;
  logic back_cw_last;
  llr_beat_t in_llr;
  logic take;
  logic pop;
  logic pop_both;
  logic run_end;

  // Plan
  plan_t plan_now;
  plan_t plan_next;
  plan_t plan_init;
  logic [LINE_OFFSET_W-1:0] src_position;
  logic [NB_W-1:0] src_left;
  logic [NB_W-1:0] src_block;
  plan_t plan_after;
  logic reload_wanted;
  logic reload;
  logic [LINE_OFFSET_W-1:0] run_position;
  logic [LINE_OFFSET_W-1:0] plan_source;
  logic [1:0] reload_age;
  logic run_ready;

  // Codeword and core choice
  logic active;
  logic [CORE_W-1:0] active_core;
  logic [TAG_W-1:0] tag_next;
  logic [TAG_W-1:0] cur_tag;
  logic [CW_INDEX_W-1:0] cur_cw_index;
  logic [AW_LEN_W-1:0] cur_align_len;
  logic [CW_INDEX_W-1:0] next_cw_index;
  logic [AW_LEN_W-1:0] run_align_len;
  logic [CW_INDEX_W-1:0] start_cw_index;
  logic [AW_LEN_W-1:0] start_align_len;
  logic [CORES-1:0] claimed;
  logic [CORES-1:0] taken;
  logic [CORES-1:0] usable;
  logic [CORES-1:0] idle_free;
  logic [CORES-1:0] busy_free;
  logic [CORES-1:0][TAG_W-1:0] age;
  logic chosen_valid;
  logic [CORE_W-1:0] chosen;
  logic start_ok;
  logic step_owner;
  logic start;
  logic fire;
  logic [CORE_W-1:0] write_core;
  logic [LANES-1:0][CFG.Z_MAX-1:0][LLR_W-1:0] lane_llr;

  // A step writes the blocks of one codeword that lie whole in the two beats, eight at most. The
  // state is the position of the next block in the first beat and the blocks left in the codeword,
  // and every candidate stop is evaluated in parallel, so the path is one add, one compare and a
  // one-hot select.
  function automatic plan_t plan_of(input logic [LINE_OFFSET_W-1:0] position,
                                    input logic [NB_W-1:0] left, input logic [NB_W-1:0] block,
                                    input logic [LANES:0][MULT_W-1:0] multiples,
                                    input logic [NB_W-1:0] nb);
    plan_t plan;
    logic [LANES:0][MULT_W-1:0] place;
    logic [LANES:0] fits;
    logic [LANES:0] in_cw;
    logic [LANES:0] take_block;
    logic [LANES:0] stop;
    logic [MULT_W-1:0] reach;
    logic [STEP_W-1:0] count;
    logic [LANE_W-1:0] slot;
    logic [NB_W-1:0] lane_block;
    logic [LANES-1:0] lane_take;
    plan = '0;

    // Candidate stops
    for (int k = 0; k <= LANES; k++) begin
      place[k] = MULT_W'(position) + multiples[k];
      fits[k]  = place[k] <= MULT_W'(2 * LINE_W);
      in_cw[k] = NB_W'(k) < left;
    end
    for (int k = 0; k <= LANES; k++) begin
      take_block[k] = (k < LANES) && in_cw[k] && fits[(k<LANES)?k+1 : LANES];
    end

    // First block not taken
    count = '0;
    reach = '0;
    for (int k = 0; k <= LANES; k++) begin
      stop[k] = ((k == 0) || take_block[(k>0)?k-1 : 0]) && !take_block[k];
      if (stop[k]) begin
        count = count | STEP_W'(k);
        reach = reach | place[k];
      end
    end
    plan.cw_end = |(stop & ~in_cw);
    plan.span = reach > MULT_W'(LINE_W);
    plan.advance = reach >= MULT_W'(LINE_W);
    plan.advance_both = reach == MULT_W'(2 * LINE_W);
    plan.first = (block == '0);
    plan.next_position = reach[LINE_OFFSET_W-1:0];

    // Blocks after the step, with the next codeword right behind this one
    if (plan.cw_end) begin
      plan.next_left  = nb;
      plan.next_block = '0;
    end else begin
      plan.next_left  = left - NB_W'(count);
      plan.next_block = block + NB_W'(count);
    end

    // Lane l takes block 8*address+l
    lane_take = take_block[LANES-1:0];
    for (int l = 0; l < LANES; l++) begin
      slot = LANE_W'(l) - block[LANE_W-1:0];
      lane_block = block + NB_W'(slot);
      plan.lane_enable[l] = lane_take[slot];
      plan.lane_address[l] = WORD_W'(lane_block >> LANE_W);
      plan.lane_offset[l] = place[slot][PLACE_W-1:0];
    end
    return plan;
  endfunction

  // Oldest busy core by tag age, as a tree
  function automatic logic [CORE_W:0] oldest(input logic [CORES-1:0] candidate,
                                             input logic [CORES-1:0][TAG_W-1:0] tag_age);
    logic [POOL-1:0] valid;
    logic [POOL-1:0][TAG_W-1:0] best_age;
    logic [POOL-1:0][CORE_W-1:0] best;
    valid = '0;
    best_age = '0;
    best = '0;
    for (int c = 0; c < CORES; c++) begin
      valid[c] = candidate[c];
      best_age[c] = tag_age[c];
      best[c] = CORE_W'(c);
    end
    for (int level = 0; level < CORE_W; level++) begin
      for (int i = 0; i < (POOL >> (level + 1)); i++) begin
        if (!valid[2*i] || (valid[2*i+1] && (best_age[2*i+1] > best_age[2*i]))) begin
          best_age[i] = best_age[2*i+1];
          best[i] = best[2*i+1];
        end else begin
          best_age[i] = best_age[2*i];
          best[i] = best[2*i];
        end
        valid[i] = valid[2*i] | valid[2*i+1];
      end
    end
    return {valid[0], best[0]};
  endfunction

  // Register the profile and the block offsets k*Z
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_z <= '0;
      profile_nb <= '0;
      profile_kb <= '0;
      multiple <= '0;
      plan_settle <= '0;
    end else begin
      profile_z  <= rx_hdr.z;
      profile_nb <= rx_hdr.nb;
      profile_kb <= rx_hdr.kb;
      for (int k = 0; k <= LANES; k++) multiple[k] <= MULT_W'(profile_z) * MULT_W'(k);
      if ((rx_hdr.z != profile_z) || (rx_hdr.nb != profile_nb)) plan_settle <= '0;
      else if (reload && (plan_settle != '1)) plan_settle <= plan_settle + 1'b1;
    end
  end

  // Clamp -16 to -15
  always_comb begin
    in_llr = beat.llr;
    for (int i = 0; i < LINE_W; i++) begin
      if (beat.llr[i] == {1'b1, {(LLR_W - 1) {1'b0}}}) in_llr[i][0] = 1'b1;
    end
  end

  // Step when the window holds the step's blocks and a core is ready
  assign write_core = plan_now.first ? chosen : active_core;
  assign start_ok = chosen_valid && !claimed[chosen] && core_status[chosen].ibuf_free
      && (plan_settle == '1) && (!front_cw_start || run_ready);
  assign step_owner = plan_now.first ? (!active && start_ok) : active;
  assign fire = front_valid && (!plan_now.span || back_valid) && step_owner;
  assign start = fire && plan_now.first;

  // A run ends with the codeword that ends at the marked position, and the rest of that beat goes
  assign run_end = plan_now.cw_end && (plan_now.span
      ? (back_cw_last && (back_count == LINE_COUNT_W'(plan_now.next_position)))
      : (front_cw_last && (front_count == LINE_COUNT_W'(plan_now.next_position))));
  assign pop = fire && (plan_now.advance || run_end);
  assign pop_both = fire && (plan_now.advance_both || (run_end && plan_now.span));
  assign beat_ready = !back_valid || pop;
  assign take = beat_valid && beat_ready;

  // Beat window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid <= 1'b0;
      back_valid  <= 1'b0;
    end else begin
      if (pop_both) begin
        front_valid <= take;
        back_valid  <= 1'b0;
      end else if (pop || !front_valid) begin
        front_valid <= back_valid || take;
        back_valid  <= back_valid && take;
      end else if (!back_valid) begin
        back_valid <= take;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_both) begin
      if (take) begin
        front_llr <= in_llr;
        front_align_len <= beat.align_len;
        front_count <= beat.count;
        front_cw_last <= beat.cw_last;
      end
    end else if (pop || !front_valid) begin
      if (back_valid) begin
        front_llr <= back_llr;
        front_align_len <= back_align_len;
        front_count <= back_count;
        front_cw_last <= back_cw_last;
        if (take) begin
          back_llr <= in_llr;
          back_align_len <= beat.align_len;
          back_count <= beat.count;
          back_cw_last <= beat.cw_last;
        end
      end else if (take) begin
        front_llr <= in_llr;
        front_align_len <= beat.align_len;
        front_count <= beat.count;
        front_cw_last <= beat.cw_last;
      end
    end else if (take) begin
      back_llr <= in_llr;
      back_align_len <= beat.align_len;
      back_count <= beat.count;
      back_cw_last <= beat.cw_last;
    end
  end

  // Run start marks, cleared once the run has started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_cw_start <= 1'b0;
      back_cw_start  <= 1'b0;
    end else begin
      if (pop_both) begin
        front_cw_start <= take && beat.cw_start;
        back_cw_start  <= 1'b0;
      end else if (pop || !front_valid) begin
        front_cw_start <= back_valid ? back_cw_start : (take && beat.cw_start);
        back_cw_start  <= back_valid && take && beat.cw_start;
      end else begin
        if (start) front_cw_start <= 1'b0;
        if (!back_valid) back_cw_start <= take && beat.cw_start;
      end
    end
  end

  // Restart the plan between codewords when the window is empty or holds a new run, from the
  // run's first position
  assign reload_wanted = !active && (!front_valid || front_cw_start);
  assign reload = reload_wanted && !fire;
  always_comb begin
    run_position = '0;
    if (front_valid) begin
      if (front_cw_start) run_position = LINE_OFFSET_W'(LINE_COUNT_W'(LINE_W) - front_count);
    end else if (beat_valid && beat.cw_start) begin
      run_position = LINE_OFFSET_W'(LINE_COUNT_W'(LINE_W) - beat.count);
    end
  end

  // Plan the next steps
  assign plan_init = plan_of(run_position, profile_nb, '0, multiple, profile_nb);
  assign src_position = reload ? plan_now.next_position : plan_next.next_position;
  assign src_left = reload ? plan_now.next_left : plan_next.next_left;
  assign src_block = reload ? plan_now.next_block : plan_next.next_block;
  assign plan_after = plan_of(src_position, src_left, src_block, multiple, profile_nb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_now  <= '0;
      plan_next <= '0;
    end else if (fire) begin
      plan_now  <= plan_next;
      plan_next <= plan_after;
    end else if (reload) begin
      plan_now  <= plan_init;
      plan_next <= plan_after;
    end
  end

  // Both plans hold the run's position after two reloads from it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_source <= '0;
      reload_age  <= '0;
    end else begin
      if (reload) plan_source <= run_position;
      if (!reload) reload_age <= '0;
      else if (run_position != plan_source) reload_age <= 2'd1;
      else if (reload_age != 2'd2) reload_age <= reload_age + 1'b1;
    end
  end

  assign run_ready = (reload_age == 2'd2) && (run_position == plan_source);

  // Cut the blocks out of the window, one shifter per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    czf_rx_funnel #(
        .IN_N(2 * LINE_W),
        .OUT_N(CFG.Z_MAX),
        .ELEM_W(LLR_W),
        .SHIFT_W(PLACE_W)
    ) u_funnel (
        .data_in({back_llr, front_llr}),
        .shift(plan_now.lane_offset[lane]),
        .data_out(lane_llr[lane])
    );
  end

  // Input buffer writes
  always_ff @(posedge clk) begin
    if (fire) begin
      for (int l = 0; l < LANES; l++) begin
        ibuf_wr.enable[l] <= plan_now.lane_enable[l];
        ibuf_wr.address[l] <= plan_now.lane_address[l];
        ibuf_wr.llr[l] <= lane_llr[l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ibuf_wr_valid <= '0;
      ibuf_commit   <= '0;
    end else begin
      ibuf_wr_valid <= '0;
      ibuf_commit   <= '0;
      if (fire) ibuf_wr_valid[write_core] <= 1'b1;
      if (fire && plan_now.cw_end) ibuf_commit[write_core] <= 1'b1;
    end
  end

  // Codeword state, tags and descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      active_core <= '0;
      tag_next <= '0;
      claimed <= '0;
      cur_tag <= '0;
      cur_cw_index <= '0;
      cur_align_len <= '0;
      next_cw_index <= '0;
      run_align_len <= '0;
      ibuf_desc <= '0;
    end else begin
      if (fire) active <= !plan_now.cw_end;
      if (start) begin
        active_core <= chosen;
        tag_next <= tag_next + 1'b1;
        cur_tag <= tag_next;
        cur_cw_index <= start_cw_index;
        cur_align_len <= start_align_len;
        next_cw_index <= start_cw_index + 1'b1;
        if (front_cw_start) run_align_len <= front_align_len;
      end
      if (fire && plan_now.cw_end) begin
        ibuf_desc <= '0;
        ibuf_desc.tag <= start ? tag_next : cur_tag;
        ibuf_desc.cw_index <= start ? start_cw_index : cur_cw_index;
        ibuf_desc.align_len <= start ? start_align_len : cur_align_len;
        ibuf_desc.z <= profile_z;
        ibuf_desc.nb <= profile_nb;
        ibuf_desc.kb <= profile_kb;
      end
      claimed <= (claimed & ~ibuf_commit) | taken;
    end
  end

  // Count codewords from the start of each run, codeword 0 carrying the alignment length
  assign start_cw_index = front_cw_start ? '0 : next_cw_index;
  always_comb begin
    start_align_len = '0;
    if (front_cw_start) start_align_len = front_align_len;
    else if (next_cw_index == '0) start_align_len = run_align_len;
  end

  // Choose an idle core with a free buffer first, then the busy core decoding the oldest
  // codeword. A core taken in this cycle is masked at once, so codewords of two beats start back to
  // back.
  assign taken = start ? (CORES'(1) << chosen) : '0;

  always_comb begin
    for (int c = 0; c < CORES; c++)
    usable[c] = core_status[c].ibuf_free && !claimed[c] && !taken[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_free <= '0;
      busy_free <= '0;
      age <= '0;
      chosen_valid <= 1'b0;
      chosen <= '0;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        idle_free[c] <= usable[c] && core_status[c].idle;
        busy_free[c] <= usable[c] && !core_status[c].idle;
        age[c] <= tag_next - core_status[c].decode_tag;
      end
      chosen_valid <= 1'b0;
      if (idle_free != '0) begin
        chosen_valid <= 1'b1;
        for (int c = CORES - 1; c >= 0; c--) begin
          if (idle_free[c]) chosen <= CORE_W'(c);
        end
      end else begin
        {chosen_valid, chosen} <= oldest(busy_free, age);
      end
    end
  end

  assign dispatch_idle = !front_valid && !back_valid && !active && (ibuf_wr_valid == '0)
      && (ibuf_commit == '0);

  // Fields the dispatcher does not use
  logic unused_fields;
  assign unused_fields = ^{beat.cw_index, rx_hdr.mb, rx_hdr.iter_limit, rx_hdr.offset, rx_hdr.order,
                           rx_hdr.weight};

`ifndef SYNTHESIS
  logic [TAG_W-1:0] commit_tag;
  logic commit_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_seen <= 1'b0;
      commit_tag  <= '0;
    end else if (ibuf_commit != '0) begin
      commit_seen <= 1'b1;
      commit_tag  <= ibuf_desc.tag;
    end
  end

  // Input handshake holds while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ))
  else $error("czf_dispatch: input beat changed while stalled");

  // Writes go only to the codeword's own core, whose buffer was free at the start
  assert property (@(posedge clk) disable iff (!rst_n) start |-> core_status[chosen].ibuf_free)
  else $error("czf_dispatch: codeword started on a core without a free input buffer");
  assert property (@(posedge clk) disable iff (!rst_n) ibuf_wr_valid != '0 |-> $onehot(
      ibuf_wr_valid
  ))
  else $error("czf_dispatch: write to two cores");
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> claimed[write_core] || start)
  else $error("czf_dispatch: write to a core that does not own the codeword");

  // One commit per codeword, with tags strictly in order
  assert property (@(posedge clk) disable iff (!rst_n) ibuf_commit != '0 |-> $onehot(ibuf_commit))
  else $error("czf_dispatch: commit to two cores");
  assert property (@(posedge clk) disable iff (!rst_n) ibuf_commit != '0 && commit_seen |->
      ibuf_desc.tag == commit_tag + 1'b1)
  else $error("czf_dispatch: tags out of order");
  assert property (@(posedge clk) disable iff (!rst_n)
      ibuf_commit != '0 |-> (ibuf_commit & ibuf_wr_valid) != '0)
  else $error("czf_dispatch: commit without the last write");

  // Runs start and end where the beat marks say
  assert property (@(posedge clk) disable iff (!rst_n) front_valid && front_cw_start |-> !active)
  else $error("czf_dispatch: run started inside a codeword");
  assert property (@(posedge clk) disable iff (!rst_n) fire && front_cw_start |-> start)
  else $error("czf_dispatch: run start mark passed without a codeword start");
  assert property (@(posedge clk) disable iff (!rst_n) fire && run_end |->
      (start ? start_cw_index : cur_cw_index) == CW_INDEX_W'(CW_PER_SF - 1))
  else $error("czf_dispatch: run ended inside a superframe");
  assert property (@(posedge clk) disable iff (!rst_n) fire && plan_now.span |-> !back_cw_start)
  else $error("czf_dispatch: codeword ran past the end of its run");
`endif

endmodule
