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
  localparam int unsigned ACC_W = 2 * LINE;
  localparam int unsigned FILL_W = $clog2(ACC_W + 1);
  localparam int unsigned FIFO_DEPTH = 6;
  localparam int unsigned TAG_W = CFG.TAG_W;

  typedef struct packed {
    logic [LINE-1:0] data;
    logic last;
    pay_user_t user;
    cw_event_t event_info;
  } beat_t;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_SETUP,
    OUT_READ,
    OUT_DRAIN
  } out_state_e;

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

  // Per-codeword geometry, computed in the setup cycle
  logic [Z_W-1:0] z;
  logic [NB_W-1:0] kb;
  logic [3:0] group_blocks;
  logic [7:0][GROUP_BITS_W-1:0] multiple;
  logic [LINE_OFFSET_W-1:0] payload_tail;
  logic [LINE_COUNT_W-1:0] last_bits;
  logic [ZMAX-1:0] z_mask;

  // Group position
  logic [NB_W-1:0] next_block;
  logic [NB_W:0] blocks_left;
  logic [3:0] issue_blocks;
  logic issue;
  logic last_issue;

  // Read pipeline: issue, data, assembled group
  logic data_valid;
  logic data_last;
  logic [LANE_W-1:0] data_rotate;
  logic [3:0] data_blocks;
  logic [CORE_W-1:0] data_core;
  logic group_valid;
  logic group_last;
  logic [GROUP_BITS_W-1:0] group_bits;
  logic [GROUP_W-1:0] group;
  logic [AW_LEN_W-1:0] skip_left;
  logic trim_valid;
  logic trim_last;
  logic [GROUP_BITS_W-1:0] trim_bits;
  logic [GROUP_W-1:0] trim;

  // Accumulator and output FIFO
  logic [ACC_W-1:0] acc;
  logic [FILL_W-1:0] fill;
  logic flush_pending;
  logic fifo_in_valid;
  logic fifo_in_ready;
  beat_t fifo_in;
  logic fifo_out_valid;
  beat_t fifo_out;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic [2:0] in_flight;
  logic room;

  pay_user_t user;
  cw_event_t event_info;

  // Codeword selection and group issue
  assign issue_blocks = (blocks_left > (NB_W + 1)'(group_blocks)) ? group_blocks : 4'(blocks_left);
  assign last_issue = (blocks_left <= (NB_W + 1)'(group_blocks));
  assign room = (32'(fifo_count) + 32'(in_flight) + 2) <= FIFO_DEPTH;
  assign issue = (state == OUT_READ) && room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= OUT_IDLE;
      next_tag <= '0;
      core_sel <= '0;
      next_block <= '0;
      blocks_left <= '0;
    end else begin
      case (state)
        OUT_IDLE: begin
          if (any_match) begin
            state <= OUT_SETUP;
            core_sel <= match_index;
          end
        end
        OUT_SETUP: begin
          state <= OUT_READ;
          next_block <= '0;
          blocks_left <= {1'b0, kb};
        end
        OUT_READ: begin
          if (issue) begin
            next_block  <= next_block + NB_W'(issue_blocks);
            blocks_left <= blocks_left - (NB_W + 1)'(issue_blocks);
            if (last_issue) state <= OUT_DRAIN;
          end
        end
        OUT_DRAIN: begin
          if (!data_valid && !group_valid && !trim_valid && !flush_pending) begin
            state <= OUT_IDLE;
            next_tag <= next_tag + 1'b1;
          end
        end
        default: state <= OUT_IDLE;
      endcase
    end
  end

  // Latch the chosen result and derive its geometry
  always_ff @(posedge clk) begin
    if (state == OUT_IDLE && any_match) current <= res[match_index];
  end

  assign z  = current.desc.z;
  assign kb = current.desc.kb;

  always_ff @(posedge clk) begin
    if (state == OUT_SETUP) begin
      for (int i = 0; i < 8; i++) begin
        multiple[i] <= GROUP_BITS_W'(i * 32'(z));
      end
      group_blocks <= 4'd1;
      for (int i = 2; i <= 8; i++) begin
        if (i <= int'(LANES) && (i * 32'(z)) <= GROUP_W) group_blocks <= 4'(i);
      end
      payload_tail <= LINE_OFFSET_W'(32'(kb) * 32'(z) - 32'(current.desc.align_len));
    end
  end

  for (genvar t = 0; t < ZMAX; t++) begin : g_mask
    assign z_mask[t] = (32'(t) < 32'(z));
  end

  assign last_bits = (payload_tail == '0) ? LINE_COUNT_W'(LINE) : LINE_COUNT_W'(payload_tail);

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
      for (int i = 0; i < 8; i++) begin
        if (i < int'(LANES) && 4'(i) < issue_blocks) begin
          obuf_rd[core_sel].enable[issue_block[i][LANE_W-1:0]]  = 1'b1;
          obuf_rd[core_sel].address[issue_block[i][LANE_W-1:0]] = issue_block[i][LANE_W+:WORD_W];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
      data_last  <= 1'b0;
    end else begin
      data_valid <= issue;
      data_last  <= issue && last_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      data_rotate <= next_block[LANE_W-1:0];
      data_blocks <= issue_blocks;
      data_core   <= core_sel;
    end
  end

  // Assemble the group: block i of the group lands at bit i*z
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
      if (4'(i) < data_blocks) begin
        assembled = assembled | (GROUP_W'(lane_data[lane]) << multiple[i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      group_last  <= 1'b0;
    end else begin
      group_valid <= data_valid;
      group_last  <= data_last;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      group <= assembled;
      group_bits <= (data_blocks == 4'd8) ? GROUP_BITS_W'(8 * 32'(z)) : multiple[data_blocks[2:0]];
    end
  end

  // Drop the alignment bits at the head of codeword 0
  logic [GROUP_BITS_W-1:0] drop;
  assign drop = (32'(skip_left) < 32'(group_bits)) ? GROUP_BITS_W'(skip_left) : group_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_valid <= 1'b0;
      trim_last  <= 1'b0;
      skip_left  <= '0;
    end else begin
      trim_valid <= group_valid;
      trim_last  <= group_last;
      if (state == OUT_SETUP) skip_left <= current.desc.align_len;
      else if (group_valid) skip_left <= skip_left - AW_LEN_W'(drop);
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      trim <= group >> drop;
      trim_bits <= group_bits - drop;
    end
  end

  // Append to the accumulator and cut 256-bit beats
  logic [ ACC_W-1:0] acc_next;
  logic [FILL_W-1:0] fill_next;

  assign acc_next = acc | (ACC_W'(trim) << fill);
  assign fill_next = fill + FILL_W'(trim_bits);

  assign user.last_bits = last_bits;
  assign user.corrected = 16'(current.corrected);
  assign user.iterations = current.iterations;
  assign user.uncorrectable = current.uncorrectable;
  assign user.cw_index = current.desc.cw_index;
  assign event_info.uncorrectable = current.uncorrectable;
  assign event_info.iterations = current.iterations;
  assign event_info.corrected = current.corrected;
  assign event_info.code_bits = CW_BITS_W'(32'(current.desc.nb) * 32'(z));

  always_comb begin
    fifo_in_valid = 1'b0;
    fifo_in = '0;
    fifo_in.user = user;
    fifo_in.event_info = event_info;
    if (flush_pending) begin
      fifo_in_valid = 1'b1;
      fifo_in.data  = acc[LINE-1:0];
      fifo_in.last  = 1'b1;
    end else if (trim_valid) begin
      if (32'(fill_next) > LINE || (32'(fill_next) == LINE && !trim_last)) begin
        fifo_in_valid = 1'b1;
        fifo_in.data  = acc_next[LINE-1:0];
      end else if (trim_last) begin
        fifo_in_valid = 1'b1;
        fifo_in.data  = acc_next[LINE-1:0];
        fifo_in.last  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= '0;
      fill <= '0;
      flush_pending <= 1'b0;
    end else if (flush_pending) begin
      acc <= '0;
      fill <= '0;
      flush_pending <= 1'b0;
    end else if (trim_valid) begin
      if (32'(fill_next) > LINE || (32'(fill_next) == LINE && !trim_last)) begin
        acc <= acc_next >> LINE;
        fill <= fill_next - FILL_W'(LINE);
        flush_pending <= trim_last;
      end else if (trim_last) begin
        acc  <= '0;
        fill <= '0;
      end else begin
        acc  <= acc_next;
        fill <= fill_next;
      end
    end
  end

  // Reads in flight towards the FIFO, so issue never overruns it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= in_flight + 3'(issue) - 3'(trim_valid);
  end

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
  assign m_axis_pay_tlast = fifo_out.last;
  assign m_axis_pay_tuser = fifo_out.user;
  assign cw_event_valid = fifo_out_valid && m_axis_pay_tready && fifo_out.last;
  assign cw_event = fifo_out.event_info;

  // Release the core once its last group has been read
  always_comb begin
    res_release = '0;
    if (data_valid && data_last) res_release[data_core] = 1'b1;
  end

`ifndef SYNTHESIS
  // FIFO never refuses a beat
  assert property (@(posedge clk) disable iff (!rst_n) fifo_in_valid |-> fifo_in_ready)
  else $error("czf_output: beat lost at a full FIFO");

  // Reads only from a core holding a result
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> res_valid[core_sel]);

  // The streamed result stays put
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == OUT_READ) |-> res[core_sel].desc.tag == next_tag);

  // Output holds while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_pay_tvalid && !m_axis_pay_tready |=> m_axis_pay_tvalid && $stable(
      m_axis_pay_tdata
  ) && $stable(
      m_axis_pay_tlast
  ));
`endif

endmodule
