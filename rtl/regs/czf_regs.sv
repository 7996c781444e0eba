// APB registers

module czf_regs
  import czf_pkg::*;
  import czf_regs_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type ctrl_t = czf_ctrl_t,
    parameter type rx_event_t = czf_rx_event_t,
    parameter type cw_event_t = czf_cw_event_t,
    parameter type prof_req_t = czf_prof_req_t,
    parameter type prof_rsp_t = czf_prof_rsp_t,
    parameter type prof_state_t = czf_prof_state_t
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq,

    // Control and status of the datapaths
    output ctrl_t         ctrl,
    input  logic          tx_idle,
    input  logic          rx_idle,
    input  czf_rx_state_e rx_state,
    input  rx_event_t     rx_event,
    input  logic          cw_event_valid,
    input  cw_event_t     cw_event,

    // Profile unit
    output prof_req_t   prof_req,
    input  prof_rsp_t   prof_rsp,
    input  prof_state_t prof_state
);

  localparam int unsigned AW_WORDS = AW_MAX / APB_DATA_W;
  localparam logic [3:0] WINDOW_FIRST = 4'h1;
  localparam logic [3:0] WINDOW_LAST = 4'h4;

  // Decode the address
  logic access;
  logic [APB_ADDR_W-1:0] address;
  logic in_window;
  logic top_page;
  logic strobe_error;
  logic hit_id;
  logic hit_ctrl;
  logic hit_cmd;
  logic hit_status;
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_tx_select;
  logic hit_rx_select;
  logic hit_select_status;
  logic hit_framer_cfg;
  logic hit_aw_word;
  logic hit_stats;
  logic stats_hit;
  logic [APB_DATA_W-1:0] stats_data;

  assign access = psel && penable && prof_state.ready;
  assign address = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign top_page = (address[15:12] == 4'h0);
  assign in_window = (address[15:12] >= WINDOW_FIRST) && (address[15:12] <= WINDOW_LAST);
  assign strobe_error = pwrite && (pstrb != 4'hF);

  assign hit_id = (address == REG_ID);
  assign hit_ctrl = (address == REG_CTRL);
  assign hit_cmd = (address == REG_CMD);
  assign hit_status = (address == REG_STATUS);
  assign hit_irq_status = (address == REG_IRQ_STATUS);
  assign hit_irq_enable = (address == REG_IRQ_ENABLE);
  assign hit_tx_select = (address == REG_TX_SELECT);
  assign hit_rx_select = (address == REG_RX_SELECT);
  assign hit_select_status = (address == REG_SELECT_STATUS);
  assign hit_framer_cfg = (address == REG_FRAMER_CFG);
  assign hit_aw_word = (address[15:4] == REG_AW_WORD0[15:4]);
  assign hit_stats = stats_hit;

  // Forward window accesses and select writes
  logic select_write;

  assign select_write = pwrite && (hit_tx_select || hit_rx_select);

  always_comb begin
    prof_req = '0;
    prof_req.valid = access && !strobe_error && (in_window || select_write);
    prof_req.write = pwrite;
    prof_req.select = !in_window;
    prof_req.select_rx = hit_rx_select;
    prof_req.profile = in_window ? PROFILE_W'(address[15:12] - WINDOW_FIRST) : PROFILE_W'(pwdata);
    prof_req.offset = address[P_OFFSET_ADDR_W-1:0];
    prof_req.wdata = pwdata;
  end

  // Compare an alignment length with k of a side's active and pending profiles
  function automatic logic fits(input logic [AW_LEN_W-1:0] length, input logic loaded,
                                input logic [P_K_W-1:0] active_k, input logic pending_valid,
                                input logic [P_K_W-1:0] pending_k);
    return (!loaded || (P_K_W'(length) < active_k)) &&
        (!pending_valid || (P_K_W'(length) < pending_k));
  endfunction

  logic new_fits_tx;
  logic new_fits_rx;
  logic enable_fits_tx;
  logic enable_fits_rx;
  logic has_profile_tx;
  logic has_profile_rx;

  assign new_fits_tx = fits(
      pwdata[7:0],
      prof_state.tx_loaded,
      prof_state.tx_active_k,
      prof_state.tx_pending_valid,
      prof_state.tx_pending_k
  );
  assign new_fits_rx = fits(
      pwdata[7:0],
      prof_state.rx_loaded,
      prof_state.rx_active_k,
      prof_state.rx_pending_valid,
      prof_state.rx_pending_k
  );
  assign enable_fits_tx = fits(
      ctrl.aw_len,
      prof_state.tx_loaded,
      prof_state.tx_active_k,
      prof_state.tx_pending_valid,
      prof_state.tx_pending_k
  );
  assign enable_fits_rx = fits(
      ctrl.aw_len,
      prof_state.rx_loaded,
      prof_state.rx_active_k,
      prof_state.rx_pending_valid,
      prof_state.rx_pending_k
  );

  // Framer settings change only with both sides stopped. A side whose enable is
  // set and that has no switch pending counts as running, to cover the cycles
  // before its unit drops its idle flag.
  logic sides_idle;
  logic [AW_LEN_W-1:0] new_aw_len;
  logic [TOL_W-1:0] new_tolerance;
  logic [COUNT_W-1:0] new_presync;
  logic [COUNT_W-1:0] new_loss;
  logic framer_cfg_ok;
  logic ctrl_ok;

  assign sides_idle = tx_idle && rx_idle &&
      !(ctrl.tx_enable && !prof_state.tx_pending_valid) &&
      !(ctrl.rx_enable && !prof_state.rx_pending_valid);
  assign new_aw_len = pwdata[7:0];
  assign new_tolerance = pwdata[12:8];
  assign new_presync = pwdata[19:16];
  assign new_loss = pwdata[23:20];
  assign framer_cfg_ok = sides_idle && (new_aw_len >= AW_LEN_W'(AW_MIN)) &&
      (32'(new_aw_len) <= AW_LEN_MAX) && (new_presync != '0) && (new_loss != '0) &&
      new_fits_tx && new_fits_rx;
  assign has_profile_tx = prof_state.tx_loaded || prof_state.tx_pending_valid;
  assign has_profile_rx = prof_state.rx_loaded || prof_state.rx_pending_valid;
  assign ctrl_ok = !(pwdata[0] && !(enable_fits_tx && has_profile_tx)) &&
      !(pwdata[1] && !(enable_fits_rx && has_profile_rx));

  // Decide the access outcome
  logic mapped;
  logic read_only;
  logic local_error;
  logic write_done;

  assign mapped = in_window || (top_page && (hit_id || hit_ctrl || hit_cmd || hit_status ||
      hit_irq_status || hit_irq_enable || hit_tx_select || hit_rx_select || hit_select_status ||
      hit_framer_cfg || hit_aw_word || hit_stats));
  assign read_only = hit_id || hit_status || hit_select_status || hit_stats;

  always_comb begin
    local_error = 1'b0;
    if (!mapped || strobe_error) local_error = 1'b1;
    else if (pwrite && !in_window) begin
      if (read_only) local_error = 1'b1;
      if (hit_framer_cfg && !framer_cfg_ok) local_error = 1'b1;
      if (hit_aw_word && !sides_idle) local_error = 1'b1;
      if (hit_ctrl && !ctrl_ok) local_error = 1'b1;
    end
  end

  assign pready = access && !(prof_req.valid && prof_rsp.stall);
  assign pslverr = pready && (prof_req.valid ? prof_rsp.error : local_error);
  assign write_done = pready && pwrite && !pslverr;

  // Write control, framer settings and interrupt enables
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  czf_sel_e select_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= '0;
      ctrl.aw_word <= AW_WORD_RESET;
      ctrl.aw_len <= AW_LEN_RESET;
      ctrl.tolerance <= TOLERANCE_RESET;
      ctrl.presync <= PRESYNC_RESET;
      ctrl.loss <= LOSS_RESET;
      irq_enable <= '0;
    end else if (write_done) begin
      if (hit_ctrl) begin
        ctrl.tx_enable <= pwdata[0];
        ctrl.rx_enable <= pwdata[1];
      end
      if (hit_framer_cfg) begin
        ctrl.aw_len <= new_aw_len;
        ctrl.tolerance <= new_tolerance;
        ctrl.presync <= new_presync;
        ctrl.loss <= new_loss;
      end
      for (int word = 0; word < int'(AW_WORDS); word++) begin
        if (hit_aw_word && (address[3:2] == 2'(word))) begin
          ctrl.aw_word[word*APB_DATA_W+:APB_DATA_W] <= pwdata;
        end
      end
      if (hit_irq_enable) irq_enable <= pwdata[IRQ_W-1:0];
    end
  end

  // Keep the result of every select, accepted or refused
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) select_status <= SEL_ACCEPTED;
    else if (pready && prof_req.valid && prof_req.select) select_status <= prof_rsp.select_code;
  end

  // Collect interrupt causes, a new event wins over a clear
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_LOCK_GAINED] = rx_event.lock_gained;
    irq_set[IRQ_LOCK_LOST] = rx_event.lock_lost;
    irq_set[IRQ_UNCORRECTABLE] = cw_event_valid && cw_event.uncorrectable;
    irq_set[IRQ_VALIDATION_DONE] = prof_state.validation_done;
    irq_set[IRQ_RX_SWITCH_DONE] = prof_state.rx_switch_done;
    irq_set[IRQ_TX_SWITCH_DONE] = prof_state.tx_switch_done;
    if (!prof_state.ready) irq_set = '0;
    irq_clear = (write_done && hit_irq_status) ? pwdata[IRQ_W-1:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_status <= '0;
    else irq_status <= (irq_status & ~irq_clear) | irq_set;
  end

  assign irq = |(irq_status & irq_enable);

  // Count statistics
  logic snapshot;
  logic stats_clear;

  assign snapshot = write_done && hit_cmd && pwdata[0];
  assign stats_clear = write_done && hit_cmd && pwdata[1];

  czf_stats #(
      .CFG(CFG),
      .rx_event_t(rx_event_t),
      .cw_event_t(cw_event_t)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .rx_event(rx_event),
      .cw_event_valid(cw_event_valid),
      .cw_event(cw_event),
      .snapshot(snapshot),
      .clear(stats_clear),
      .read_address(address),
      .read_hit(stats_hit),
      .read_data(stats_data)
  );

  // Select read data
  logic [APB_DATA_W-1:0] status_word;
  logic [ PROFILE_W-1:0] tx_select;
  logic [ PROFILE_W-1:0] rx_select;

  always_comb begin
    status_word = '0;
    status_word[1:0] = rx_state;
    status_word[2] = (rx_state == RX_LOCK);
    status_word[3] = tx_idle;
    status_word[4] = rx_idle;
    status_word[5] = prof_state.tx_pending_valid;
    status_word[6] = prof_state.rx_pending_valid;
    status_word[7] = prof_state.ready;
    status_word[9:8] = prof_state.tx_active;
    status_word[11:10] = prof_state.tx_pending_valid ? prof_state.tx_pending : '0;
    status_word[13:12] = prof_state.rx_active;
    status_word[15:14] = prof_state.rx_pending_valid ? prof_state.rx_pending : '0;
    status_word[16] = prof_state.validator_busy;
    status_word[17] = !prof_state.tx_loaded;
    status_word[18] = !prof_state.rx_loaded;
  end

  assign tx_select = prof_state.tx_pending_valid ? prof_state.tx_pending : prof_state.tx_active;
  assign rx_select = prof_state.rx_pending_valid ? prof_state.rx_pending : prof_state.rx_active;

  always_comb begin
    prdata = '0;
    if (pready && !pslverr && !pwrite) begin
      if (in_window) prdata = prof_rsp.rdata;
      else if (hit_id) prdata = CZF_ID;
      else if (hit_ctrl) prdata = APB_DATA_W'({ctrl.rx_enable, ctrl.tx_enable});
      else if (hit_status) prdata = status_word;
      else if (hit_irq_status) prdata = APB_DATA_W'(irq_status);
      else if (hit_irq_enable) prdata = APB_DATA_W'(irq_enable);
      else if (hit_tx_select) prdata = APB_DATA_W'(tx_select);
      else if (hit_rx_select) prdata = APB_DATA_W'(rx_select);
      else if (hit_select_status) prdata = APB_DATA_W'(select_status);
      else if (hit_framer_cfg) begin
        prdata[7:0]   = ctrl.aw_len;
        prdata[12:8]  = ctrl.tolerance;
        prdata[19:16] = ctrl.presync;
        prdata[23:20] = ctrl.loss;
      end else if (hit_aw_word) prdata = ctrl.aw_word[address[3:2]*APB_DATA_W+:APB_DATA_W];
      else if (hit_stats) prdata = stats_data;
    end
  end

`ifndef SYNTHESIS
  // Check the APB protocol
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("czf_regs: pready outside an access phase");
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("czf_regs: setup phase not followed by an access phase");
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pready |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )))
  else $error("czf_regs: address or data changed during an access");
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // Check nothing completes before the default profile is loaded
  assert property (@(posedge clk) disable iff (!rst_n) !prof_state.ready |-> !pready);

  // Check an enabled side has a profile or is loading one
  assert property (@(posedge clk) disable iff (!rst_n)
      prof_state.ready && ctrl.tx_enable |-> prof_state.tx_loaded || prof_state.tx_pending_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      prof_state.ready && ctrl.rx_enable |-> prof_state.rx_loaded || prof_state.rx_pending_valid);

  // Check the alignment word stays shorter than k of every profile a running side uses. The
  // select and FRAMER_CFG rules keep this, so the CTRL refusal for the length is only a guard.
  assert property (@(posedge clk) disable iff (!rst_n)
      prof_state.ready && ctrl.tx_enable |-> enable_fits_tx);
  assert property (@(posedge clk) disable iff (!rst_n)
      prof_state.ready && ctrl.rx_enable |-> enable_fits_rx);

  // Check framer settings stay legal
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctrl.aw_len >= AW_LEN_W'(AW_MIN)) && (32'(ctrl.aw_len) <= AW_LEN_MAX) &&
      (ctrl.presync != '0) && (ctrl.loss != '0));
`endif

endmodule
