// Receive framer

module czf_rx_framer
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type ctrl_t = czf_ctrl_t,
    parameter type hdr_t = czf_code_hdr_t,
    parameter type beat_t = czf_rx_beat_t,
    parameter type event_t = czf_rx_event_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  ctrl_t         ctrl,
    input  hdr_t          rx_hdr,
    input  logic          rx_hold,
    output logic          rx_held,
    output logic          rx_idle,
    output czf_rx_state_e rx_state,
    output event_t        rx_event,

    input  logic                            s_axis_llr_tvalid,
    output logic                            s_axis_llr_tready,
    input  logic [CFG.LINE_W*CFG.LLR_W-1:0] s_axis_llr_tdata,

    output logic  beat_valid,
    input  logic  beat_ready,
    output beat_t beat
);

  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned LLR_W = CFG.LLR_W;
  localparam int unsigned STAGES = 7;
  localparam int unsigned CHECK_STAGE = 5;
  localparam int unsigned WINDOW_W = LINE_W + AW_MAX - 1;
  localparam int unsigned DIST_W = $clog2(AW_MAX + 1);
  localparam int unsigned PIN_W = LINE_W + AW_MAX - 1;
  localparam int unsigned SF_SHIFT = $clog2(CW_PER_SF);
  localparam int unsigned SF_BITS_W = CW_BITS_W + SF_SHIFT;
  localparam int unsigned END_W = LINE_OFFSET_W + 1;
  localparam int unsigned SF_BEATS_W = SF_BITS_W - LINE_OFFSET_W + 1;

  typedef logic [LINE_W-1:0][LLR_W-1:0] llr_beat_t;

  // Settings
  logic [AW_MAX-1:0] aw_word;
  logic [AW_MAX-1:0] aw_mask;
  logic [AW_LEN_W-1:0] aw_len;
  logic [TOL_W-1:0] tolerance;
  logic [COUNT_W-1:0] presync_target;
  logic [COUNT_W-1:0] loss_target;

  // Profile geometry
  logic [Z_W-1:0] geometry_z;
  logic [NB_W-1:0] geometry_nb;
  logic [CW_BITS_W-1:0] cw_len;
  logic [SF_BITS_W-1:0] sf_len;
  logic [LINE_OFFSET_W-1:0] sf_rem;
  logic [SF_BEATS_W-1:0] sf_beats;

  // Beat pipeline
  llr_beat_t [STAGES-1:0] stage_llr;
  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0] stage_paired;
  logic [CHECK_STAGE:0] stage_stale;
  logic [STAGES-1:0] stage_move;
  logic [STAGES:0] stage_free;
  logic [STAGES-1:0] stage_gate;
  logic load_input;
  logic start;
  logic [WINDOW_W-1:0] window;
  logic consume;
  logic [SF_BEATS_W-1:0] ahead;
  logic check_in_beat;
  logic partner_unused;

  // Correlator results for the beat at the check stage
  logic hunt_found;
  logic [LINE_OFFSET_W-1:0] hunt_offset;
  logic check_match;
  logic [DIST_W-1:0] check_errors;

  // Lock state
  czf_rx_state_e state;
  logic [SF_BEATS_W-1:0] countdown;
  logic [LINE_OFFSET_W-1:0] expected_offset;
  logic [COUNT_W-1:0] presync_count;
  logic [COUNT_W-1:0] miss_count;
  logic at_check;
  logic stop_request;
  logic hunt_held;
  logic hunt_take;
  logic park;
  logic parked;
  logic parked_match;
  logic resume;
  logic late_needed;
  logic late_pending;
  logic late_started;
  logic late_start;
  logic late_done;
  logic late_match;
  logic [DIST_W-1:0] late_errors;
  logic partner_present;
  logic [AW_MAX-2:0] partner_signs;
  logic [LINE_W-1:0] current_signs;
  logic go_off;
  logic lock_match;
  logic check_beat;
  logic presync_done;
  logic lock_loss;
  logic [LINE_OFFSET_W-1:0] base_offset;
  logic [LINE_OFFSET_W:0] next_sum;
  logic [SF_BEATS_W-1:0] next_countdown;
  logic drained;

  // Decision for the beat leaving the check stage
  logic decide_deliver;
  logic current_check;
  logic current_deliver;
  logic current_deferred;
  logic [LINE_OFFSET_W-1:0] current_offset;
  logic [DIST_W-1:0] current_errors;
  logic [PIN_W-1:0] current_pin_mask;
  logic [PIN_W-1:0] current_pin_word;

  // Realigner and output buffer
  logic align_active;
  logic align_pending;
  logic align_valid;
  logic align_ready;
  beat_t align_beat;
  logic align_superframe;
  logic [AW_LEN_W-1:0] align_errors;
  logic [1:0] out_count;
  logic lock_gained;
  logic lock_lost;

  // Register the settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_word <= '0;
      aw_mask <= '0;
      aw_len <= '0;
      tolerance <= '0;
      presync_target <= '0;
      loss_target <= '0;
    end else begin
      for (int i = 0; i < AW_MAX; i++) begin
        aw_mask[i] <= (i < 32'(ctrl.aw_len));
        aw_word[i] <= ctrl.aw_word[i] && (i < 32'(ctrl.aw_len));
      end
      aw_len <= ctrl.aw_len;
      tolerance <= ctrl.tolerance;
      presync_target <= ctrl.presync;
      loss_target <= ctrl.loss;
    end
  end

  // Derive codeword and superframe lengths from the profile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geometry_z <= '0;
      geometry_nb <= '0;
      cw_len <= '0;
      sf_rem <= '0;
      sf_beats <= '0;
    end else begin
      geometry_z <= rx_hdr.z;
      geometry_nb <= rx_hdr.nb;
      cw_len <= CW_BITS_W'(geometry_z * geometry_nb);
      sf_rem <= sf_len[LINE_OFFSET_W-1:0];
      sf_beats <= SF_BEATS_W'(sf_len >> LINE_OFFSET_W);
    end
  end

  assign sf_len = SF_BITS_W'(cw_len) << SF_SHIFT;

  // A beat waits in stage 1 for the next beat because its correlation window runs into it. In lock
  // only the next check is read, so beats up to the checked one go on alone, and a check whose word
  // crosses into a missing beat is finished later by the single-position check. The last
  // superframe then leaves when the input stops.
  always_comb begin
    ahead = '0;
    for (int i = 2; i <= CHECK_STAGE; i++) ahead = ahead + SF_BEATS_W'(stage_valid[i]);
  end

  assign check_in_beat = (END_W'(expected_offset) + END_W'(aw_len)) <= END_W'(LINE_W);
  assign partner_unused = (state == RX_OFF)
      || ((state == RX_LOCK) && !parked && (countdown >= ahead));

  // Move beats through the elastic pipeline, drained by the realigner
  always_comb begin
    stage_gate = '1;
    stage_gate[1] = stage_valid[0] || partner_unused;
    stage_gate[CHECK_STAGE] = !parked;
  end

  always_comb begin
    stage_free[STAGES] = consume;
    for (int i = STAGES - 1; i >= 0; i--) begin
      stage_move[i] = stage_valid[i] && stage_free[i+1] && stage_gate[i];
      stage_free[i] = !stage_valid[i] || stage_move[i];
    end
  end

  // The beat taken in the cycle the enable is seen is already line position 0
  assign start = (state == RX_OFF) && ctrl.rx_enable && !rx_hold && drained;
  assign s_axis_llr_tready = (state == RX_OFF) || stage_free[0];
  assign load_input = s_axis_llr_tvalid && s_axis_llr_tready && ((state != RX_OFF) || start);

  always_ff @(posedge clk) begin
    if (load_input) stage_llr[0] <= s_axis_llr_tdata;
    for (int i = 1; i < STAGES; i++) begin
      if (stage_move[i-1]) stage_llr[i] <= stage_llr[i-1];
    end
  end

  // Mark every beat up to the check stage stale while held out of lock, so that the hunt starts
  // again at the first beat after the release. The beat waiting in stage 1 would otherwise be
  // hunted once that beat arrives.
  assign hunt_held = rx_hold && ((state == RX_HUNT) || (state == RX_PRESYNC));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_stale <= '0;
    end else begin
      stage_stale[0] <= hunt_held || (stage_stale[0] && !load_input);
      for (int i = 1; i <= CHECK_STAGE; i++) begin
        stage_stale[i] <= hunt_held || (stage_move[i-1] ? stage_stale[i-1] : stage_stale[i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid  <= '0;
      stage_paired <= '0;
    end else begin
      stage_valid[0] <= load_input || (stage_valid[0] && !stage_move[0]);
      for (int i = 1; i < STAGES; i++) begin
        stage_valid[i] <= stage_move[i-1] || (stage_valid[i] && !stage_move[i]);
      end
      if (stage_move[1]) stage_paired[2] <= stage_valid[0];
      for (int i = 3; i < STAGES; i++) begin
        if (stage_move[i-1]) stage_paired[i] <= stage_paired[i-1];
      end
    end
  end

  // Sign bits of the beat under test and the start of the next one
  always_comb begin
    for (int i = 0; i < LINE_W; i++) window[i] = stage_llr[1][i][LLR_W-1];
    for (int i = 0; i < AW_MAX - 1; i++) window[LINE_W+i] = stage_llr[0][i][LLR_W-1];
  end

  czf_hunt #(
      .CFG(CFG)
  ) u_hunt (
      .clk(clk),
      .advance(stage_move[4:1]),
      .window(window),
      .aw_word(aw_word),
      .aw_mask(aw_mask),
      .tolerance(tolerance),
      .check_offset(expected_offset),
      .found(hunt_found),
      .found_offset(hunt_offset),
      .check_match(check_match),
      .check_errors(check_errors)
  );

  // Check decisions for the beat at the check stage
  assign at_check = ((state == RX_PRESYNC) || (state == RX_LOCK)) && (countdown == '0);
  assign stop_request = rx_hold || !ctrl.rx_enable;
  assign late_needed = !stage_paired[CHECK_STAGE] && !check_in_beat;
  assign park = (state == RX_LOCK) && at_check && (stop_request || late_needed);
  assign resume = parked && !late_pending && ctrl.rx_enable && !rx_hold;
  assign go_off = parked && !ctrl.rx_enable && align_pending && stage_valid[STAGES-1];
  assign check_beat = stage_move[CHECK_STAGE] && at_check;
  assign hunt_take = hunt_found && !rx_hold && !stage_stale[CHECK_STAGE];
  assign presync_done = check_match && (presync_count + 1'b1 >= presync_target);
  assign lock_match = parked ? parked_match : check_match;
  assign lock_loss = !lock_match && (miss_count + 1'b1 >= loss_target);
  assign decide_deliver = check_beat && !park && (((state == RX_PRESYNC) && presync_done
      && ctrl.rx_enable && !rx_hold) || ((state == RX_LOCK) && !lock_loss));

  // Next expected position, one superframe on
  assign base_offset = (state == RX_HUNT) ? hunt_offset : expected_offset;
  assign next_sum = {1'b0, base_offset} + {1'b0, sf_rem};
  assign next_countdown = sf_beats + SF_BEATS_W'(next_sum[LINE_OFFSET_W]) - 1'b1;

  assign drained = (stage_valid == '0) && !align_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RX_OFF;
      parked <= 1'b0;
      parked_match <= 1'b0;
      late_pending <= 1'b0;
      late_started <= 1'b0;
      countdown <= '0;
      expected_offset <= '0;
      presync_count <= '0;
      miss_count <= '0;
      lock_gained <= 1'b0;
      lock_lost <= 1'b0;
    end else begin
      lock_gained <= 1'b0;
      lock_lost   <= 1'b0;
      if (late_start) late_started <= 1'b1;
      if (late_done) begin
        late_pending <= 1'b0;
        late_started <= 1'b0;
        parked_match <= late_match;
      end
      unique case (state)
        RX_OFF: begin
          if (start) state <= RX_HUNT;
        end
        RX_HUNT: begin
          if (!ctrl.rx_enable) begin
            state <= RX_OFF;
          end else if (stage_move[CHECK_STAGE] && hunt_take) begin
            state <= RX_PRESYNC;
            presync_count <= '0;
            expected_offset <= next_sum[LINE_OFFSET_W-1:0];
            countdown <= next_countdown;
          end
        end
        RX_PRESYNC: begin
          if (!ctrl.rx_enable) begin
            state <= RX_OFF;
          end else if (rx_hold) begin
            state <= RX_HUNT;
          end else if (stage_move[CHECK_STAGE]) begin
            if (!at_check) begin
              countdown <= countdown - 1'b1;
            end else if (!check_match) begin
              state <= RX_HUNT;
            end else begin
              if (presync_done) begin
                state <= RX_LOCK;
                miss_count <= '0;
                lock_gained <= 1'b1;
              end
              presync_count <= presync_count + 1'b1;
              expected_offset <= next_sum[LINE_OFFSET_W-1:0];
              countdown <= next_countdown;
            end
          end
        end
        RX_LOCK: begin
          if (go_off) begin
            state <= RX_OFF;
            parked <= 1'b0;
            late_pending <= 1'b0;
            late_started <= 1'b0;
          end else if (resume || (check_beat && !park)) begin
            parked <= 1'b0;
            if (lock_loss) begin
              state <= RX_HUNT;
              lock_lost <= 1'b1;
            end else begin
              miss_count <= lock_match ? '0 : miss_count + 1'b1;
              expected_offset <= next_sum[LINE_OFFSET_W-1:0];
              countdown <= next_countdown;
            end
          end else if (check_beat) begin
            parked <= 1'b1;
            parked_match <= check_match;
            late_pending <= late_needed;
          end else if (stage_move[CHECK_STAGE]) begin
            countdown <= countdown - 1'b1;
          end
        end
        default: state <= RX_OFF;
      endcase
    end
  end

  // Pass the decision on with the beat, or decide a parked boundary on resume
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_check    <= 1'b0;
      current_deliver  <= 1'b0;
      current_deferred <= 1'b0;
      current_offset   <= '0;
      current_errors   <= '0;
    end else if (stage_move[CHECK_STAGE]) begin
      current_check    <= check_beat;
      current_deliver  <= decide_deliver;
      current_deferred <= check_beat && park;
      current_offset   <= expected_offset;
      current_errors   <= check_errors;
    end else if ((state == RX_LOCK) && (resume || go_off)) begin
      current_deliver  <= resume && !lock_loss;
      current_deferred <= 1'b0;
    end else if (late_done) begin
      current_errors <= late_errors;
    end
  end

  // Place the alignment pins at the expected position, registered with the beat
  always_ff @(posedge clk) begin
    if (stage_move[CHECK_STAGE]) begin
      current_pin_mask <= PIN_W'(aw_mask) << expected_offset;
      current_pin_word <= PIN_W'(aw_word) << expected_offset;
    end
  end

  // Finish a parked check once the next beat is anywhere in the pipeline
  always_comb begin
    partner_present = 1'b0;
    partner_signs   = '0;
    for (int i = 0; i < STAGES - 1; i++) begin
      if (stage_valid[i]) begin
        partner_present = 1'b1;
        for (int b = 0; b < AW_MAX - 1; b++) partner_signs[b] = stage_llr[i][b][LLR_W-1];
      end
    end
    for (int b = 0; b < LINE_W; b++) current_signs[b] = stage_llr[STAGES-1][b][LLR_W-1];
  end

  assign late_start = parked && late_pending && !late_started && partner_present;

  czf_rx_check #(
      .CFG(CFG)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .start(late_start),
      .current_signs(current_signs),
      .next_signs(partner_signs),
      .offset(expected_offset),
      .aw_word(aw_word),
      .aw_mask(aw_mask),
      .tolerance(tolerance),
      .done(late_done),
      .match(late_match),
      .errors(late_errors)
  );

  czf_rx_align #(
      .CFG(CFG),
      .beat_t(beat_t)
  ) u_align (
      .clk(clk),
      .rst_n(rst_n),
      .sf_beats(sf_beats),
      .sf_rem(sf_rem),
      .aw_len(aw_len),
      .current_valid(stage_valid[STAGES-1]),
      .current_llr(stage_llr[STAGES-1]),
      .current_check(current_check),
      .current_deliver(current_deliver),
      .current_deferred(current_deferred),
      .current_offset(current_offset),
      .current_errors(current_errors),
      .current_pin_mask(current_pin_mask),
      .current_pin_word(current_pin_word),
      .consume(consume),
      .out_valid(align_valid),
      .out_ready(align_ready),
      .out_beat(align_beat),
      .active(align_active),
      .pending(align_pending),
      .superframe(align_superframe),
      .aw_errors(align_errors)
  );

  // Output buffer, so the dispatcher ready stays off the pipeline enables
  czf_fifo #(
      .data_t(beat_t),
      .DEPTH (2)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(align_valid),
      .in_ready(align_ready),
      .in_data(align_beat),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat),
      .count(out_count)
  );

  // Status. A parked beat that a disable or a loss of lock leaves in the realigner is dropped in
  // the next cycle, so it counts as held and rx_held stays up as the framer leaves the boundary.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_held <= 1'b0;
    end else begin
      rx_held <= rx_hold && (out_count == '0) && !beat_valid
          && ((parked && align_pending && stage_valid[STAGES-1])
          || (((state == RX_HUNT) || (state == RX_OFF)) && (!align_active || align_pending)));
    end
  end

  // Idle in the same cycle as the state, from flops only
  assign rx_idle  = (state == RX_OFF) && drained && (out_count == '0);

  assign rx_state = state;

  // Fields the framer does not use
  logic unused_fields;
  assign unused_fields = ^{ctrl.tx_enable, rx_hdr.mb, rx_hdr.kb, rx_hdr.iter_limit, rx_hdr.offset,
                           rx_hdr.order, rx_hdr.weight};

  always_comb begin
    rx_event = '0;
    rx_event.lock_gained = lock_gained;
    rx_event.lock_lost = lock_lost;
    rx_event.superframe = align_superframe;
    rx_event.aw_errors = align_errors;
  end

`ifndef SYNTHESIS
  // Handshakes hold while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ))
  else $error("czf_rx_framer: output beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_llr_tvalid && !s_axis_llr_tready |=>
      s_axis_llr_tvalid && $stable(
      s_axis_llr_tdata
  ))
  else $error("czf_rx_framer: input beat changed while stalled");

  // A delivery starts only from idle or from a parked boundary
  assert property (@(posedge clk) disable iff (!rst_n)
      align_valid && align_beat.cw_start |-> !align_active || align_pending)
  else $error("czf_rx_framer: delivery started inside a run");

  // A parked boundary beat waits in the realigner
  assert property (@(posedge clk) disable iff (!rst_n)
      parked |-> stage_valid[STAGES-1] && current_deferred);

  // Checks are at least four beats apart, which the correlator offset select relies on
  assert property (@(posedge clk) disable iff (!rst_n) (state != RX_OFF) && (sf_beats != '0) |->
      sf_beats >= SF_BEATS_W'(4));

  // Hold is answered only at a boundary
  assert property (@(posedge clk) disable iff (!rst_n) rx_held |-> !beat_valid && !align_valid);

  // Held stays up until the hold falls
  assert property (@(posedge clk) disable iff (!rst_n) rx_held && rx_hold |=> rx_held)
  else $error("czf_rx_framer: rx_held fell with rx_hold high");

  // Out of lock a realigner beat left pending is never delivered
  assert property (@(posedge clk) disable iff (!rst_n)
      ((state == RX_HUNT) || (state == RX_OFF)) && align_pending |-> !current_deliver)
  else $error("czf_rx_framer: pending beat delivered out of lock");
`endif

endmodule
