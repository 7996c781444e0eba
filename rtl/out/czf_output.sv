// In-order payload output

module czf_output
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type result_t = czf_cw_result_t,
    parameter type obuf_rd_t = czf_obuf_rd_t,
    parameter type obuf_data_t = czf_obuf_data_t,
    parameter type pay_user_t = czf_pay_user_t,
    parameter type cw_event_t = czf_cw_event_t
) (
    input logic clk,
    input logic rst_n,

    input  logic       [CFG.NUM_CORES-1:0] res_valid,
    input  result_t    [CFG.NUM_CORES-1:0] res,
    output logic       [CFG.NUM_CORES-1:0] res_release,
    output obuf_rd_t   [CFG.NUM_CORES-1:0] obuf_rd,
    input  obuf_data_t [CFG.NUM_CORES-1:0] obuf_data,

    output logic                       m_axis_pay_tvalid,
    input  logic                       m_axis_pay_tready,
    output logic      [CFG.LINE_W-1:0] m_axis_pay_tdata,
    output logic                       m_axis_pay_tlast,
    output pay_user_t                  m_axis_pay_tuser,

    output logic      cw_event_valid,
    output cw_event_t cw_event
);

  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned CORE_W = (CORES > 1) ? $clog2(CORES) : 1;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned LINE = CFG.LINE_W;
  localparam int unsigned ZMAX = CFG.Z_MAX;
  localparam int unsigned GROUP_W = (ZMAX > LINE) ? ZMAX : LINE;
  localparam int unsigned GROUP_BITS_W = $clog2(GROUP_W + 1);
  localparam int unsigned GROUP_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned ACC_W = 2 * LINE;
  localparam int unsigned FILL_W = $clog2(ACC_W + 1);
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned TAG_W = CFG.TAG_W;

  typedef logic [GROUP_COUNT_W-1:0] blocks_t;

  typedef struct packed {
    pay_user_t user;
    cw_event_t event_info;
  } info_t;

  typedef struct packed {
    logic [LINE-1:0] data;
    logic last;
    info_t info;
  } beat_t;

  typedef enum logic {
    OUT_LOAD,
    OUT_READ
  } out_state_e;

  // Blocks per read group, as many whole blocks as fit in one group
  function automatic blocks_t group_size(input logic [Z_W-1:0] z);
    blocks_t size;
    size = blocks_t'(1);
    for (int count = 2; count <= int'(LANES); count++) begin
      if (32'(z) <= GROUP_W / count) size = blocks_t'(count);
    end
    return size;
  endfunction

  out_state_e state;
  logic [TAG_W-1:0] next_tag;
  logic [CORE_W-1:0] core_sel;
  result_t current;

  // Match the next tag against every waiting result
  logic [CORES-1:0] match;
  logic any_match;
  logic [CORE_W-1:0] match_index;

  for (genvar core = 0; core < CORES; core++) begin : g_match
    assign match[core] = res_valid[core] && (res[core].desc.tag == next_tag);
  end

  always_comb begin
    any_match   = 1'b0;
    match_index = '0;
    for (int core = CORES - 1; core >= 0; core--) begin
      if (match[core]) begin
        any_match   = 1'b1;
        match_index = CORE_W'(core);
      end
    end
  end

  // Issue read groups of the codeword being loaded
  logic [NB_W-1:0] next_block;
  logic [NB_W:0] blocks_left;
  blocks_t group_blocks;
  blocks_t issue_blocks;
  logic issue;
  logic last_issue;
  logic room;

  assign issue_blocks = (blocks_left > (NB_W + 1)'(group_blocks)) ? group_blocks
                                                                  : blocks_t'(blocks_left);
  assign last_issue = (blocks_left <= (NB_W + 1)'(group_blocks));

  // The last group waits for the core's final check, whose outcome goes out with tlast
  assign issue = (state == OUT_READ) && room && (!last_issue || res[core_sel].checked);

  // Load the next result when idle or while the last group of the current one
  // is read, so codewords follow each other without a gap
  logic load;

  assign load = any_match && ((state == OUT_LOAD) || (issue && last_issue));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= OUT_LOAD;
      next_tag <= '0;
      core_sel <= '0;
      next_block <= '0;
      blocks_left <= '0;
      group_blocks <= blocks_t'(1);
    end else if (load) begin
      state <= OUT_READ;
      next_tag <= next_tag + 1'b1;
      core_sel <= match_index;
      next_block <= '0;
      blocks_left <= {1'b0, res[match_index].desc.kb};
      group_blocks <= group_size(res[match_index].desc.z);
    end else if (issue) begin
      next_block  <= next_block + NB_W'(issue_blocks);
      blocks_left <= blocks_left - (NB_W + 1)'(issue_blocks);
      if (last_issue) state <= OUT_LOAD;
    end
  end

  always_ff @(posedge clk) begin
    if (load) current <= res[match_index];
  end

  // The check outcome is taken from the core at the last read instead
  logic unused_status;
  assign unused_status = current.checked ^ current.uncorrectable;

  // Derive the codeword's geometry and status one cycle after the load. A read
  // group meets these registers in its data stage, when they still belong to
  // its own codeword, and carries what later stages need.
  logic [LANES:0][GROUP_BITS_W-1:0] multiple;
  logic [ZMAX-1:0] z_mask;
  logic [LINE_OFFSET_W-1:0] payload_tail;
  logic [AW_LEN_W-1:0] align_len;
  info_t info;

  assign payload_tail = LINE_OFFSET_W'(32'(current.desc.kb) * 32'(current.desc.z) -
                                       32'(current.desc.align_len));

  always_ff @(posedge clk) begin
    for (int i = 0; i <= int'(LANES); i++) begin
      multiple[i] <= GROUP_BITS_W'(i * 32'(current.desc.z));
    end
    for (int t = 0; t < int'(ZMAX); t++) z_mask[t] <= (32'(t) < 32'(current.desc.z));
    align_len <= current.desc.align_len;
    info.user.last_bits <= (payload_tail == '0) ? LINE_COUNT_W'(LINE) : LINE_COUNT_W'(payload_tail);
    info.user.corrected <= 16'(current.corrected);
    info.user.iterations <= current.iterations;
    info.user.uncorrectable <= 1'b0;
    info.user.cw_index <= current.desc.cw_index;
    info.event_info.uncorrectable <= 1'b0;
    info.event_info.iterations <= current.iterations;
    info.event_info.corrected <= current.corrected;
    info.event_info.code_bits <= CW_BITS_W'(32'(current.desc.nb) * 32'(current.desc.z));
  end

  // Read requests, one block per lane
  logic [LANES-1:0][NB_W-1:0] issue_block;

  for (genvar i = 0; i < LANES; i++) begin : g_issue_block
    assign issue_block[i] = next_block + NB_W'(i);
  end

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      obuf_rd[core] = '0;
    end
    if (issue) begin
      for (int i = 0; i < int'(LANES); i++) begin
        if (blocks_t'(i) < issue_blocks) begin
          obuf_rd[core_sel].enable[issue_block[i][LANE_W-1:0]]  = 1'b1;
          obuf_rd[core_sel].address[issue_block[i][LANE_W-1:0]] = issue_block[i][LANE_W+:WORD_W];
        end
      end
    end
  end

  // Stage D: output buffer data arrives
  logic data_valid;
  logic data_first;
  logic data_last;
  logic [LANE_W-1:0] data_rotate;
  blocks_t data_blocks;
  logic [CORE_W-1:0] data_core;
  logic data_uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
      data_first <= 1'b0;
      data_last  <= 1'b0;
    end else begin
      data_valid <= issue;
      data_first <= issue && (next_block == '0);
      data_last  <= issue && last_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      data_rotate <= next_block[LANE_W-1:0];
      data_blocks <= issue_blocks;
      data_core <= core_sel;
      data_uncorrectable <= last_issue && res[core_sel].uncorrectable;
    end
  end

  // Assemble the group, block i of the group at bit i*z
  logic [GROUP_W-1:0] assembled;
  logic [LANES-1:0][ZMAX-1:0] lane_data;

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      lane_data[lane] = obuf_data[data_core][lane] & z_mask;
    end
    assembled = '0;
    for (int i = 0; i < int'(LANES); i++) begin
      logic [LANE_W-1:0] lane;
      lane = data_rotate + LANE_W'(i);
      if (blocks_t'(i) < data_blocks) begin
        assembled = assembled | (GROUP_W'(lane_data[lane]) << multiple[i]);
      end
    end
  end

  // Stage G: assembled group
  logic group_valid;
  logic group_first;
  logic group_last;
  logic [GROUP_BITS_W-1:0] group_bits;
  logic [GROUP_W-1:0] group;
  logic [AW_LEN_W-1:0] group_align;
  info_t group_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      group_first <= 1'b0;
      group_last  <= 1'b0;
    end else begin
      group_valid <= data_valid;
      group_first <= data_first;
      group_last  <= data_last;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      group <= assembled;
      group_bits <= multiple[data_blocks];
      group_align <= align_len;
      group_info <= info;
      group_info.user.uncorrectable <= data_uncorrectable;
      group_info.event_info.uncorrectable <= data_uncorrectable;
    end
  end

  // Drop the alignment bits at the head of codeword 0
  logic [AW_LEN_W-1:0] skip_left;
  logic [AW_LEN_W-1:0] skip;
  logic [GROUP_BITS_W-1:0] drop;

  assign skip = group_first ? group_align : skip_left;
  assign drop = (32'(skip) < 32'(group_bits)) ? GROUP_BITS_W'(skip) : group_bits;

  // Stage T: trimmed group
  logic trim_valid;
  logic trim_last;
  logic [GROUP_BITS_W-1:0] trim_bits;
  logic [GROUP_W-1:0] trim;
  info_t trim_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_valid <= 1'b0;
      trim_last  <= 1'b0;
      skip_left  <= '0;
    end else begin
      trim_valid <= group_valid;
      trim_last  <= group_last;
      if (group_valid) skip_left <= skip - AW_LEN_W'(drop);
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      trim <= group >> drop;
      trim_bits <= group_bits - drop;
      trim_info <= group_info;
    end
  end

  // Append to the accumulator and cut 256-bit beats. A codeword's final beat
  // that cannot go out with its last group waits one cycle in the accumulator,
  // while the next codeword's first group is taken in without a beat of its own.
  logic [ACC_W-1:0] acc;
  logic [FILL_W-1:0] fill;
  logic pending;
  info_t pending_info;
  logic [ACC_W-1:0] acc_next;
  logic [FILL_W-1:0] fill_next;
  logic overflow;
  logic fifo_in_valid;
  logic fifo_in_ready;
  beat_t fifo_in;

  assign acc_next  = acc | (ACC_W'(trim) << fill);
  assign fill_next = fill + FILL_W'(trim_bits);
  assign overflow  = (32'(fill_next) > LINE) || (32'(fill_next) == LINE && !trim_last);

  always_comb begin
    fifo_in_valid = 1'b0;
    fifo_in = '0;
    fifo_in.info = trim_info;
    if (pending) begin
      fifo_in_valid = 1'b1;
      fifo_in.data  = acc[LINE-1:0];
      fifo_in.last  = 1'b1;
      fifo_in.info  = pending_info;
    end else if (trim_valid && (overflow || trim_last)) begin
      fifo_in_valid = 1'b1;
      fifo_in.data = acc_next[LINE-1:0];
      fifo_in.last = !overflow;
      fifo_in.info.user.uncorrectable = trim_info.user.uncorrectable && !overflow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= '0;
      fill <= '0;
      pending <= 1'b0;
    end else if (pending) begin
      acc <= trim_valid ? ACC_W'(trim) : '0;
      fill <= trim_valid ? FILL_W'(trim_bits) : '0;
      pending <= trim_valid && trim_last;
    end else if (trim_valid) begin
      if (overflow) begin
        acc <= acc_next >> LINE;
        fill <= fill_next - FILL_W'(LINE);
        pending <= trim_last;
      end else if (trim_last) begin
        acc  <= '0;
        fill <= '0;
      end else begin
        acc  <= acc_next;
        fill <= fill_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trim_valid && trim_last) pending_info <= trim_info;
  end

  // Reserve FIFO space at issue, two beats for a codeword's last group
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [FIFO_COUNT_W-1:0] reserved;
  logic [FIFO_COUNT_W-1:0] reserve_add;
  logic [FIFO_COUNT_W-1:0] reserve_sub;

  assign room = (32'(fifo_count) + 32'(reserved) + 2) <= FIFO_DEPTH;
  assign reserve_add = issue ? (last_issue ? FIFO_COUNT_W'(2) : FIFO_COUNT_W'(1)) : '0;
  assign reserve_sub = FIFO_COUNT_W'(trim_valid) + FIFO_COUNT_W'(trim_valid && trim_last &&
      !pending && !overflow) + FIFO_COUNT_W'(pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reserved <= '0;
    else reserved <= reserved + reserve_add - reserve_sub;
  end

  logic  fifo_out_valid;
  beat_t fifo_out;

  czf_fifo #(
      .data_t(beat_t),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fifo_in_valid),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(m_axis_pay_tready),
      .out_data(fifo_out),
      .count(fifo_count)
  );

  assign m_axis_pay_tvalid = fifo_out_valid;
  assign m_axis_pay_tdata = fifo_out.data;
  // Hold tlast low between packets, because the FIFO slots are not reset
  assign m_axis_pay_tlast = fifo_out_valid && fifo_out.last;
  assign m_axis_pay_tuser = fifo_out.info.user;
  assign cw_event_valid = fifo_out_valid && m_axis_pay_tready && fifo_out.last;
  assign cw_event = fifo_out.info.event_info;

  // Release the core once its last group has been read
  always_comb begin
    res_release = '0;
    if (data_valid && data_last) res_release[data_core] = 1'b1;
  end

`ifndef SYNTHESIS
  // FIFO never refuses a beat
  assert property (@(posedge clk) disable iff (!rst_n) fifo_in_valid |-> fifo_in_ready)
  else $error("czf_output: beat lost at a full FIFO");
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_count) + 32'(reserved) <= FIFO_DEPTH)
  else $error("czf_output: FIFO space reserved twice");

  // A waiting final beat never holds more than one beat
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> 32'(fill) <= LINE)
  else $error("czf_output: final beat overfull");

  // Last read only after the final check
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && last_issue |-> res[core_sel].checked)
  else $error("czf_output: last group read before the final check");

  // Uncorrectable only on a last beat
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_pay_tvalid && m_axis_pay_tuser.uncorrectable |-> m_axis_pay_tlast)
  else $error("czf_output: uncorrectable set on a beat other than the last");

  // Reads only from the core holding the loaded result
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> res_valid[core_sel] && (res[core_sel].desc.tag == current.desc.tag))
  else $error("czf_output: read from a core without the loaded result");

  // Output holds while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_pay_tvalid && !m_axis_pay_tready |=> m_axis_pay_tvalid && $stable(
      m_axis_pay_tdata
  ) && $stable(
      m_axis_pay_tlast
  ) && $stable(
      m_axis_pay_tuser
  ));
`endif

endmodule
