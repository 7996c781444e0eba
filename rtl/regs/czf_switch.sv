// Profile switch sequencing and schedule broadcast

module czf_switch
  import czf_pkg::*;
  import czf_regs_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type hdr_t = czf_code_hdr_t,
    parameter type sched_t = czf_sched_entry_t,
    parameter type status_t = czf_core_status_t,
    parameter type prof_hdr_t = czf_prof_hdr_t,
    parameter type prof_entry_t = czf_prof_entry_t,
    parameter logic RESET_LOAD = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic table_ready,
    input logic block_ready,

    // Accepted select
    input logic                 select_valid,
    input logic                 select_rx,
    input logic [PROFILE_W-1:0] select_profile,

    // Profile table
    input  prof_hdr_t   [CFG.NUM_PROFILES-1:0] headers,
    output logic                               read_valid,
    input  logic                               read_ready,
    output logic        [       PROFILE_W-1:0] read_profile,
    output logic        [         P_ROW_W-1:0] read_row,
    output logic        [       P_INDEX_W-1:0] read_index,
    input  prof_entry_t                        read_data,

    // Side state
    output logic [PROFILE_W-1:0] tx_active,
    output logic [PROFILE_W-1:0] rx_active,
    output logic                 tx_loaded,
    output logic                 rx_loaded,
    output logic                 tx_pending_valid,
    output logic                 rx_pending_valid,
    output logic [PROFILE_W-1:0] tx_pending,
    output logic [PROFILE_W-1:0] rx_pending,
    output logic                 tx_switch_done,
    output logic                 rx_switch_done,

    // Datapaths
    output hdr_t                        tx_hdr,
    output hdr_t                        rx_hdr,
    output logic                        tx_sched_valid,
    output sched_t                      tx_sched_entry,
    output logic                        rx_sched_valid,
    output sched_t                      rx_sched_entry,
    output logic                        tx_hold,
    input  logic                        tx_held,
    output logic                        rx_hold,
    input  logic                        rx_held,
    input  logic                        dispatch_idle,
    input  status_t [CFG.NUM_CORES-1:0] core_status
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned SIDE_TX = 0;
  localparam int unsigned SIDE_RX = 1;

  typedef enum logic [1:0] {
    S_IDLE,
    S_HOLD,
    S_BROADCAST,
    S_RELEASE
  } side_state_e;

  typedef enum logic [1:0] {
    B_IDLE,
    B_READ,
    B_DRAIN
  } bcast_state_e;

  side_state_e [SIDES-1:0] side_state;
  logic [SIDES-1:0] pending_valid;
  logic [SIDES-1:0][PROFILE_W-1:0] pending;
  logic [SIDES-1:0][PROFILE_W-1:0] active;
  logic [SIDES-1:0] loaded;
  logic [SIDES-1:0] drained;
  logic [SIDES-1:0] drained_q;
  logic [SIDES-1:0] request;
  logic [SIDES-1:0] held;

  bcast_state_e bcast_state;
  logic [SIDES-1:0] bcast_sides;
  logic [PROFILE_W-1:0] bcast_profile;
  logic bcast_start;
  logic [SIDES-1:0] start_sides;
  logic [PROFILE_W-1:0] start_profile;
  logic bcast_finish;

  // Wait for the dispatcher and every core on the receive side
  logic cores_drained;

  always_comb begin
    cores_drained = 1'b1;
    for (int core = 0; core < int'(CFG.NUM_CORES); core++) begin
      if (!core_status[core].idle || !core_status[core].ibuf_free) cores_drained = 1'b0;
    end
  end

  assign held[SIDE_TX] = tx_held;
  assign held[SIDE_RX] = rx_held;
  assign drained[SIDE_TX] = tx_held;
  assign drained[SIDE_RX] = rx_held && dispatch_idle && cores_drained;

  // A side asks for the broadcast once drained for two cycles in a row, so
  // that a status flag one cycle behind a commit cannot open the window
  always_comb begin
    for (int side = 0; side < int'(SIDES); side++) begin
      request[side] = (side_state[side] == S_HOLD) && drained[side] && drained_q[side] &&
          table_ready;
    end
  end

  // Sequence each side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_state <= {S_IDLE, S_IDLE};
      pending_valid <= {SIDES{RESET_LOAD}};
      pending <= '0;
      drained_q <= '0;
    end else begin
      for (int side = 0; side < int'(SIDES); side++) begin
        drained_q[side] <= (side_state[side] == S_HOLD) && drained[side];
        unique case (side_state[side])
          S_IDLE: if (pending_valid[side]) side_state[side] <= S_HOLD;
          S_HOLD: if (bcast_start && start_sides[side]) side_state[side] <= S_BROADCAST;
          S_BROADCAST: begin
            if (bcast_finish && bcast_sides[side]) begin
              side_state[side] <= S_RELEASE;
              pending_valid[side] <= 1'b0;
            end
          end
          S_RELEASE: side_state[side] <= S_IDLE;
          default: side_state[side] <= S_IDLE;
        endcase
      end
      if (select_valid) begin
        pending_valid[select_rx] <= 1'b1;
        pending[select_rx] <= select_profile;
      end
    end
  end

  assign tx_hold = (side_state[SIDE_TX] == S_HOLD) || (side_state[SIDE_TX] == S_BROADCAST);
  assign rx_hold = (side_state[SIDE_RX] == S_HOLD) || (side_state[SIDE_RX] == S_BROADCAST);
  assign tx_switch_done = (side_state[SIDE_TX] == S_RELEASE);
  assign rx_switch_done = (side_state[SIDE_RX] == S_RELEASE);
  assign tx_pending_valid = pending_valid[SIDE_TX];
  assign rx_pending_valid = pending_valid[SIDE_RX];
  assign tx_pending = pending[SIDE_TX];
  assign rx_pending = pending[SIDE_RX];
  assign tx_active = active[SIDE_TX];
  assign rx_active = active[SIDE_RX];
  assign tx_loaded = loaded[SIDE_TX];
  assign rx_loaded = loaded[SIDE_RX];

  // Pick the next broadcast. At reset both sides take the default code
  // together, and later a transmit side waiting for the same profile joins
  // the receive broadcast.
  always_comb begin
    bcast_start   = 1'b0;
    start_sides   = '0;
    start_profile = pending[SIDE_RX];
    if (bcast_state == B_IDLE) begin
      if (!block_ready) begin
        bcast_start = request[SIDE_TX] && request[SIDE_RX];
        start_sides = '1;
      end else if (request[SIDE_RX]) begin
        bcast_start = 1'b1;
        start_sides[SIDE_RX] = 1'b1;
        start_sides[SIDE_TX] = request[SIDE_TX] && (pending[SIDE_TX] == pending[SIDE_RX]);
      end else if (request[SIDE_TX]) begin
        bcast_start = 1'b1;
        start_sides[SIDE_TX] = 1'b1;
        start_profile = pending[SIDE_TX];
      end
    end
  end

  // Walk the schedule in processing order
  prof_hdr_t bcast_hdr;
  logic [P_ROW_W-1:0] position;
  logic [P_INDEX_W-1:0] index;
  logic [P_ROW_W-1:0] row;
  logic read_accept;
  logic last_in_row;
  logic last_position;

  assign bcast_hdr = headers[bcast_profile];
  assign row = bcast_hdr.order[position];
  assign last_in_row = (index == P_INDEX_W'(bcast_hdr.weight[row] - 1'b1));
  assign last_position = (P_MB_W'(position) == bcast_hdr.mb - 1'b1);
  assign read_valid = (bcast_state == B_READ);
  assign read_profile = bcast_profile;
  assign read_row = row;
  assign read_index = index;
  assign read_accept = read_valid && read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_state <= B_IDLE;
      bcast_sides <= '0;
      bcast_profile <= '0;
      position <= '0;
      index <= '0;
    end else begin
      unique case (bcast_state)
        B_IDLE: begin
          position <= '0;
          index <= '0;
          if (bcast_start) begin
            bcast_state   <= B_READ;
            bcast_sides   <= start_sides;
            bcast_profile <= start_profile;
          end
        end
        B_READ: begin
          if (read_accept) begin
            if (last_in_row) begin
              index <= '0;
              position <= position + 1'b1;
              if (last_position) bcast_state <= B_DRAIN;
            end else begin
              index <= index + 1'b1;
            end
          end
        end
        B_DRAIN: if (bcast_finish) bcast_state <= B_IDLE;
        default: bcast_state <= B_IDLE;
      endcase
    end
  end

  // Carry entry tags beside the table read
  logic tag_valid;
  logic tag_first;
  logic tag_last;
  logic [P_ROW_W-1:0] tag_position;
  logic [P_ROW_W-1:0] tag_row;
  logic [P_INDEX_W-1:0] tag_index;
  logic first_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_read <= 1'b0;
      tag_valid <= 1'b0;
      tag_first <= 1'b0;
      tag_last <= 1'b0;
      tag_position <= '0;
      tag_row <= '0;
      tag_index <= '0;
    end else begin
      if (bcast_start) first_read <= 1'b1;
      else if (read_accept) first_read <= 1'b0;
      tag_valid <= read_accept;
      tag_first <= first_read;
      tag_last <= last_in_row && last_position;
      tag_position <= position;
      tag_row <= row;
      tag_index <= index;
    end
  end

  // Convert a header to datapath form
  function automatic hdr_t code_header(input prof_hdr_t table_hdr);
    hdr_t code;
    code = '0;
    code.z = Z_W'(table_hdr.z);
    code.mb = MB_W'(table_hdr.mb);
    code.nb = NB_W'(table_hdr.nb);
    code.kb = NB_W'(table_hdr.nb - P_NB_W'(table_hdr.mb));
    code.iter_limit = table_hdr.iter_limit;
    code.offset = table_hdr.offset;
    for (int slot = 0; slot < int'(CFG.MB_MAX); slot++) begin
      code.order[slot]  = ROW_W'(table_hdr.order[slot]);
      code.weight[slot] = WEIGHT_W'(table_hdr.weight[slot]);
    end
    return code;
  endfunction

  // Drive the broadcast, the header and the active profile change with the first entry
  sched_t sched_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_sched_valid <= 1'b0;
      rx_sched_valid <= 1'b0;
      sched_entry <= '0;
      tx_hdr <= '0;
      rx_hdr <= '0;
      active <= '0;
      loaded <= '0;
    end else begin
      tx_sched_valid <= tag_valid && bcast_sides[SIDE_TX];
      rx_sched_valid <= tag_valid && bcast_sides[SIDE_RX];
      if (tag_valid) begin
        sched_entry.position <= ROW_W'(tag_position);
        sched_entry.row <= ROW_W'(tag_row);
        sched_entry.index <= ENTRY_W'(tag_index);
        sched_entry.column <= COL_W'(read_data.column);
        sched_entry.shift <= SHIFT_W'(read_data.shift);
        sched_entry.last <= tag_last;
      end
      if (tag_valid && tag_first) begin
        if (bcast_sides[SIDE_TX]) begin
          tx_hdr <= code_header(bcast_hdr);
          active[SIDE_TX] <= bcast_profile;
          loaded[SIDE_TX] <= 1'b1;
        end
        if (bcast_sides[SIDE_RX]) begin
          rx_hdr <= code_header(bcast_hdr);
          active[SIDE_RX] <= bcast_profile;
          loaded[SIDE_RX] <= 1'b1;
        end
      end
    end
  end

  assign tx_sched_entry = sched_entry;
  assign rx_sched_entry = sched_entry;
  assign bcast_finish = (bcast_state == B_DRAIN) && (tx_sched_valid || rx_sched_valid) &&
      sched_entry.last;

`ifndef SYNTHESIS
  // Check consumers are held and drained during a broadcast
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sched_valid |-> rx_hold && rx_held && dispatch_idle && cores_drained)
  else $error("czf_switch: receive broadcast while the consumers run");
  assert property (@(posedge clk) disable iff (!rst_n) tx_sched_valid |-> tx_hold && tx_held)
  else $error("czf_switch: transmit broadcast while the encoder runs");

  // Check no select lands on a side with a switch pending
  assert property (@(posedge clk) disable iff (!rst_n) select_valid |-> !pending_valid[select_rx])
  else $error("czf_switch: select while a switch is pending");

  // Check the broadcast stays within the used rows
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (P_MB_W'(position) < bcast_hdr.mb) && (P_MB_W'(row) < bcast_hdr.mb) &&
      (32'(index) < 32'(bcast_hdr.weight[row])));

  // Check hold and held stay up through the broadcast
  for (genvar side = 0; side < int'(SIDES); side++) begin : gen_side_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        (side_state[side] == S_BROADCAST) |-> pending_valid[side]);
    assert property (@(posedge clk) disable iff (!rst_n)
        (side_state[side] == S_BROADCAST) |-> held[side]);
  end
`endif

endmodule
