// Transmit framer plan for short codewords

module czf_tx_short_plan
  import czf_pkg::*;
  import czf_tx_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type ctrl_t = czf_ctrl_t,
    parameter type plan_t = czf_tx_plan_t
) (
    input logic clk,
    input logic rst_n,

    input ctrl_t ctrl,

    input logic [SPAN_W-1:0] k_len,
    input logic [SPAN_W-1:0] n_len,

    input logic                  step,
    input logic [    SPAN_W-1:0] step_base,
    input logic [    SPAN_W-1:0] base,
    input logic [CW_INDEX_W-1:0] cw,
    input logic [     POS_W-1:0] start,

    output logic                   short_cw,
    output plan_t                  plan,
    output logic  [CW_INDEX_W-1:0] retired,
    output logic  [    SPAN_W-1:0] next_base
);

  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned SHORT_CWS = 3;

  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [POS_W-1:0] pos_t;

  // Codeword positions and their cuts against the beat, one entry per codeword
  typedef struct packed {
    span_t cw_start;
    span_t sys_end;
    span_t par_end;
    logic start_in_beat;
    logic sys_ends_in_beat;
    logic par_ends_in_beat;
    logic run_empty;
    logic aw_after_lo;
    logic aw_before_hi;
    pos_t run_lo;
    pos_t run_hi;
    pos_t run_len;
    pos_t aw_end;
    pos_t aw_len;
    pos_t pay_len;
    logic [AW_LEN_W-1:0] aw_base;
  } cw_place_t;

  function automatic cw_place_t place(input span_t cw_start, input span_t sys_end,
                                      input span_t par_end, input span_t aw_end);
    cw_place_t result;
    span_t run_lo;
    span_t run_hi;

    result = '0;
    result.cw_start = cw_start;
    result.sys_end = sys_end;
    result.par_end = par_end;
    result.start_in_beat = $signed(cw_start) < $signed(span_t'(LINE_W));
    result.sys_ends_in_beat = $signed(sys_end) > 0 && $signed(sys_end) <= $signed(span_t'(LINE_W));
    result.par_ends_in_beat = par_end <= span_t'(LINE_W);

    // Clip the systematic run to the beat
    run_lo = ($signed(cw_start) > 0) ? cw_start : '0;
    run_hi = ($signed(sys_end) < $signed(span_t'(LINE_W))) ? sys_end : span_t'(LINE_W);
    result.run_empty = $signed(run_hi) <= $signed(run_lo);
    result.run_lo = pos_t'(run_lo);
    result.run_hi = pos_t'(run_hi);
    result.run_len = pos_t'(run_hi - run_lo);

    // Clip the alignment word to the run
    result.aw_after_lo = $signed(aw_end) > $signed(run_lo);
    result.aw_before_hi = $signed(aw_end) < $signed(run_hi);
    result.aw_end = pos_t'(aw_end);
    result.aw_len = pos_t'(aw_end - run_lo);
    result.pay_len = pos_t'(run_hi - aw_end);
    result.aw_base = AW_LEN_W'(run_lo - cw_start);
    return result;
  endfunction

  // Place the three codewords of the next beat from its base and register the
  // cuts a cycle ahead. Adding, clipping and summing in the beat's own cycle
  // misses 1.875 ns at the slow corner.
  cw_place_t place_d[SHORT_CWS];
  cw_place_t place_q[SHORT_CWS];

  always_comb begin
    for (int i = 0; i < SHORT_CWS; i++) begin
      place_d[i] = place(
        step_base + span_t'(i) * n_len,
        step_base + span_t'(i) * n_len + k_len,
        step_base + span_t'(i + 1) * n_len,
        step_base + span_t'(i) * n_len + span_t'(ctrl.aw_len)
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_cw <= 1'b0;
      for (int i = 0; i < SHORT_CWS; i++) place_q[i] <= '0;
    end else begin
      short_cw <= (n_len <= span_t'(LINE_W));
      if (step) begin
        for (int i = 0; i < SHORT_CWS; i++) place_q[i] <= place_d[i];
      end
    end
  end

  // Plan the beat. Codeword 0 of the three is the oldest one whose parity has
  // not ended, starting at base from the beat start. The beat always goes on
  // into the next superframe, and the framer cuts it at the superframe start
  // when it stops or switches.
  logic [1:0] retired_count;

  always_comb begin
    pos_t run_hi[SHORT_CWS];
    pos_t pay_lo[SHORT_CWS];
    pos_t count[SHORT_CWS];
    logic [CW_INDEX_W-1:0] index[SHORT_CWS];
    logic included[SHORT_CWS];
    logic run_open[SHORT_CWS];
    logic ends_here[SHORT_CWS];
    int unsigned slot_index;

    for (int i = 0; i < SHORT_CWS; i++) index[i] = cw + CW_INDEX_W'(i);

    retired_count = '0;
    for (int i = 0; i < SHORT_CWS - 1; i++) begin
      if (place_q[i].par_ends_in_beat) retired_count = 2'(i + 1);
    end

    // Cut the systematic runs, the alignment word and the payload
    plan = '0;
    plan.short_cw = 1'b1;
    plan.has_sys = 1'b1;
    plan.sys_lo = start;
    plan.hi = pos_t'(LINE_W);
    plan.beat_end = 1'b1;
    slot_index = 0;
    for (int i = 0; i < SHORT_CWS; i++) begin
      included[i] = (i == 0 || place_q[i].start_in_beat);
      run_open[i] = included[i] && !place_q[i].run_empty;
      run_hi[i] = run_open[i] ? place_q[i].run_hi : place_q[i].run_lo;
      pay_lo[i] = place_q[i].run_lo;
      count[i] = run_open[i] ? place_q[i].run_len : '0;
      if (index[i] == '0) begin
        if (place_q[i].aw_after_lo) begin
          pay_lo[i] = (run_open[i] && place_q[i].aw_before_hi) ? place_q[i].aw_end : run_hi[i];
          count[i] = (run_open[i] && place_q[i].aw_before_hi) ? place_q[i].pay_len : '0;
          plan.aw_cnt = AW_LEN_W'(run_open[i] ? (place_q[i].aw_before_hi ? place_q[i].aw_len :
                                                  place_q[i].run_len) : '0);
        end
        plan.aw_lo   = place_q[i].run_lo;
        plan.aw_base = place_q[i].aw_base;
        if (included[i] && $signed(place_q[i].cw_start) >= $signed(span_t'({1'b0, start}))) begin
          plan.sf_start = 1'b1;
          plan.sf_offset = pos_t'(place_q[i].cw_start);
          plan.sf_cut = 1'b1;
          plan.cut_index = 2'(i);
          plan.cut_lo = pos_t'(place_q[i].cw_start);
        end
      end

      // List the codewords whose systematic run ends here
      ends_here[i] = included[i] && place_q[i].sys_ends_in_beat;
      if (ends_here[i] && slot_index < SHORT_ENDS) begin
        plan.end_valid[slot_index] = 1'b1;
        plan.end_start[slot_index] = SHORT_START_W'(place_q[i].cw_start);
        plan.end_pos[slot_index]   = pos_t'(place_q[i].sys_end);
        plan.end_index[slot_index] = 2'(i);
        slot_index++;
      end
    end

    plan.pay_lo = pay_lo[0];
    plan.sys_hi = run_hi[0];
    plan.run2_pay_lo = pay_lo[1];
    plan.run2_hi = run_hi[1];
    plan.run2_cum = count[0];
    plan.run3_pay_lo = pay_lo[2];
    plan.run3_hi = run_hi[2];
    plan.run3_cum = count[0] + count[1];
    plan.pay_cnt = count[0] + count[1] + count[2];
    plan.pay_first = plan.sf_cut ?
        ((plan.cut_index == 2'd0) ? '0 :
         (plan.cut_index == 2'd1) ? plan.run2_cum : plan.run3_cum) :
        plan.pay_cnt;
  end

  // Step to the oldest codeword left open
  assign retired   = CW_INDEX_W'(retired_count);
  assign next_base = place_q[retired_count].cw_start - span_t'(LINE_W);

  // Settings used by the receive side and the rest of the framer, and the base,
  // which only the assertions read
  logic unused_fields;
  assign unused_fields = ^{ctrl.tx_enable, ctrl.rx_enable, ctrl.aw_word, ctrl.tolerance,
                           ctrl.presync, ctrl.loss, base};

`ifndef SYNTHESIS
  // Registered positions follow the base
  span_t k_len_last;
  span_t n_len_last;

  always_ff @(posedge clk) begin
    k_len_last <= k_len;
    n_len_last <= n_len;
  end

  for (genvar i = 0; i < SHORT_CWS; i++) begin : g_place_check
    assert property (@(posedge clk) disable iff (!rst_n) short_cw |->
        place_q[i].cw_start == base + span_t'(i) * n_len_last &&
        place_q[i].sys_end == base + span_t'(i) * n_len_last + k_len_last &&
        place_q[i].par_end == base + span_t'(i + 1) * n_len_last)
    else $error("czf_tx_short_plan: codeword %0d placed away from the base", i);
  end
`endif

endmodule
