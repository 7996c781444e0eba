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
    input logic  hold,

    input logic [SPAN_W-1:0] k_len,
    input logic [SPAN_W-1:0] n_len,

    input logic [    SPAN_W-1:0] base,
    input logic [CW_INDEX_W-1:0] cw,
    input logic [     POS_W-1:0] start,

    output logic                   short_cw,
    output plan_t                  plan,
    output logic                   stop,
    output logic  [    SPAN_W-1:0] hi,
    output logic  [CW_INDEX_W-1:0] retired,
    output logic  [    SPAN_W-1:0] next_base
);

  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned CW_LAST = CW_PER_SF - 1;
  localparam int unsigned SHORT_CWS = 3;

  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [POS_W-1:0] pos_t;

  // Keep the offsets of the three codewords' starts, systematic ends, parity
  // ends and alignment word ends from the first one's start
  span_t short_start_off[SHORT_CWS];
  span_t short_sys_off[SHORT_CWS];
  span_t short_par_off[SHORT_CWS];
  span_t short_aw_off[SHORT_CWS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_cw <= 1'b0;
      for (int i = 0; i < SHORT_CWS; i++) begin
        short_start_off[i] <= '0;
        short_sys_off[i] <= '0;
        short_par_off[i] <= '0;
        short_aw_off[i] <= '0;
      end
    end else begin
      short_cw <= (n_len <= span_t'(LINE_W));
      for (int i = 0; i < SHORT_CWS; i++) begin
        short_start_off[i] <= span_t'(i) * n_len;
        short_sys_off[i] <= span_t'(i) * n_len + k_len;
        short_par_off[i] <= span_t'(i + 1) * n_len;
        short_aw_off[i] <= span_t'(i) * n_len + span_t'(ctrl.aw_len);
      end
    end
  end

  // Plan the beat. Codeword 0 of the three is the oldest one whose parity has
  // not ended, starting at base from the beat start.
  logic go_on;
  logic [1:0] stop_index;
  logic [1:0] retired_count;

  always_comb begin
    span_t cw_start[SHORT_CWS];
    span_t sys_end[SHORT_CWS];
    span_t par_end[SHORT_CWS];
    span_t aw_end[SHORT_CWS];
    span_t run_lo[SHORT_CWS];
    span_t run_hi[SHORT_CWS];
    span_t pay_lo[SHORT_CWS];
    span_t count[SHORT_CWS];
    logic [CW_INDEX_W-1:0] index[SHORT_CWS];
    logic included[SHORT_CWS];
    logic ends_here[SHORT_CWS];
    int unsigned slot_index;

    // Place the three codewords
    go_on = ctrl.tx_enable && !hold;
    for (int i = 0; i < SHORT_CWS; i++) begin
      cw_start[i] = base + short_start_off[i];
      sys_end[i] = base + short_sys_off[i];
      par_end[i] = base + short_par_off[i];
      aw_end[i] = base + short_aw_off[i];
      index[i] = cw + CW_INDEX_W'(i);
    end

    // Stop after codeword 7 when its parity ends in this beat
    stop = 1'b0;
    stop_index = '0;
    for (int i = SHORT_CWS - 2; i >= 0; i--) begin
      if (index[i] == CW_INDEX_W'(CW_LAST) && par_end[i] <= span_t'(LINE_W) && !go_on) begin
        stop = 1'b1;
        stop_index = 2'(i);
      end
    end
    hi = stop ? par_end[stop_index] : span_t'(LINE_W);

    retired_count = '0;
    for (int i = 0; i < SHORT_CWS - 1; i++) begin
      if (par_end[i] <= span_t'(LINE_W)) retired_count = 2'(i + 1);
    end

    // Cut the systematic runs, the alignment word and the payload
    plan = '0;
    plan.short_cw = 1'b1;
    plan.has_sys = 1'b1;
    plan.sys_lo = start;
    plan.hi = pos_t'(hi);
    slot_index = 0;
    for (int i = 0; i < SHORT_CWS; i++) begin
      included[i] = (i == 0 || $signed(cw_start[i]) < $signed(span_t'(LINE_W))) &&
          !(stop && 2'(i) > stop_index);
      run_lo[i] = ($signed(cw_start[i]) > 0) ? cw_start[i] : '0;
      run_hi[i] = ($signed(sys_end[i]) < $signed(span_t'(LINE_W))) ? sys_end[i] : span_t'(LINE_W);
      if (!included[i] || $signed(run_hi[i]) <= $signed(run_lo[i])) run_hi[i] = run_lo[i];
      pay_lo[i] = run_lo[i];
      if (index[i] == '0) begin
        if ($signed(aw_end[i]) > $signed(run_lo[i])) begin
          pay_lo[i] = ($signed(aw_end[i]) < $signed(run_hi[i])) ? aw_end[i] : run_hi[i];
        end
        plan.aw_lo   = pos_t'(run_lo[i]);
        plan.aw_cnt  = AW_LEN_W'(pay_lo[i] - run_lo[i]);
        plan.aw_base = AW_LEN_W'(run_lo[i] - cw_start[i]);
        if (included[i] && $signed(cw_start[i]) >= $signed(span_t'({1'b0, start}))) begin
          plan.sf_start = 1'b1;
          plan.sf_offset = pos_t'(cw_start[i]);
          plan.sf_cut = 1'b1;
          plan.cut_index = 2'(i);
          plan.cut_lo = pos_t'(cw_start[i]);
        end
      end
      count[i] = run_hi[i] - pay_lo[i];

      // List the codewords whose systematic run ends here
      ends_here[i] = included[i] && $signed(sys_end[i]) > 0 &&
          $signed(sys_end[i]) <= $signed(span_t'(LINE_W));
      if (ends_here[i] && slot_index < SHORT_ENDS) begin
        plan.end_valid[slot_index] = 1'b1;
        plan.end_start[slot_index] = SHORT_START_W'(cw_start[i]);
        plan.end_pos[slot_index]   = pos_t'(sys_end[i]);
        plan.end_index[slot_index] = 2'(i);
        slot_index++;
      end
    end

    plan.pay_lo = pos_t'(pay_lo[0]);
    plan.sys_hi = pos_t'(run_hi[0]);
    plan.run2_pay_lo = pos_t'(pay_lo[1]);
    plan.run2_hi = pos_t'(run_hi[1]);
    plan.run2_cum = pos_t'(count[0]);
    plan.run3_pay_lo = pos_t'(pay_lo[2]);
    plan.run3_hi = pos_t'(run_hi[2]);
    plan.run3_cum = pos_t'(count[0] + count[1]);
    plan.pay_cnt = pos_t'(count[0] + count[1] + count[2]);
    plan.pay_first = plan.sf_cut ?
        ((plan.cut_index == 2'd0) ? '0 :
         (plan.cut_index == 2'd1) ? plan.run2_cum : plan.run3_cum) :
        plan.pay_cnt;
    plan.beat_end = !stop || hi == span_t'(LINE_W) || !ctrl.tx_enable;
    plan.stop = stop && !ctrl.tx_enable;
  end

  // Step to the oldest codeword left open
  assign retired   = CW_INDEX_W'(retired_count);
  assign next_base = base + short_start_off[retired_count] - span_t'(LINE_W);

  // Settings used by the receive side and the long plan only
  logic unused_fields;
  assign unused_fields = ^{ctrl.rx_enable, ctrl.aw_word, ctrl.tolerance, ctrl.presync, ctrl.loss};

endmodule
