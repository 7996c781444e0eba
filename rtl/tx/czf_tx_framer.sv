// Transmit framer

module czf_tx_framer
  import czf_pkg::*;
  import czf_tx_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type ctrl_t = czf_ctrl_t,
    parameter type hdr_t = czf_code_hdr_t,
    parameter type slot_t = czf_tx_slot_t,
    parameter type plan_t = czf_tx_plan_t
) (
    input logic clk,
    input logic rst_n,

    input ctrl_t ctrl,
    input hdr_t  hdr,
    input logic  hold,

    output logic seq_idle,
    output logic seq_held,
    output logic busy,

    input  logic                  s_axis_txp_tvalid,
    output logic                  s_axis_txp_tready,
    input  logic [CFG.LINE_W-1:0] s_axis_txp_tdata,

    output logic  slot_valid,
    input  logic  slot_ready,
    output slot_t slot
);

  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned WIN_W = 2 * LINE_W;
  localparam int unsigned PAY_EXT_W = WIN_W + LINE_W;
  localparam int unsigned AMT_W = $clog2(PAY_EXT_W);
  localparam int unsigned CW_LAST = CW_PER_SF - 1;

  typedef logic [LINE_W-1:0] beat_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [POS_W-1:0] pos_t;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_SYS,
    SEQ_PAR,
    SEQ_HELD,
    SEQ_FLUSH
  } seq_e;

  function automatic beat_t range_mask(input pos_t lo, input pos_t hi);
    beat_t ones;
    ones = '1;
    return (ones << lo) & ~(ones << hi);
  endfunction

  // Code lengths of the active profile
  span_t k_len;
  span_t n_len;
  span_t join_min;

  // Two runs may share a piece only when the second run, with the next beat,
  // has at most one whole block per encoder unit (a lane holds four blocks up
  // to Z_MAX/4 and two up to Z_MAX/2). That holds when it starts at
  // 2*LINE_W + 1 - (UNITS + 1)*Z or later.
  logic [7:0] join_units;

  assign join_units = (32'(hdr.z) <= CFG.Z_MAX / 4) ? 8'(4 * CFG.LANES + 1) :
      (32'(hdr.z) <= CFG.Z_MAX / 2) ? 8'(2 * CFG.LANES + 1) : 8'(CFG.LANES + 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_len <= '0;
      n_len <= '0;
      join_min <= '0;
    end else begin
      join_min <= span_t'(2 * LINE_W + 1) - span_t'(join_units) * span_t'(hdr.z);
      k_len <= span_t'(hdr.kb) * span_t'(hdr.z);
      n_len <= span_t'(hdr.nb) * span_t'(hdr.z);
    end
  end

  // Sequencer state
  seq_e mode_q;
  seq_e mode_d;
  logic [CW_INDEX_W-1:0] cw_q;
  logic [CW_INDEX_W-1:0] cw_d;
  pos_t start_q;
  pos_t start_d;
  span_t sys_end_q;
  span_t sys_end_d;
  span_t par_end_q;
  span_t par_end_d;
  logic prefix_q;
  logic prefix_d;
  logic first_q;
  logic first_d;
  logic [AW_LEN_W-1:0] aw_left_q;
  logic [AW_LEN_W-1:0] aw_left_d;
  span_t base_q;
  span_t base_d;

  plan_t plan_d;
  plan_t plan_q;
  logic plan_emit;
  logic plan_v;
  logic plan_take;
  logic seq_step;
  logic cancel;
  logic cancel_stop;
  logic cancel_emit;
  pos_t cancel_start;
  plan_t cancel_plan;

  logic cw_done;
  logic same_beat;
  pos_t next_start;
  pos_t sys_len;
  pos_t run2_len;
  logic join_here;
  logic [AW_LEN_W-1:0] aw_next;
  logic [AW_LEN_W-1:0] aw_run2;

  // Plan a whole beat of a short profile
  logic short_q;
  span_t short_next_base;
  logic [CW_INDEX_W-1:0] short_retired;
  plan_t short_plan;

  czf_tx_short_plan #(
      .CFG(CFG),
      .ctrl_t(ctrl_t),
      .plan_t(plan_t)
  ) u_short_plan (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .k_len(k_len),
      .n_len(n_len),
      .step(seq_step && !cancel),
      .step_base(base_d),
      .base(base_q),
      .cw(cw_q),
      .start(start_q),
      .short_cw(short_q),
      .plan(short_plan),
      .retired(short_retired),
      .next_base(short_next_base)
  );

  // Plan the next piece of the line
  always_comb begin
    mode_d = mode_q;
    cw_d = cw_q;
    start_d = start_q;
    sys_end_d = sys_end_q;
    par_end_d = par_end_q;
    prefix_d = prefix_q;
    first_d = first_q;
    aw_left_d = aw_left_q;
    base_d = base_q;
    plan_d = '0;
    plan_emit = 1'b0;
    cw_done = 1'b0;
    same_beat = 1'b0;
    next_start = '0;
    sys_len = '0;
    run2_len = '0;
    join_here = 1'b0;
    aw_next = '0;
    aw_run2 = '0;

    unique case (mode_q)
      // Start once the piece that stopped the side has dropped its payload
      SEQ_IDLE: begin
        if (ctrl.tx_enable && !hold && !plan_v) begin
          mode_d = SEQ_SYS;
          cw_d = '0;
          start_d = '0;
          sys_end_d = k_len;
          par_end_d = n_len;
          prefix_d = 1'b0;
          first_d = 1'b1;
          aw_left_d = ctrl.aw_len;
          base_d = '0;
        end
      end

      // A short profile gives one piece per beat
      SEQ_SYS:
      if (short_q) begin
        plan_emit = 1'b1;
        plan_d = short_plan;
        start_d = '0;
        cw_d = cw_q + short_retired;
        base_d = short_next_base;
      end else begin
        plan_emit = 1'b1;
        plan_d.has_sys = 1'b1;
        plan_d.sys_lo = start_q;
        plan_d.has_pre = prefix_q;
        plan_d.sys_first = first_q;
        plan_d.sf_start = first_q && (cw_q == '0);
        if (sys_end_q > span_t'(LINE_W)) begin
          plan_d.sys_hi = pos_t'(LINE_W);
          plan_d.hi = pos_t'(LINE_W);
          plan_d.beat_end = 1'b1;
          start_d = '0;
          sys_end_d = sys_end_q - span_t'(LINE_W);
          par_end_d = par_end_q - span_t'(LINE_W);
          prefix_d = 1'b0;
          first_d = 1'b0;
        end else begin
          plan_d.sys_hi   = pos_t'(sys_end_q);
          plan_d.sys_last = 1'b1;
          plan_d.has_suf  = 1'b1;
          if (par_end_q < span_t'(LINE_W)) begin
            plan_d.hi = pos_t'(par_end_q);
            same_beat = 1'b1;
            next_start = pos_t'(par_end_q);
            cw_done = 1'b1;
          end else begin
            plan_d.hi = pos_t'(LINE_W);
            plan_d.beat_end = 1'b1;
            if (par_end_q < span_t'(2 * LINE_W)) begin
              next_start = pos_t'(par_end_q - span_t'(LINE_W));
              cw_done = 1'b1;
            end else begin
              mode_d = SEQ_PAR;
              par_end_d = par_end_q - span_t'(LINE_W);
            end
          end
        end

        // Split the systematic run into alignment word and payload
        sys_len = plan_d.sys_hi - start_q;
        plan_d.aw_cnt = (pos_t'(aw_left_q) < sys_len) ? aw_left_q : AW_LEN_W'(sys_len);
        plan_d.aw_lo = start_q;
        plan_d.aw_base = ctrl.aw_len - aw_left_q;
        plan_d.pay_lo = start_q + pos_t'(plan_d.aw_cnt);
        plan_d.pay_cnt = sys_len - pos_t'(plan_d.aw_cnt);
        plan_d.pay_first = plan_d.pay_cnt;
        aw_left_d = aw_left_q - plan_d.aw_cnt;
      end

      SEQ_PAR: begin
        plan_emit = 1'b1;
        plan_d.hi = pos_t'(LINE_W);
        plan_d.has_pre = 1'b1;
        plan_d.beat_end = 1'b1;
        if (par_end_q < span_t'(2 * LINE_W)) begin
          next_start = pos_t'(par_end_q - span_t'(LINE_W));
          cw_done = 1'b1;
        end else begin
          par_end_d = par_end_q - span_t'(LINE_W);
        end
      end

      // Close a held partial beat and drop a partly used payload beat
      SEQ_FLUSH: begin
        plan_emit = 1'b1;
        plan_d.hi = start_q;
        plan_d.beat_end = (start_q != '0);
        plan_d.stop = 1'b1;
        mode_d = SEQ_IDLE;
        start_d = '0;
      end

      SEQ_HELD: begin
        if (!hold && !plan_v) begin
          if (ctrl.tx_enable) begin
            mode_d = SEQ_SYS;
            cw_d = '0;
            sys_end_d = span_t'(start_q) + k_len;
            par_end_d = span_t'(start_q) + n_len;
            prefix_d = 1'b0;
            first_d = 1'b1;
            aw_left_d = ctrl.aw_len;
            base_d = span_t'(start_q);
          end else begin
            mode_d = SEQ_FLUSH;
          end
        end
      end

      default: mode_d = SEQ_IDLE;
    endcase

    // Move to the next codeword. The sequencer always goes on into the next
    // superframe, and a stop or a switch cuts that superframe's first piece.
    if (cw_done) begin
      mode_d = SEQ_SYS;
      cw_d = cw_q + 1'b1;
      start_d = next_start;
      sys_end_d = span_t'(next_start) + k_len;
      par_end_d = span_t'(next_start) + n_len;
      prefix_d = !same_beat && (next_start != '0);
      first_d = 1'b1;
      aw_left_d = (cw_q == CW_INDEX_W'(CW_LAST)) ? ctrl.aw_len : '0;

      // Start the next codeword in this piece when its run reaches the beat end
      join_here = same_beat && !prefix_q && (span_t'(next_start) + k_len > span_t'(LINE_W)) &&
          ($signed(span_t'(next_start)) >= $signed(join_min));
      if (join_here) begin
        plan_d.hi = pos_t'(LINE_W);
        plan_d.beat_end = 1'b1;
        plan_d.has_run2 = 1'b1;
        plan_d.run2_lo = next_start;
        plan_d.suf_hi = next_start;
        start_d = '0;
        sys_end_d = span_t'(next_start) + k_len - span_t'(LINE_W);
        par_end_d = span_t'(next_start) + n_len - span_t'(LINE_W);
        first_d = 1'b0;
        run2_len = pos_t'(LINE_W) - next_start;
        aw_next = (cw_q == CW_INDEX_W'(CW_LAST)) ? ctrl.aw_len : '0;
        aw_run2 = (pos_t'(aw_next) < run2_len) ? aw_next : AW_LEN_W'(run2_len);
        aw_left_d = aw_next - aw_run2;
        plan_d.run2_pay_lo = next_start + pos_t'(aw_run2);
        plan_d.pay_cnt = plan_d.pay_cnt + run2_len - pos_t'(aw_run2);
        if (cw_q == CW_INDEX_W'(CW_LAST)) begin
          plan_d.aw_lo = next_start;
          plan_d.aw_cnt = aw_run2;
          plan_d.aw_base = '0;
          plan_d.sf_start = 1'b1;
          plan_d.sf_offset = next_start;
          plan_d.run2_sf = 1'b1;
        end
      end
    end
  end

  assign seq_step = !plan_emit || !plan_v || plan_take;

  // Parity head, superframe mark and payload run positions of a long piece
  plan_t plan_out;

  always_comb begin
    plan_out = plan_d;
    if (!plan_d.short_cw) begin
      if (!plan_d.has_run2) begin
        plan_out.suf_hi = plan_d.hi;
        plan_out.sf_offset = plan_d.sys_lo;
      end
      plan_out.run2_hi  = plan_d.has_run2 ? pos_t'(LINE_W) : plan_d.run2_pay_lo;
      plan_out.run2_cum = plan_d.pay_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= SEQ_IDLE;
      cw_q <= '0;
      start_q <= '0;
      sys_end_q <= '0;
      par_end_q <= '0;
      prefix_q <= 1'b0;
      first_q <= 1'b0;
      aw_left_q <= '0;
      base_q <= '0;
    end else if (cancel) begin
      mode_q  <= cancel_stop ? SEQ_IDLE : SEQ_HELD;
      start_q <= cancel_stop ? '0 : cancel_start;
    end else if (seq_step) begin
      mode_q <= mode_d;
      cw_q <= cw_d;
      start_q <= start_d;
      sys_end_q <= sys_end_d;
      par_end_q <= par_end_d;
      prefix_q <= prefix_d;
      first_q <= first_d;
      aw_left_q <= aw_left_d;
      base_q <= base_d;
    end
  end

  // Hold one planned piece
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_v <= 1'b0;
    end else if (cancel) begin
      plan_v <= cancel_emit;
    end else if (plan_emit && seq_step) begin
      plan_v <= 1'b1;
    end else if (plan_take) begin
      plan_v <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cancel) plan_q <= cancel_plan;
    else if (plan_emit && seq_step) plan_q <= plan_out;
  end

  // Payload input queue
  logic fifo_in_valid;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  beat_t fifo_out_data;
  logic [1:0] fifo_count;
  logic accept_en;

  // Take payload while the side runs or holds
  assign accept_en = (mode_q != SEQ_IDLE);
  assign fifo_in_valid = s_axis_txp_tvalid && s_axis_txp_tready;
  assign s_axis_txp_tready = fifo_in_ready && accept_en;

  czf_fifo #(
      .data_t(beat_t),
      .DEPTH (2)
  ) u_payload_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fifo_in_valid),
      .in_ready(fifo_in_ready),
      .in_data(s_axis_txp_tdata),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out_data),
      .count(fifo_count)
  );

  // Payload window of two beats, read from bit offset win_off
  beat_t win_q[2];
  logic [1:0] win_v;
  logic [POS_W-2:0] win_off;

  logic need_next;
  logic avail;
  logic f2_v;
  logic f1_fire;
  logic [POS_W:0] used_end;
  logic [1:0] drop;
  logic [POS_W-2:0] off_d;
  beat_t win_d[2];
  logic [1:0] win_v_d;

  assign used_end = (POS_W + 1)'(win_off) + (POS_W + 1)'(plan_q.pay_cnt);
  assign need_next = used_end > (POS_W + 1)'(LINE_W);
  assign avail = ((plan_q.pay_cnt == '0) || win_v[0]) && (!need_next || win_v[1]);

  // Register the stop and switch requests, to keep the inputs off the piece
  // handshake
  logic enable_q;
  logic hold_q;
  logic stop_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      hold_q   <= 1'b0;
    end else begin
      enable_q <= ctrl.tx_enable;
      hold_q   <= hold;
    end
  end

  assign stop_req = !enable_q || hold_q;

  // Find the pieces that start a superframe
  logic cancel_alone;
  logic cancel_joined;
  logic cancel_short;
  logic sf_piece;

  assign cancel_alone = !plan_q.short_cw && plan_q.sf_start && plan_q.sys_first && !plan_q.run2_sf;
  assign cancel_joined = !plan_q.short_cw && plan_q.run2_sf;
  assign cancel_short = plan_q.short_cw && plan_q.sf_cut;
  assign sf_piece = cancel_alone || cancel_joined || cancel_short;

  // Decide each superframe boundary, the start of a run included, two cycles
  // after the transfer of its first payload bit while the sequencer runs.
  // Beats taken before a run are counted at its start, and their boundaries
  // then follow one a cycle. boundary_gap counts the payload bits taken past
  // the next undecided boundary. A request wins once the superframe before has
  // all its payload, and then no boundary is decided until the side restarts.
  localparam int unsigned GAP_W = SPAN_W + 4;
  localparam int unsigned GO_MAX = 3;

  typedef logic signed [GAP_W-1:0] gap_t;

  gap_t boundary_gap;
  gap_t sf_payload;
  gap_t taken_bits;
  logic push_q;
  logic run_start;
  logic running;
  logic decide_go;
  logic decide_cut;
  logic [1:0] go_count;
  logic cut_pending;
  logic cut_stop;

  assign run_start = (mode_q == SEQ_IDLE || mode_q == SEQ_HELD) && mode_d == SEQ_SYS;
  assign running = (mode_q == SEQ_SYS || mode_q == SEQ_PAR) && !cut_pending;
  assign decide_cut = running && stop_req && (boundary_gap >= 0);
  assign decide_go = running && !stop_req && (boundary_gap > 0) && (go_count != 2'(GO_MAX));

  // Count the payload already in the window and the queue when the side starts
  assign taken_bits = (win_v[0] ? gap_t'(LINE_W - 32'(win_off)) : '0) +
      (win_v[1] ? gap_t'(LINE_W) : '0) + gap_t'(fifo_count) * gap_t'(LINE_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_payload <= '0;
      push_q <= 1'b0;
      boundary_gap <= '0;
      go_count <= '0;
      cut_pending <= 1'b0;
      cut_stop <= 1'b0;
    end else begin
      sf_payload <= gap_t'(k_len) * gap_t'(CW_PER_SF) - gap_t'(ctrl.aw_len);
      push_q <= fifo_in_valid;
      if (run_start) begin
        boundary_gap <= taken_bits;
        go_count <= '0;
        cut_pending <= 1'b0;
      end else begin
        boundary_gap <= boundary_gap + (push_q ? gap_t'(LINE_W) : '0) - (decide_go ? sf_payload : '0);
        go_count <= go_count + 2'(decide_go) - 2'(plan_take && sf_piece);
        if (decide_cut) begin
          cut_pending <= 1'b1;
          cut_stop <= !enable_q;
        end
      end
    end
  end

  // A piece that starts a superframe waits for the decision of its boundary.
  // A cut replaces it by the piece that closes the superframe before: a piece
  // that only starts the superframe keeps its parity tail, a joined piece
  // loses its second run, and a short piece drops every run and parity of the
  // new superframe. A stop always leaves a piece, to drop a partly used
  // payload beat.
  logic sf_wait;
  pos_t keep_cnt;
  logic [POS_W:0] keep_end;
  logic keep_avail;

  assign sf_wait = sf_piece && (go_count == '0) && !decide_go;

  // Wait for the payload of the superframe before
  assign keep_cnt = cancel_alone ? '0 : plan_q.pay_first;
  assign keep_end = (POS_W + 1)'(win_off) + (POS_W + 1)'(keep_cnt);
  assign keep_avail = (keep_cnt == '0) || (win_v[0] && (keep_end <= (POS_W + 1)'(LINE_W) || win_v[1]));

  assign cancel = plan_v && sf_piece && (go_count == '0) && cut_pending && keep_avail;
  assign cancel_stop = cut_stop;
  assign cancel_emit = cancel_stop || cancel_joined || plan_q.has_pre ||
      (cancel_short && plan_q.cut_lo != plan_q.sys_lo);
  assign cancel_start = cancel_short ? plan_q.cut_lo : cancel_joined ? plan_q.run2_lo : plan_q.sys_lo;

  assign f1_fire = plan_v && avail && (!f2_v || slot_ready) && !sf_wait;
  assign plan_take = f1_fire;

  always_comb begin
    if (cancel_short) begin
      cancel_plan = plan_q;
      cancel_plan.sf_cut = 1'b0;
      cancel_plan.sf_start = 1'b0;
      cancel_plan.sf_offset = '0;
      cancel_plan.aw_cnt = '0;
      cancel_plan.pay_cnt = plan_q.pay_first;
      if (plan_q.cut_index == 2'd0) cancel_plan.sys_hi = plan_q.pay_lo;
      if (plan_q.cut_index <= 2'd1) cancel_plan.run2_hi = plan_q.run2_pay_lo;
      cancel_plan.run3_hi = plan_q.run3_pay_lo;
      for (int u = 0; u < SHORT_ENDS; u++) begin
        if (plan_q.end_index[u] >= plan_q.cut_index) cancel_plan.end_valid[u] = 1'b0;
      end
    end else if (cancel_joined) begin
      cancel_plan = plan_q;
      cancel_plan.has_run2 = 1'b0;
      cancel_plan.run2_sf = 1'b0;
      cancel_plan.run2_lo = '0;
      cancel_plan.run2_pay_lo = '0;
      cancel_plan.run2_hi = '0;
      cancel_plan.pay_cnt = plan_q.pay_first;
      cancel_plan.aw_lo = '0;
      cancel_plan.aw_cnt = '0;
      cancel_plan.aw_base = '0;
      cancel_plan.sf_start = 1'b0;
      cancel_plan.sf_offset = '0;
    end else begin
      cancel_plan = '0;
      cancel_plan.has_pre = plan_q.has_pre;
    end
    cancel_plan.hi = cancel_start;
    cancel_plan.suf_hi = cancel_start;
    cancel_plan.beat_end = cancel_stop && (cancel_start != '0);
    cancel_plan.stop = cancel_stop;
  end

  // Consume payload and refill the window
  always_comb begin
    drop = '0;
    off_d = win_off;
    win_d = win_q;
    win_v_d = win_v;
    fifo_out_ready = 1'b0;

    if (f1_fire) begin
      if (used_end >= (POS_W + 1)'(LINE_W)) begin
        drop  = 2'd1;
        off_d = (POS_W - 1)'(used_end - (POS_W + 1)'(LINE_W));
      end else begin
        off_d = (POS_W - 1)'(used_end);
      end
      // Discard the rest of a partly used beat when the side stops
      if (plan_q.stop && off_d != '0) begin
        drop  = drop + 2'd1;
        off_d = '0;
      end
    end

    if (drop == 2'd1) begin
      win_d[0] = win_q[1];
      win_v_d  = {1'b0, win_v[1]};
    end else if (drop == 2'd2) begin
      win_v_d = 2'b00;
    end

    if (fifo_out_valid) begin
      if (!win_v_d[0]) begin
        win_d[0] = fifo_out_data;
        win_v_d[0] = 1'b1;
        fifo_out_ready = 1'b1;
      end else if (!win_v_d[1]) begin
        win_d[1] = fifo_out_data;
        win_v_d[1] = 1'b1;
        fifo_out_ready = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_v   <= '0;
      win_off <= '0;
    end else begin
      win_v   <= win_v_d;
      win_off <= off_d;
    end
  end

  always_ff @(posedge clk) begin
    win_q <= win_d;
  end

  // Capture the window for the shift stage
  logic [WIN_W-1:0] f2_win;
  logic [AW_MAX-1:0] f2_aw;
  logic [AMT_W-1:0] f2_pay_amt;
  logic [AMT_W-1:0] f2_run2_amt;
  logic [AMT_W-1:0] f2_run3_amt;
  logic [AMT_W-1:0] f2_aw_amt;
  pos_t f2_pay_lo;
  pos_t f2_run2_lo;
  pos_t f2_run2_hi;
  pos_t f2_run3_lo;
  pos_t f2_run3_hi;
  pos_t f2_aw_hi;
  plan_t f2_plan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_v <= 1'b0;
    end else if (f1_fire) begin
      f2_v <= 1'b1;
    end else if (slot_ready) begin
      f2_v <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (f1_fire) begin
      f2_win <= {win_q[1], win_q[0]};
      f2_aw <= ctrl.aw_word;
      f2_pay_amt <= AMT_W'(LINE_W) + AMT_W'(win_off) - AMT_W'(plan_q.pay_lo);
      f2_run2_amt <= AMT_W'(LINE_W) + AMT_W'(win_off) + AMT_W'(plan_q.run2_cum) -
          AMT_W'(plan_q.run2_pay_lo);
      f2_run3_amt <= AMT_W'(LINE_W) + AMT_W'(win_off) + AMT_W'(plan_q.run3_cum) -
          AMT_W'(plan_q.run3_pay_lo);
      f2_aw_amt <= AMT_W'(LINE_W) + AMT_W'(plan_q.aw_base) - AMT_W'(plan_q.aw_lo);
      f2_pay_lo <= plan_q.pay_lo;
      f2_run2_lo <= plan_q.run2_pay_lo;
      f2_run2_hi <= plan_q.run2_hi;
      f2_run3_lo <= plan_q.run3_pay_lo;
      f2_run3_hi <= plan_q.run3_hi;
      f2_aw_hi <= plan_q.aw_lo + pos_t'(plan_q.aw_cnt);
      f2_plan <= plan_q;
    end
  end

  // Place payload and alignment word at their line positions
  beat_t pay_bits;
  beat_t run2_bits;
  beat_t run3_bits;
  beat_t aw_bits;

  assign pay_bits = beat_t'({f2_win, beat_t'(0)} >> f2_pay_amt) & range_mask(
      f2_pay_lo, f2_plan.sys_hi
  );
  assign run2_bits = beat_t'({f2_win, beat_t'(0)} >> f2_run2_amt) & range_mask(
      f2_run2_lo, f2_run2_hi
  );
  assign run3_bits = beat_t'({f2_win, beat_t'(0)} >> f2_run3_amt) & range_mask(
      f2_run3_lo, f2_run3_hi
  );
  assign aw_bits = beat_t'({f2_aw, beat_t'(0)} >> f2_aw_amt) & range_mask(f2_plan.aw_lo, f2_aw_hi);

  always_comb begin
    slot = '0;
    slot.data = f2_plan.has_sys ? (pay_bits | run2_bits | run3_bits | aw_bits) : '0;
    slot.hi = f2_plan.hi;
    slot.sys_lo = f2_plan.sys_lo;
    slot.sys_hi = f2_plan.sys_hi;
    slot.suf_hi = f2_plan.suf_hi;
    slot.run2_lo = f2_plan.run2_lo;
    slot.sf_offset = f2_plan.sf_offset;
    slot.has_run2 = f2_plan.has_run2;
    slot.has_sys = f2_plan.has_sys;
    slot.sys_first = f2_plan.sys_first;
    slot.sys_last = f2_plan.sys_last;
    slot.has_pre = f2_plan.has_pre;
    slot.has_suf = f2_plan.has_suf;
    slot.beat_end = f2_plan.beat_end;
    slot.sf_start = f2_plan.sf_start;
    slot.short_cw = f2_plan.short_cw;
    slot.end_valid = f2_plan.end_valid;
    slot.end_start = f2_plan.end_start;
    slot.end_pos = f2_plan.end_pos;
  end

  assign slot_valid = f2_v;
  assign seq_idle = (mode_q == SEQ_IDLE);
  assign seq_held = (mode_q == SEQ_HELD);
  assign busy = plan_v || f2_v;

  // Fields used by the receive side and the encoder only
  logic unused_fields;
  assign unused_fields = ^{ctrl.rx_enable, ctrl.tolerance, ctrl.presync, ctrl.loss, hdr.mb,
                           hdr.iter_limit, hdr.offset, hdr.order, hdr.weight, fifo_count,
                           f2_plan.aw_cnt, f2_plan.aw_base, f2_plan.pay_cnt, f2_plan.stop,
                           f2_plan.pay_lo, f2_plan.pay_first, f2_plan.run2_pay_lo, f2_plan.run2_sf,
                           f2_plan.run2_hi, f2_plan.run2_cum, f2_plan.run3_pay_lo, f2_plan.run3_hi,
                           f2_plan.run3_cum, f2_plan.end_index, f2_plan.sf_cut, f2_plan.cut_index,
                           f2_plan.cut_lo};

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid && !slot_ready |=> slot_valid)
  else $error("czf_tx_framer: slot dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid && !slot_ready |=> $stable(slot))
  else $error("czf_tx_framer: slot changed while stalled");

  // Window and plan invariants
  assert property (@(posedge clk) disable iff (!rst_n) win_v[1] |-> win_v[0])
  else $error("czf_tx_framer: window has a gap");
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_v && plan_q.has_sys && !plan_q.short_cw |->
      plan_q.sys_lo < plan_q.sys_hi && plan_q.sys_hi <= plan_q.hi)
  else $error("czf_tx_framer: empty or misplaced systematic run");
  assert property (@(posedge clk) disable iff (!rst_n) plan_v |-> 32'(plan_q.hi) <= LINE_W)
  else $error("czf_tx_framer: piece past the beat end");
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_q == SEQ_SYS && !short_q |-> sys_end_q > span_t'(start_q) && par_end_q > sys_end_q)
  else $error("czf_tx_framer: codeword bounds out of order");
  assert property (@(posedge clk) disable iff (!rst_n) mode_q == SEQ_SYS && short_q |-> $signed(
      base_q + n_len
  ) > 0 && $signed(
      base_q
  ) <= $signed(
      span_t'({1'b0, start_q})
  ))
  else $error("czf_tx_framer: short codeword start out of range");

  // The queue and the window hold 1,024 payload bits and a superframe carries
  // at least 449, so no more than three boundaries are ever decided ahead
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !stop_req && (boundary_gap > 0) |-> go_count != 2'(GO_MAX))
  else $error("czf_tx_framer: boundary decision held back");
  assert property (@(posedge clk) disable iff (!rst_n) sf_piece && plan_take |-> go_count != '0 || decide_go)
  else $error("czf_tx_framer: superframe started without its decision");

  // A cancelled piece never races the sequencer
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> !seq_step && !f1_fire)
  else $error("czf_tx_framer: piece cancelled while the sequencer moves");
`endif

endmodule
