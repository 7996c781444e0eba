// Profile switch drain proof harness

module czf_switch_formal
  import czf_pkg::*;
  import czf_regs_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter bit HELD_CONTRACT = 1'b0
) (
    input logic                                      clk,
    input logic                                      reset_request,
    input logic                                      table_ready,
    input logic                                      block_ready,
    input logic                                      select_valid,
    input logic                                      select_rx,
    input logic             [         PROFILE_W-1:0] select_profile,
    input czf_prof_hdr_t    [CFG.NUM_PROFILES-1:0]   headers,
    input logic                                      read_ready,
    input czf_prof_entry_t                           read_data,
    input logic                                      tx_held,
    input logic                                      rx_held,
    input logic                                      dispatch_idle,
    input logic             [     CFG.NUM_CORES-1:0] core_idle,
    input logic             [     CFG.NUM_CORES-1:0] ibuf_free,
    input logic             [     CFG.NUM_CORES-1:0] [CFG.TAG_W-1:0] decode_tag
);

  localparam int unsigned CORES = CFG.NUM_CORES;

  logic rst_n;
  logic started = 1'b0;

  czf_core_status_t [CORES-1:0] core_status;
  logic read_valid;
  logic [PROFILE_W-1:0] read_profile;
  logic [P_ROW_W-1:0] read_row;
  logic [P_INDEX_W-1:0] read_index;
  logic [PROFILE_W-1:0] tx_active;
  logic [PROFILE_W-1:0] rx_active;
  logic tx_loaded;
  logic rx_loaded;
  logic tx_pending_valid;
  logic rx_pending_valid;
  logic [PROFILE_W-1:0] tx_pending;
  logic [PROFILE_W-1:0] rx_pending;
  logic tx_switch_done;
  logic rx_switch_done;
  czf_code_hdr_t tx_hdr;
  czf_code_hdr_t rx_hdr;
  logic tx_sched_valid;
  czf_sched_entry_t tx_sched_entry;
  logic rx_sched_valid;
  czf_sched_entry_t rx_sched_entry;
  logic tx_hold;
  logic rx_hold;

  // Hold reset in the first cycle, then let it come at any time
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && reset_request;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      core_status[core] = '0;
      core_status[core].idle = core_idle[core];
      core_status[core].ibuf_free = ibuf_free[core];
      core_status[core].decode_tag = decode_tag[core];
    end
  end

  czf_switch #(
      .CFG(CFG)
  ) u_switch (
      .clk(clk),
      .rst_n(rst_n),
      .table_ready(table_ready),
      .block_ready(block_ready),
      .select_valid(select_valid),
      .select_rx(select_rx),
      .select_profile(select_profile),
      .headers(headers),
      .read_valid(read_valid),
      .read_ready(read_ready),
      .read_profile(read_profile),
      .read_row(read_row),
      .read_index(read_index),
      .read_data(read_data),
      .tx_active(tx_active),
      .rx_active(rx_active),
      .tx_loaded(tx_loaded),
      .rx_loaded(rx_loaded),
      .tx_pending_valid(tx_pending_valid),
      .rx_pending_valid(rx_pending_valid),
      .tx_pending(tx_pending),
      .rx_pending(rx_pending),
      .tx_switch_done(tx_switch_done),
      .rx_switch_done(rx_switch_done),
      .tx_hdr(tx_hdr),
      .rx_hdr(rx_hdr),
      .tx_sched_valid(tx_sched_valid),
      .tx_sched_entry(tx_sched_entry),
      .rx_sched_valid(rx_sched_valid),
      .rx_sched_entry(rx_sched_entry),
      .tx_hold(tx_hold),
      .tx_held(tx_held),
      .rx_hold(rx_hold),
      .rx_held(rx_held),
      .dispatch_idle(dispatch_idle),
      .core_status(core_status)
  );

  // Take a select only for a side without a pending switch, as the register block does
  assume property (@(posedge clk) !select_valid
      || (select_rx ? !rx_pending_valid : !tx_pending_valid));

  // Drained receive side as the switch must see it
  logic rx_drained;
  logic rx_drained_before;
  logic tx_drained_before;
  logic rx_quiet;
  logic tx_quiet;
  czf_code_hdr_t rx_hdr_before;
  czf_code_hdr_t tx_hdr_before;
  logic [PROFILE_W-1:0] rx_active_before;
  logic [PROFILE_W-1:0] tx_active_before;
  logic rx_hold_before;
  logic tx_hold_before;

  assign rx_drained = rx_held && dispatch_idle && (core_idle == '1) && (ibuf_free == '1);

  // Mark a hold window once its side has been drained for two cycles in a row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_drained_before <= 1'b0;
      tx_drained_before <= 1'b0;
      rx_quiet <= 1'b0;
      tx_quiet <= 1'b0;
      rx_hdr_before <= '0;
      tx_hdr_before <= '0;
      rx_active_before <= '0;
      tx_active_before <= '0;
      rx_hold_before <= 1'b0;
      tx_hold_before <= 1'b0;
    end else begin
      rx_drained_before <= rx_hold && rx_drained;
      tx_drained_before <= tx_hold && tx_held;
      rx_quiet <= rx_hold && (rx_quiet || (rx_drained && rx_drained_before));
      tx_quiet <= tx_hold && (tx_quiet || (tx_held && tx_drained_before));
      rx_hdr_before <= rx_hdr;
      tx_hdr_before <= tx_hdr;
      rx_active_before <= rx_active;
      tx_active_before <= tx_active;
      rx_hold_before <= rx_hold;
      tx_hold_before <= tx_hold;
    end
  end

  // Invariants of the side and broadcast states, proved with the properties
  localparam logic [1:0] SIDE_BROADCAST = 2'd2;
  localparam logic [1:0] BCAST_IDLE = 2'd0;
  localparam logic [1:0] BCAST_UNUSED = 2'd3;

  logic bcast_busy;
  logic [1:0] side_broadcast;
  logic [1:0] quiet;

  assign bcast_busy = (2'(u_switch.bcast_state) != BCAST_IDLE);
  assign quiet = {rx_quiet, tx_quiet};
  for (genvar side = 0; side < 2; side++) begin : g_side
    assign side_broadcast[side] = (2'(u_switch.side_state[side]) == SIDE_BROADCAST);
    assert property (@(posedge clk) !rst_n
        || side_broadcast[side] == (bcast_busy && u_switch.bcast_sides[side]));
    assert property (@(posedge clk) !rst_n || !side_broadcast[side] || quiet[side]);
  end
  assert property (@(posedge clk) !rst_n || 2'(u_switch.bcast_state) != BCAST_UNUSED);
  assert property (@(posedge clk) !rst_n || !u_switch.tag_valid || bcast_busy);
  assert property (@(posedge clk) !rst_n || !(tx_sched_valid || rx_sched_valid) || bcast_busy);
  assert property (@(posedge clk) !rst_n || !u_switch.drained_q[1] || rx_drained_before);
  assert property (@(posedge clk) !rst_n || !u_switch.drained_q[0] || tx_drained_before);
  assert property (@(posedge clk) !rst_n || !rx_sched_valid || u_switch.bcast_sides[1]);
  assert property (@(posedge clk) !rst_n || !tx_sched_valid || u_switch.bcast_sides[0]);

  // Broadcast and change the header only inside a drained hold window
  assert property (@(posedge clk) !rst_n || !rx_sched_valid || (rx_hold && rx_quiet));
  assert property (@(posedge clk) !rst_n || !tx_sched_valid || (tx_hold && tx_quiet));
  assert property (@(posedge clk) !rst_n || !started || (rx_hdr == rx_hdr_before
      && rx_active == rx_active_before) || (rx_hold_before && rx_quiet));
  assert property (@(posedge clk) !rst_n || !started || (tx_hdr == tx_hdr_before
      && tx_active == tx_active_before) || (tx_hold_before && tx_quiet));

  // Release the hold only after the broadcast
  assert property (@(posedge clk) !rst_n || !(rx_hold_before && !rx_hold) || rx_switch_done);
  assert property (@(posedge clk) !rst_n || !(tx_hold_before && !tx_hold) || tx_switch_done);

  if (HELD_CONTRACT) begin : g_contract
    // Keep a drained side drained while its hold stays up, as the framer, dispatcher and cores do
    assume property (@(posedge clk) !(rx_hold_before && rx_hold && rx_quiet) || rx_drained);
    assume property (@(posedge clk) !(tx_hold_before && tx_hold && tx_quiet) || tx_held);

    // See the side drained in every cycle of the broadcast
    assert property (@(posedge clk) !rst_n || !rx_sched_valid || rx_drained);
    assert property (@(posedge clk) !rst_n || !tx_sched_valid || tx_held);
  end

  // Reach a receive switch after the reset load, and a transmit switch alone
  cover property (@(posedge clk) rst_n && rx_switch_done && rx_active == PROFILE_W'(2));
  cover property (@(posedge clk) rst_n && tx_switch_done && !rx_hold && tx_active == PROFILE_W'(1));

endmodule
