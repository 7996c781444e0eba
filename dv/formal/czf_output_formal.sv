// Output ordering proof harness

module czf_output_formal
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter bit CHECK_RELEASE = 1'b1,
    parameter bit CHECK_PACKETS = 1'b1,
    parameter bit CHECK_PROGRESS = 1'b0,
    parameter bit CHECK_WAIT = 1'b1,
    parameter bit CHECK_GAP = 1'b1,
    parameter bit CHECK_STEPS = 1'b0,
    parameter int unsigned RELEASE_BOUND = 17,
    parameter int unsigned PACKET_BOUND = 7,
    parameter int unsigned STEP_BOUND = 5,
    parameter int unsigned STEP_READY_BOUND = 2
) (
    input logic                                    clk,
    input logic                                    reset_request,
    input logic [CFG.NUM_CORES-1:0]                res_valid,
    input logic [CFG.NUM_CORES-1:0][CFG.TAG_W-1:0] res_tag,
    input logic [CFG.NUM_CORES-1:0][      Z_W-1:0] res_z,
    input logic [CFG.NUM_CORES-1:0][     NB_W-1:0] res_kb,
    input logic [CFG.NUM_CORES-1:0][ AW_LEN_W-1:0] res_align_len,
    input logic [CFG.NUM_CORES-1:0]                res_checked,
    input logic                                    m_axis_pay_tready
);

  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned TAG_W = CFG.TAG_W;
  localparam int unsigned CORE_W = (CORES > 1) ? $clog2(CORES) : 1;
  localparam int unsigned TALLY_W = 8;

  logic rst_n;
  logic started = 1'b0;
  logic at_start = 1'b1;

  czf_cw_result_t [CORES-1:0] res;
  logic [CORES-1:0] res_release;
  czf_obuf_rd_t [CORES-1:0] obuf_rd;
  czf_obuf_data_t [CORES-1:0] obuf_data;
  logic m_axis_pay_tvalid;
  logic [CFG.LINE_W-1:0] m_axis_pay_tdata;
  logic m_axis_pay_tlast;
  czf_pay_user_t m_axis_pay_tuser;
  logic cw_event_valid;
  czf_cw_event_t cw_event;

  logic [CORES-1:0] held;
  logic [CORES-1:0][TAG_W-1:0] held_tag;
  logic [CORES-1:0][Z_W-1:0] held_z;
  logic [CORES-1:0][NB_W-1:0] held_kb;
  logic [CORES-1:0][AW_LEN_W-1:0] held_align_len;
  logic [CORES-1:0] held_checked;

  logic [TAG_W-1:0] expect_tag;
  logic [CW_INDEX_W-1:0] packet_index;
  logic [TALLY_W-1:0] outstanding;
  logic [TALLY_W-1:0] wait_cycles;
  logic [TALLY_W-1:0] gap_cycles;
  logic [TALLY_W-1:0] step_cycles;
  logic [TALLY_W-1:0] step_ready;
  logic released;
  logic packet_done;
  logic waiting;

  // Hold reset in the first cycle, then let it come at any time. The progress job starts instead
  // from any state that meets the invariants proved by the other jobs.
  always_ff @(posedge clk) begin
    started  <= 1'b1;
    at_start <= 1'b0;
  end

  assign rst_n = (started || CHECK_PROGRESS) && reset_request;

  // Cut the payload and the decoder status, and tie cw_index to the tag
  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      res[core] = '0;
      res[core].desc.tag = res_tag[core];
      res[core].desc.cw_index = res_tag[core][CW_INDEX_W-1:0];
      res[core].desc.align_len = res_align_len[core];
      res[core].desc.z = res_z[core];
      res[core].desc.kb = res_kb[core];
      res[core].checked = res_checked[core];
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

  // Keep each result until its release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else held <= res_valid & ~res_release;
  end

  always_ff @(posedge clk) begin
    held_tag <= res_tag;
    held_z <= res_z;
    held_kb <= res_kb;
    held_align_len <= res_align_len;
    held_checked <= res_checked;
  end

  for (genvar core = 0; core < CORES; core++) begin : g_core
    logic [Z_W-1:0] z;
    logic [NB_W-1:0] kb;
    logic [AW_LEN_W-1:0] align_len;
    logic legal;

    // Limit the geometry to valid profiles
    assign z = res_z[core];
    assign kb = res_kb[core];
    assign align_len = res_align_len[core];
    assign legal = (z >= Z_W'(16)) && (32'(z) <= CFG.Z_MAX) && (kb >= NB_W'(4))
        && (32'(kb) <= CFG.NB_MAX - 4) && ((align_len == '0) || ((align_len >= AW_LEN_W'(AW_MIN))
        && (32'(align_len) <= AW_MAX) && (32'(align_len) < 32'(kb) * 32'(z))));

    assume property (@(posedge clk) rst_n || !res_valid[core]);
    assume property (@(posedge clk) !held[core] || (res_valid[core]
        && res_tag[core] == held_tag[core] && res_z[core] == held_z[core]
        && res_kb[core] == held_kb[core] && res_align_len[core] == held_align_len[core]
        && (res_checked[core] || !held_checked[core])));
    assume property (@(posedge clk) !res_valid[core] || legal);

    // Release only the waiting result with the next tag, and read only the oldest unreleased one
    if (CHECK_RELEASE && !CHECK_PROGRESS) begin : g_release
      assert property (@(posedge clk) !res_release[core]
          || (res_valid[core] && res[core].desc.tag == expect_tag));
      assert property (@(posedge clk) obuf_rd[core] == '0
          || (res_valid[core] && res[core].desc.tag == expect_tag + TAG_W'(released)));
    end
  end

  // Give the held results distinct tags in the progress jobs. Otherwise a checked result could wait
  // behind an unchecked one with the same tag, which the dispatcher's tag order rules out.
  if (CHECK_PROGRESS) begin : g_distinct
    for (genvar first = 0; first < CORES; first++) begin : g_first
      for (genvar second = first + 1; second < CORES; second++) begin : g_second
        assume property (@(posedge clk) !res_valid[first] || !res_valid[second]
            || res_tag[first] != res_tag[second]);
      end
    end
  end

  // Count releases, packets and waiting time
  assign released = (res_release != '0);
  assign packet_done = m_axis_pay_tvalid && m_axis_pay_tready && m_axis_pay_tlast;

  // Mark stall cycles. In such a cycle the stream is held and no stage of the unit moves, so it
  // changes no register but those recomputed from the loaded result.
  logic stalled;

  assign stalled = !m_axis_pay_tready && !u_output.load && !u_output.issue && !u_output.data_valid
      && !u_output.group_valid && !u_output.trim_valid && !u_output.pending;

  always_comb begin
    waiting = 1'b0;
    for (int core = 0; core < CORES; core++) begin
      if (res_valid[core] && res[core].desc.tag == expect_tag && res[core].checked) waiting = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_tag   <= '0;
      packet_index <= '0;
      outstanding  <= '0;
      wait_cycles  <= '0;
      gap_cycles   <= '0;
      step_cycles  <= '0;
      step_ready   <= '0;
    end else begin
      if (released) expect_tag <= expect_tag + 1'b1;
      if (packet_done) packet_index <= packet_index + 1'b1;
      outstanding <= outstanding + TALLY_W'(released) - TALLY_W'(packet_done);

      // Count waits while the stream stays ready
      if (waiting && !released && m_axis_pay_tready) wait_cycles <= wait_cycles + 1'b1;
      else wait_cycles <= '0;
      if (outstanding != '0 && !packet_done && m_axis_pay_tready) gap_cycles <= gap_cycles + 1'b1;
      else gap_cycles <= '0;

      // Count the steps of a wait under backpressure, from one read issue to the next
      if (!waiting || released || u_output.issue) begin
        step_cycles <= '0;
        step_ready  <= '0;
      end else begin
        if (!stalled) step_cycles <= step_cycles + 1'b1;
        if (m_axis_pay_tready) step_ready <= step_ready + 1'b1;
      end
    end
  end

  // Unit state used by the invariants
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned EVENT_W = $bits(czf_cw_event_t);
  localparam int unsigned LAST_BIT = EVENT_W + $bits(czf_pay_user_t);
  localparam logic OUT_READ = 1'b1;

  logic reading;
  logic [TAG_W-1:0] next_tag;
  logic [CORE_W-1:0] core_sel;
  logic [CORE_W-1:0] data_core;
  logic [TAG_W-1:0] current_tag;
  logic [3:0] pipe_last;
  logic [3:0] pipe_reserved;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic [FIFO_DEPTH-1:0] slot_valid;
  logic [FIFO_DEPTH-1:0][CW_INDEX_W-1:0] slot_index;
  logic [FIFO_DEPTH:0][TALLY_W-1:0] lasts_before;
  logic [CW_INDEX_W-1:0] pending_index;
  logic [CW_INDEX_W-1:0] trim_index;
  logic [CW_INDEX_W-1:0] group_index;
  logic [CW_INDEX_W-1:0] data_index;
  logic [CW_INDEX_W-1:0] read_index;

  assign reading = (u_output.state == OUT_READ);
  assign next_tag = u_output.next_tag;
  assign core_sel = u_output.core_sel;
  assign data_core = u_output.data_core;
  assign current_tag = u_output.current.desc.tag;
  assign pipe_last = 4'(u_output.group_last) + 4'(u_output.trim_last) + 4'(u_output.pending);
  assign pipe_reserved = 4'(u_output.data_valid) + 4'(u_output.data_last)
      + 4'(u_output.group_valid) + 4'(u_output.group_last) + 4'(u_output.trim_valid)
      + 4'(u_output.trim_last) + 4'(u_output.pending);
  assign fifo_count = u_output.fifo_count;

  // Walk the FIFO from its head
  logic [FIFO_DEPTH-1:0] stored_last;
  logic [FIFO_DEPTH-1:0][CW_INDEX_W-1:0] stored_index;

  for (genvar slot = 0; slot < FIFO_DEPTH; slot++) begin : g_stored
    assign stored_last[slot]  = u_output.u_fifo.slots[slot][LAST_BIT];
    assign stored_index[slot] = u_output.u_fifo.slots[slot][EVENT_W+:CW_INDEX_W];
  end

  always_comb begin
    lasts_before[0] = '0;
    for (int position = 0; position < FIFO_DEPTH; position++) begin
      logic [2:0] slot;
      slot = u_output.u_fifo.read_ptr + 3'(position);
      slot_valid[position] = (position < 32'(fifo_count));
      slot_index[position] = stored_index[slot];
      lasts_before[position+1] = lasts_before[position]
          + TALLY_W'(slot_valid[position] && stored_last[slot]);
    end
  end

  // Index each stage should carry, counting the packet ends ahead of it
  assign pending_index = packet_index + lasts_before[FIFO_DEPTH][CW_INDEX_W-1:0];
  assign trim_index = pending_index + CW_INDEX_W'(u_output.pending);
  assign group_index = trim_index + CW_INDEX_W'(u_output.trim_last);
  assign data_index = group_index + CW_INDEX_W'(u_output.group_last);
  assign read_index = data_index + CW_INDEX_W'(u_output.data_last);

  // Invariants of the read pipeline
  logic [4:0] pipe_ok;
  logic [10:0] fifo_ok;
  logic [FIFO_DEPTH-1:0] slot_ok;
  logic rate_ok;

  assign pipe_ok[0] = (!u_output.data_last || u_output.data_valid)
      && (!u_output.group_last || u_output.group_valid)
      && (!u_output.trim_last || u_output.trim_valid)
      && (!u_output.data_first || u_output.data_valid)
      && (!u_output.group_first || u_output.group_valid);
  assign pipe_ok[1] = !u_output.data_valid || u_output.data_last
      || (reading && data_core == core_sel);
  assign pipe_ok[2] = expect_tag == next_tag - TAG_W'(reading) - TAG_W'(u_output.data_last);
  assign pipe_ok[3] = !reading || (res_valid[core_sel] && res_tag[core_sel] == current_tag
      && current_tag == next_tag - 1'b1 && u_output.current.desc.z == res_z[core_sel]
      && u_output.current.desc.kb == res_kb[core_sel]
      && u_output.current.desc.align_len == res_align_len[core_sel]);
  assign pipe_ok[4] = !u_output.data_valid
      || (res_valid[data_core] && res_tag[data_core] == expect_tag);

  // Invariants of the FIFO, the reserved space and the packet order
  assign fifo_ok[0] = 32'(fifo_count) <= FIFO_DEPTH;
  assign fifo_ok[1] = u_output.reserved == 4'(pipe_reserved);
  assign fifo_ok[2] = 32'(fifo_count) + 32'(u_output.reserved) <= FIFO_DEPTH;
  assign fifo_ok[3] = u_output.u_fifo.write_ptr == u_output.u_fifo.read_ptr + 3'(fifo_count);
  assign fifo_ok[4] = outstanding == lasts_before[FIFO_DEPTH] + TALLY_W'(pipe_last);
  assign fifo_ok[5] = packet_index == expect_tag[CW_INDEX_W-1:0] - outstanding[CW_INDEX_W-1:0];
  assign fifo_ok[6] = !u_output.pending || u_output.pending_info.user.cw_index == pending_index;
  assign fifo_ok[7] = !u_output.trim_valid || u_output.trim_info.user.cw_index == trim_index;
  assign fifo_ok[8] = !u_output.group_valid || u_output.group_info.user.cw_index == group_index;
  assign fifo_ok[9] = !u_output.data_valid || u_output.info.user.cw_index == data_index;
  assign fifo_ok[10] = !reading || u_output.current.desc.cw_index == read_index;

  for (genvar position = 0; position < FIFO_DEPTH; position++) begin : g_slot
    assign slot_ok[position] = !slot_valid[position]
        || slot_index[position] == packet_index + lasts_before[position][CW_INDEX_W-1:0];
  end

  // Invariant of the read rate
  assign rate_ok = !reading || (u_output.group_blocks >= 4'd4 && u_output.group_blocks <= 4'd8
      && u_output.blocks_left != '0
      && u_output.blocks_left <= (NB_W + 1)'(u_output.current.desc.kb));

  // Prove the invariants, or assume them at the start of the progress job
  if (!CHECK_PROGRESS) begin : g_invariants
    for (genvar index = 0; index < 5; index++) begin : g_pipe
      assert property (@(posedge clk) pipe_ok[index]);
    end
    if (CHECK_PACKETS) begin : g_packet_invariants
      for (genvar index = 0; index < 11; index++) begin : g_fifo
        assert property (@(posedge clk) fifo_ok[index]);
      end
      for (genvar position = 0; position < FIFO_DEPTH; position++) begin : g_slot
        assert property (@(posedge clk) slot_ok[position]);
      end
      assert property (@(posedge clk) rate_ok);
    end
  end else begin : g_start
    assume property (@(posedge clk) !at_start || ((&pipe_ok) && (&fifo_ok[3:0]) && rate_ok
        && wait_cycles == '0 && gap_cycles == '0 && step_cycles == '0 && step_ready == '0));
    if (CHECK_GAP) begin : g_gap_start
      assume property (@(posedge clk) !at_start || fifo_ok[4]);
    end
  end

  // One release at a time
  if (CHECK_RELEASE && !CHECK_PROGRESS) begin : g_release
    assert property (@(posedge clk) (res_release & (res_release - 1'b1)) == '0);
  end

  // Leave the unit's registers as they were after a stall cycle, so the progress jobs may skip it
  typedef struct packed {
    logic state;
    logic [TAG_W-1:0] next_tag;
    logic [CORE_W-1:0] core_sel;
    logic [NB_W-1:0] next_block;
    logic [NB_W:0] blocks_left;
    logic [3:0] group_blocks;
    logic [2:0] data_flags;
    logic [2:0] group_flags;
    logic [1:0] trim_flags;
    logic [AW_LEN_W-1:0] skip_left;
    logic [9:0] fill;
    logic pending;
    logic [3:0] reserved;
    logic [2:0] write_ptr;
    logic [2:0] read_ptr;
    logic [3:0] fifo_count;
    logic [FIFO_DEPTH-1:0] stored_last;
    logic [FIFO_DEPTH-1:0][CW_INDEX_W-1:0] stored_index;
    czf_cw_desc_t current_desc;
  } unit_state_t;

  unit_state_t unit_state;
  unit_state_t state_before;
  logic stalled_before = 1'b0;

  assign unit_state = '{
          state: u_output.state,
          next_tag: next_tag,
          core_sel: core_sel,
          next_block: u_output.next_block,
          blocks_left: u_output.blocks_left,
          group_blocks: 4'(u_output.group_blocks),
          data_flags: {u_output.data_valid, u_output.data_first, u_output.data_last},
          group_flags: {u_output.group_valid, u_output.group_first, u_output.group_last},
          trim_flags: {u_output.trim_valid, u_output.trim_last},
          skip_left: u_output.skip_left,
          fill: 10'(u_output.fill),
          pending: u_output.pending,
          reserved: 4'(u_output.reserved),
          write_ptr: 3'(u_output.u_fifo.write_ptr),
          read_ptr: 3'(u_output.u_fifo.read_ptr),
          fifo_count: 4'(fifo_count),
          stored_last: stored_last,
          stored_index: stored_index,
          current_desc: u_output.current.desc
      };

  always_ff @(posedge clk) begin
    stalled_before <= rst_n && stalled;
    state_before   <= unit_state;
  end

  if (CHECK_RELEASE && !CHECK_PROGRESS) begin : g_stall
    assert property (@(posedge clk) !rst_n || !stalled_before || unit_state == state_before);
  end

  // End a packet only for a released codeword, in release order
  if (CHECK_PACKETS && !CHECK_PROGRESS) begin : g_packets
    assert property (@(posedge clk) !packet_done || outstanding != '0);
    assert property (@(posedge clk) !m_axis_pay_tvalid
        || m_axis_pay_tuser.cw_index == packet_index);
  end

  // Release and finish packets within a bound while the stream is ready, and step on under
  // backpressure
  if (CHECK_PROGRESS && CHECK_WAIT) begin : g_wait
    assert property (@(posedge clk) 32'(wait_cycles) <= RELEASE_BOUND);
  end
  if (CHECK_PROGRESS && CHECK_STEPS) begin : g_steps
    assert property (@(posedge clk) 32'(step_cycles) <= STEP_BOUND);
    assert property (@(posedge clk) 32'(step_ready) <= STEP_READY_BOUND);
  end
  if (CHECK_PROGRESS && CHECK_GAP) begin : g_gap
    assert property (@(posedge clk) 32'(gap_cycles) <= PACKET_BOUND);
  end

  // Reach three packets, and a release from the second core while the first one waits
  cover property (@(posedge clk) rst_n && packet_index == 3'd3);
  cover property (@(posedge clk) rst_n && res_release[1] && res_valid[0] && expect_tag == '0);

endmodule
