// Receive delivery marks and alignment pinning

module czf_rx_align
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type beat_t = czf_rx_beat_t,
    localparam int unsigned DIST_W = $clog2(AW_MAX + 1),
    localparam int unsigned SF_BEATS_W = CW_BITS_W + $clog2(CW_PER_SF) - LINE_OFFSET_W + 1,
    localparam int unsigned PIN_W = CFG.LINE_W + AW_MAX - 1
) (
    input logic clk,
    input logic rst_n,

    input logic [   SF_BEATS_W-1:0] sf_beats,
    input logic [LINE_OFFSET_W-1:0] sf_rem,
    input logic [     AW_LEN_W-1:0] aw_len,

    input  logic                                    current_valid,
    input  logic [   CFG.LINE_W-1:0][CFG.LLR_W-1:0] current_llr,
    input  logic                                    current_check,
    input  logic                                    current_deliver,
    input  logic                                    current_deferred,
    input  logic [LINE_OFFSET_W-1:0]                current_offset,
    input  logic [       DIST_W-1:0]                current_errors,
    input  logic [        PIN_W-1:0]                current_pin_mask,
    input  logic [        PIN_W-1:0]                current_pin_word,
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
  localparam int unsigned CARRY_W = AW_MAX - 1;
  localparam logic [LLR_W-1:0] PIN_ZERO = LLR_W'(LLR_PIN);
  localparam logic [LLR_W-1:0] PIN_ONE = LLR_W'(-LLR_PIN);

  logic [CARRY_W-1:0] carry_mask;
  logic [CARRY_W-1:0] carry_word;
  logic [SF_BEATS_W-1:0] sf_count;
  logic [AW_LEN_W-1:0] start_errors;

  logic starting;
  logic continuing;
  logic plain;
  logic ending;
  logic drop;
  logic head;
  logic fire;
  logic sf_last;
  logic [LINE_OFFSET_W:0] end_sum;
  logic [SF_BEATS_W-1:0] start_count;
  logic [LINE_W-1:0] pin_mask;
  logic [LINE_W-1:0] pin_word;

  // Classify the beat at the output stage
  assign starting = current_valid && current_deliver && (!active || pending);
  assign continuing = current_valid && active && !pending && current_check && current_deliver;
  assign plain = current_valid && active && !pending && !current_check;
  assign ending = current_valid && active && !pending && current_check && !current_deliver;
  assign drop = current_valid && !current_deliver && !current_deferred && (!active || pending);
  assign head = ending && (current_offset != '0);

  // Hand the beat on, and keep a parked boundary beat for its decision
  assign fire = (starting || continuing || plain || head) && out_ready;
  assign consume = (fire && !(ending && current_deferred)) || drop
      || (ending && !head && !current_deferred);

  // Beats after the start beat up to the one that holds the superframe's last LLR
  assign end_sum = {1'b0, current_offset} + {1'b0, sf_rem};
  assign start_count = sf_beats + SF_BEATS_W'(end_sum > (LINE_OFFSET_W + 1)'(LINE_W))
      - SF_BEATS_W'(end_sum == '0);
  assign sf_last = (sf_count == SF_BEATS_W'(1));

  // Delivery state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      pending <= 1'b0;
      carry_mask <= '0;
      carry_word <= '0;
      sf_count <= '0;
      start_errors <= '0;
      superframe <= 1'b0;
      aw_errors <= '0;
    end else begin
      superframe <= fire && !starting && sf_last;
      if (fire && !starting && sf_last) aw_errors <= start_errors;
      if (fire) begin
        carry_mask <= '0;
        carry_word <= '0;
        sf_count   <= sf_count - 1'b1;
      end

      if (fire && (starting || continuing)) begin
        active <= 1'b1;
        pending <= 1'b0;
        carry_mask <= current_pin_mask[PIN_W-1:LINE_W];
        carry_word <= current_pin_word[PIN_W-1:LINE_W];
        sf_count <= start_count;
        start_errors <= AW_LEN_W'(current_errors);
      end else if (ending && current_deferred && (fire || !head)) begin
        pending <= 1'b1;
      end else if ((ending && !current_deferred && (fire || !head)) || drop) begin
        active  <= 1'b0;
        pending <= 1'b0;
      end
    end
  end

  // Pin the alignment positions of each delivered superframe
  always_comb begin
    pin_mask = '0;
    pin_word = '0;
    pin_mask[CARRY_W-1:0] = carry_mask;
    pin_word[CARRY_W-1:0] = carry_word;
    if (starting || continuing) begin
      pin_mask = pin_mask | current_pin_mask[LINE_W-1:0];
      pin_word = pin_word | current_pin_word[LINE_W-1:0];
    end
  end

  always_comb begin
    out_beat = '0;
    for (int i = 0; i < LINE_W; i++) begin
      out_beat.llr[i] = pin_mask[i] ? (pin_word[i] ? PIN_ONE : PIN_ZERO) : current_llr[i];
    end
    out_beat.cw_start = starting;
    out_beat.cw_last  = ending;
    if (starting) out_beat.count = LINE_COUNT_W'(LINE_W) - LINE_COUNT_W'(current_offset);
    else if (ending) out_beat.count = LINE_COUNT_W'(current_offset);
    else out_beat.count = LINE_COUNT_W'(LINE_W);
    out_beat.align_len = starting ? aw_len : '0;
  end

  assign out_valid = fire;

`ifndef SYNTHESIS
  // Only a check beat decides delivery
  assert property (@(posedge clk) disable iff (!rst_n)
      current_valid && (current_deliver || current_deferred) |-> current_check)
  else $error("czf_rx_align: delivery decision on a beat without a check");

  // A parked boundary arrives only in a run
  assert property (@(posedge clk) disable iff (!rst_n) current_valid && current_deferred |-> active)
  else $error("czf_rx_align: parked boundary outside a run");

  // Superframes end where the next check falls
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && (continuing || ending) && (current_offset != '0) |-> sf_last)
  else $error("czf_rx_align: superframe end differs from the checked position");
  assert property (@(posedge clk) disable iff (!rst_n) fire && plain |-> sf_count != '0)
  else $error("czf_rx_align: run went past a superframe end without a check");

  // Pins of one superframe are done before the next starts
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && (starting || continuing) |-> carry_mask == '0)
  else $error("czf_rx_align: alignment pins of two superframes overlap");

  // Output never overruns its buffer
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> out_ready);
`endif

endmodule
