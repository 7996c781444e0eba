// Receive realigner

module czf_rx_align
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type beat_t = czf_rx_beat_t,
    localparam int unsigned DIST_W = $clog2(AW_MAX + 1),
    localparam int unsigned CW_BEATS_W = $clog2(CFG.NB_MAX * CFG.Z_MAX / CFG.LINE_W + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [  CW_BEATS_W-1:0] cw_beats,
    input logic [LINE_COUNT_W-1:0] last_count,
    input logic [    AW_LEN_W-1:0] aw_len,
    input logic [      AW_MAX-1:0] aw_word,
    input logic [      AW_MAX-1:0] aw_mask,

    input  logic                                    current_valid,
    input  logic [   CFG.LINE_W-1:0][CFG.LLR_W-1:0] current_llr,
    input  logic                                    current_deliver,
    input  logic                                    current_deferred,
    input  logic [LINE_OFFSET_W-1:0]                current_offset,
    input  logic [       DIST_W-1:0]                current_errors,
    input  logic                                    next_valid,
    input  logic [   CFG.LINE_W-1:0][CFG.LLR_W-1:0] next_llr,
    output logic                                    consume,

    output logic  out_valid,
    input  logic  out_ready,
    output beat_t out_beat,

    output logic                active,
    output logic                pending,
    output logic                superframe,
    output logic [AW_LEN_W-1:0] aw_errors
);

  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned LLR_W = CFG.LLR_W;
  localparam int unsigned END_W = LINE_OFFSET_W + 1;
  localparam logic [LLR_W-1:0] PIN_ZERO = LLR_W'(LLR_PIN);
  localparam logic [LLR_W-1:0] PIN_ONE = LLR_W'(-LLR_PIN);

  logic [LINE_OFFSET_W-1:0] offset;
  logic [END_W-1:0] end_offset;
  logic [CW_INDEX_W-1:0] cw_index;
  logic [CW_BEATS_W-1:0] beats_left;
  logic cw_first;
  logic [AW_LEN_W-1:0] start_errors;

  logic needs_next;
  logic fire;
  logic drop;
  logic load;
  logic cw_done;
  logic sf_done;
  logic [LINE_COUNT_W-1:0] count;
  logic [LINE_COUNT_W-1:0] first_count;
  logic [LINE_COUNT_W-1:0] next_count;
  logic [LINE_OFFSET_W-1:0] next_offset;
  logic [LINE_W-1:0][LLR_W-1:0] shifted;

  // Beat schedule
  assign count = (beats_left == CW_BEATS_W'(1)) ? last_count : LINE_COUNT_W'(LINE_W);
  assign first_count = (cw_beats == CW_BEATS_W'(1)) ? last_count : LINE_COUNT_W'(LINE_W);
  assign needs_next = end_offset[END_W-1] && (end_offset[END_W-2:0] != '0);
  assign cw_done = (beats_left == CW_BEATS_W'(1));
  assign sf_done = cw_done && (cw_index == CW_INDEX_W'(CW_PER_SF - 1));
  assign next_offset = end_offset[END_W-2:0];
  assign next_count = !cw_done
      ? ((beats_left == CW_BEATS_W'(2)) ? last_count : LINE_COUNT_W'(LINE_W))
      : first_count;

  // Handshake with the beat pipeline
  assign fire = active && current_valid && (next_valid || !needs_next) && out_ready
      && (!pending || current_deliver);
  assign load = !active && current_valid && current_deliver;
  assign drop = current_valid && !current_deferred && !current_deliver && (!active || pending);
  assign consume = (fire && end_offset[END_W-1]) || drop;

  // Delivery state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      pending <= 1'b0;
      offset <= '0;
      end_offset <= '0;
      cw_index <= '0;
      beats_left <= '0;
      cw_first <= 1'b0;
      superframe <= 1'b0;
      aw_errors <= '0;
      start_errors <= '0;
    end else begin
      superframe <= fire && sf_done;
      if (fire && pending) start_errors <= AW_LEN_W'(current_errors);
      if (fire && sf_done) aw_errors <= pending ? AW_LEN_W'(current_errors) : start_errors;

      if (load) begin
        active <= 1'b1;
        pending <= 1'b1;
        offset <= current_offset;
        end_offset <= END_W'(current_offset) + END_W'(first_count);
        cw_index <= '0;
        beats_left <= cw_beats;
        cw_first <= 1'b1;
      end else if (drop) begin
        active  <= 1'b0;
        pending <= 1'b0;
      end else if (fire) begin
        pending <= sf_done;
        offset <= next_offset;
        end_offset <= END_W'(next_offset) + END_W'(next_count);
        cw_first <= cw_done;
        if (cw_done) begin
          cw_index   <= cw_index + 1'b1;
          beats_left <= cw_beats;
        end else begin
          beats_left <= beats_left - 1'b1;
        end
      end else if (pending) begin
        // Reload the length while waiting, because a profile switch can change it
        beats_left <= cw_beats;
        end_offset <= END_W'(offset) + END_W'(first_count);
      end
    end
  end

  // Realign to the codeword start
  czf_rx_funnel #(
      .IN_N(2 * LINE_W),
      .OUT_N(LINE_W),
      .ELEM_W(LLR_W),
      .SHIFT_W(LINE_OFFSET_W)
  ) u_funnel (
      .data_in({next_llr, current_llr}),
      .shift(offset),
      .data_out(shifted)
  );

  // Pin the alignment bits and mark the codeword
  always_comb begin
    out_beat = '0;
    out_beat.llr = shifted;
    if (cw_first && (cw_index == '0)) begin
      for (int i = 0; i < AW_MAX; i++) begin
        if (aw_mask[i]) out_beat.llr[i] = aw_word[i] ? PIN_ONE : PIN_ZERO;
      end
    end
    out_beat.count = count;
    out_beat.cw_start = cw_first;
    out_beat.cw_last = cw_done;
    out_beat.cw_index = cw_index;
    out_beat.align_len = (cw_index == '0) ? aw_len : '0;
  end

  assign out_valid = fire;

`ifndef SYNTHESIS
  logic expect_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expect_start <= 1'b1;
    else if (fire) expect_start <= cw_done;
  end

  // Superframe boundaries agree with the lock check
  assert property (@(posedge clk) disable iff (!rst_n)
      active && pending && current_valid && current_deliver |-> current_offset == offset)
  else $error("czf_rx_align: superframe start differs from the checked position");

  // Codewords follow each other whole
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> out_beat.cw_start == expect_start)
  else $error("czf_rx_align: codeword started before the previous one ended");

  // A superframe ends only at the last beat of codeword 7
  assert property (@(posedge clk) disable iff (!rst_n)
      active && pending |-> cw_first && cw_index == '0);

  // Output never overruns its buffer
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> out_ready);
`endif

endmodule
