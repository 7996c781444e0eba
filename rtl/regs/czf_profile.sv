// Code profile table

module czf_profile
  import czf_pkg::*;
  import czf_regs_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type hdr_t = czf_code_hdr_t,
    parameter type sched_t = czf_sched_entry_t,
    parameter type status_t = czf_core_status_t,
    parameter type prof_req_t = czf_prof_req_t,
    parameter type prof_rsp_t = czf_prof_rsp_t,
    parameter type prof_state_t = czf_prof_state_t,
    parameter type prof_hdr_t = czf_prof_hdr_t,
    parameter type prof_entry_t = czf_prof_entry_t
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input  prof_req_t                  prof_req,
    output prof_rsp_t                  prof_rsp,
    output prof_state_t                prof_state,
    input  logic        [AW_LEN_W-1:0] aw_len,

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

  localparam int unsigned PROFILES = CFG.NUM_PROFILES;
  localparam int unsigned ENTRY_BITS = $bits(prof_entry_t);
  localparam int unsigned LOAD_W = $clog2(czf_default_code_pkg::DEFAULT_ENTRIES);

  // Build the default header, the reset value of profile 0
  function automatic prof_hdr_t default_header();
    prof_hdr_t header;
    header = '0;
    header.z = P_Z_W'(czf_default_code_pkg::DEFAULT_Z);
    header.mb = P_MB_W'(czf_default_code_pkg::DEFAULT_MB);
    header.nb = P_NB_W'(czf_default_code_pkg::DEFAULT_NB);
    header.iter_limit = P_ITER_W'(czf_default_code_pkg::DEFAULT_ITER_LIMIT);
    header.offset = P_OFFSET_W'(czf_default_code_pkg::DEFAULT_OFFSET);
    for (int row = 0; row < int'(P_ROWS); row++) begin
      header.order[row]  = P_ROW_W'(czf_default_code_pkg::DEFAULT_ORDER[row]);
      header.weight[row] = P_WEIGHT_W'(czf_default_code_pkg::DEFAULT_WEIGHT[row]);
    end
    return header;
  endfunction

  localparam prof_hdr_t DEFAULT_HEADER = default_header();

  // A build whose cores are smaller than the default code keeps the code in
  // profile 0 with the status validation would give, and starts with no profile
  localparam logic DEFAULT_FITS = (czf_default_code_pkg::DEFAULT_Z <= CFG.Z_MAX);
  localparam czf_pstat_e DEFAULT_STATUS = DEFAULT_FITS ? PSTAT_VALID : PSTAT_BAD_Z;

  prof_hdr_t [PROFILES-1:0] headers;
  czf_pstat_e [PROFILES-1:0] status;
  logic [PROFILES-1:0][P_K_W-1:0] k_bits;

  // Declare one table RAM per profile
  logic [PROFILES-1:0] ram_write;
  logic [PROFILES-1:0][P_TABLE_ADDR_W-1:0] ram_write_addr;
  logic [PROFILES-1:0][ENTRY_BITS-1:0] ram_write_data;
  logic [PROFILES-1:0] ram_read;
  logic [PROFILES-1:0][P_TABLE_ADDR_W-1:0] ram_read_addr;
  logic [PROFILES-1:0][ENTRY_BITS-1:0] ram_read_data;

  // Track the switch state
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
  logic ready;

  // Load the default code into profile 0
  typedef enum logic {
    L_WRITE,
    L_DONE
  } load_state_e;

  load_state_e load_state;
  logic [LOAD_W-1:0] load_count;
  logic [P_ROW_W-1:0] load_row;
  logic [P_INDEX_W-1:0] load_index;
  logic [P_ROW_W-1:0] load_row_previous;
  logic [P_INDEX_W-1:0] load_index_previous;
  prof_entry_t load_entry;
  logic table_ready;

  assign load_row = P_ROW_W'(czf_default_code_pkg::DEFAULT_ROW[load_count]);
  assign load_index = ((load_count == '0) || (load_row != load_row_previous)) ? '0 :
      load_index_previous + 1'b1;
  assign load_entry.column = P_COLUMN_W'(czf_default_code_pkg::DEFAULT_COLUMN[load_count]);
  assign load_entry.shift = P_SHIFT_W'(czf_default_code_pkg::DEFAULT_SHIFT[load_count]);
  assign table_ready = (load_state == L_DONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state <= L_WRITE;
      load_count <= '0;
      load_row_previous <= '0;
      load_index_previous <= '0;
    end else if (load_state == L_WRITE) begin
      load_count <= load_count + 1'b1;
      load_row_previous <= load_row;
      load_index_previous <= load_index;
      if (32'(load_count) == czf_default_code_pkg::DEFAULT_ENTRIES - 1) load_state <= L_DONE;
    end
  end

  // Raise ready once the default code is active on both sides
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready <= 1'b0;
    else if (table_ready && !tx_pending_valid && !rx_pending_valid) ready <= 1'b1;
  end

  // Decode the window offset
  logic window;
  logic [PROFILE_W-1:0] profile;
  logic [P_OFFSET_ADDR_W-1:0] offset;
  logic hit_z;
  logic hit_dim;
  logic hit_decode;
  logic hit_order_low;
  logic hit_order_high;
  logic hit_commit;
  logic hit_status;
  logic hit_weight;
  logic hit_entry;
  logic [P_ROW_W-1:0] weight_row;
  logic [P_TABLE_ADDR_W-1:0] entry_addr;
  logic mapped;

  assign window = prof_req.valid && !prof_req.select;
  assign profile = prof_req.profile;
  assign offset = prof_req.offset;
  assign hit_z = (offset == PREG_Z);
  assign hit_dim = (offset == PREG_DIM);
  assign hit_decode = (offset == PREG_DECODE);
  assign hit_order_low = (offset == PREG_ORDER_LO);
  assign hit_order_high = (offset == PREG_ORDER_HI);
  assign hit_commit = (offset == PREG_COMMIT);
  assign hit_status = (offset == PREG_STATUS);
  assign hit_weight = (offset[11:6] == PREG_WEIGHT0[11:6]);
  assign hit_entry = offset[11];
  assign weight_row = offset[5:2];
  assign entry_addr = offset[10:2];
  assign mapped = hit_z || hit_dim || hit_decode || hit_order_low || hit_order_high ||
      hit_commit || hit_status || hit_weight || hit_entry;

  // Refuse writes to profiles in use or under validation
  logic in_use;
  logic validator_busy;
  logic validator_start;
  logic [PROFILE_W-1:0] validator_profile;
  logic window_error;
  logic window_write;
  logic commit;

  assign in_use = (tx_loaded && (tx_active == profile)) || (rx_loaded && (rx_active == profile)) ||
      (tx_pending_valid && (tx_pending == profile)) ||
      (rx_pending_valid && (rx_pending == profile));

  // Entry reads of the profile under validation are refused, so that the
  // validator owns its table port and finishes in a fixed time
  logic entry_read_refused;

  assign entry_read_refused = hit_entry && (status[profile] == PSTAT_BUSY);

  always_comb begin
    window_error = !mapped;
    if (!prof_req.write && entry_read_refused) window_error = 1'b1;
    if (prof_req.write) begin
      if (hit_status || in_use || (status[profile] == PSTAT_BUSY)) window_error = 1'b1;
      if (hit_commit && validator_busy) window_error = 1'b1;
    end
  end

  assign window_write = window && prof_req.write && !window_error;
  assign commit = window_write && hit_commit;

  // Hold entry reads one wait state for the RAM
  logic entry_read_issued;
  logic entry_read_issue;

  assign entry_read_issue = window && !prof_req.write && hit_entry && !entry_read_refused &&
      !entry_read_issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entry_read_issued <= 1'b0;
    else entry_read_issued <= entry_read_issue;
  end

  // Check a select
  logic select_write;
  logic select_pending;
  logic select_accept;
  czf_sel_e select_code;

  assign select_write   = prof_req.valid && prof_req.select && prof_req.write;
  assign select_pending = prof_req.select_rx ? rx_pending_valid : tx_pending_valid;

  always_comb begin
    select_code = SEL_ACCEPTED;
    if (select_pending) select_code = SEL_PENDING;
    else if (status[profile] != PSTAT_VALID) select_code = SEL_NOT_VALID;
    else if (P_K_W'(aw_len) >= k_bits[profile]) select_code = SEL_ALIGN_TOO_LONG;
  end

  assign select_accept = select_write && (select_code == SEL_ACCEPTED);

  // Answer the access
  prof_entry_t apb_entry;

  assign apb_entry = ram_read_data[profile];

  always_comb begin
    prof_rsp = '0;
    prof_rsp.select_code = select_code;
    if (prof_req.select) prof_rsp.error = (select_code != SEL_ACCEPTED);
    else begin
      prof_rsp.error = window_error;
      prof_rsp.stall = entry_read_issue;
      if (!prof_req.write) begin
        if (hit_z) prof_rsp.rdata = APB_DATA_W'(headers[profile].z);
        if (hit_dim) begin
          prof_rsp.rdata[4:0]  = headers[profile].mb;
          prof_rsp.rdata[14:8] = headers[profile].nb;
        end
        if (hit_decode) begin
          prof_rsp.rdata[4:0]  = headers[profile].iter_limit;
          prof_rsp.rdata[11:8] = headers[profile].offset;
        end
        if (hit_order_low) prof_rsp.rdata = headers[profile].order[7:0];
        if (hit_order_high) prof_rsp.rdata = headers[profile].order[15:8];
        if (hit_status) prof_rsp.rdata = APB_DATA_W'(status[profile]);
        if (hit_weight) prof_rsp.rdata = APB_DATA_W'(headers[profile].weight[weight_row]);
        if (hit_entry) begin
          prof_rsp.rdata[5:0]   = apb_entry.column;
          prof_rsp.rdata[24:16] = apb_entry.shift;
        end
      end
    end
  end

  // Write header fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headers <= '0;
      headers[0] <= DEFAULT_HEADER;
    end else if (window_write) begin
      if (hit_z) headers[profile].z <= prof_req.wdata[8:0];
      if (hit_dim) begin
        headers[profile].mb <= prof_req.wdata[4:0];
        headers[profile].nb <= prof_req.wdata[14:8];
      end
      if (hit_decode) begin
        headers[profile].iter_limit <= prof_req.wdata[4:0];
        headers[profile].offset <= prof_req.wdata[11:8];
      end
      if (hit_order_low) headers[profile].order[7:0] <= prof_req.wdata;
      if (hit_order_high) headers[profile].order[15:8] <= prof_req.wdata;
      if (hit_weight) headers[profile].weight[weight_row] <= prof_req.wdata[5:0];
    end
  end

  // Compute k of every profile for the alignment length checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) k_bits <= '0;
    else begin
      for (int index = 0; index < int'(PROFILES); index++) begin
        k_bits[index] <= P_K_W'(headers[index].nb - P_NB_W'(headers[index].mb)) *
            P_K_W'(headers[index].z);
      end
    end
  end

  // Start the validator one cycle after a commit
  logic validator_active;
  logic validator_done;
  czf_pstat_e validator_result;
  logic validator_read_valid;
  logic validator_read_ready;
  logic [P_ROW_W-1:0] validator_read_row;
  logic [P_INDEX_W-1:0] validator_read_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      validator_start   <= 1'b0;
      validator_profile <= '0;
    end else begin
      validator_start <= commit;
      if (commit) validator_profile <= profile;
    end
  end

  assign validator_busy = validator_start || validator_active;
  assign validator_read_ready = 1'b1;

  czf_validator #(
      .CFG(CFG),
      .hdr_t(prof_hdr_t),
      .entry_t(prof_entry_t)
  ) u_validator (
      .clk(clk),
      .rst_n(rst_n),
      .start(validator_start),
      .hdr(headers[validator_profile]),
      .busy(validator_active),
      .done(validator_done),
      .result(validator_result),
      .read_valid(validator_read_valid),
      .read_ready(validator_read_ready),
      .read_row(validator_read_row),
      .read_index(validator_read_index),
      .read_data(ram_read_data[validator_profile])
  );

  // Update profile status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(PROFILES); index++) status[index] <= PSTAT_UNCOMMITTED;
    end else begin
      if (load_state == L_WRITE && (32'(load_count) == czf_default_code_pkg::DEFAULT_ENTRIES - 1))
      begin
        status[0] <= DEFAULT_STATUS;
      end
      if (window_write) status[profile] <= hit_commit ? PSTAT_BUSY : PSTAT_UNCOMMITTED;
      if (validator_done) status[validator_profile] <= validator_result;
    end
  end

  // Sequence switches and broadcast schedules
  logic switch_read_valid;
  logic switch_read_ready;
  logic [PROFILE_W-1:0] switch_read_profile;
  logic [PROFILE_W-1:0] switch_data_profile;
  logic [P_ROW_W-1:0] switch_read_row;
  logic [P_INDEX_W-1:0] switch_read_index;

  assign switch_read_ready = !(entry_read_issue && (profile == switch_read_profile));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) switch_data_profile <= '0;
    else switch_data_profile <= switch_read_profile;
  end

  czf_switch #(
      .CFG(CFG),
      .hdr_t(hdr_t),
      .sched_t(sched_t),
      .status_t(status_t),
      .prof_hdr_t(prof_hdr_t),
      .prof_entry_t(prof_entry_t),
      .RESET_LOAD(DEFAULT_FITS)
  ) u_switch (
      .clk(clk),
      .rst_n(rst_n),
      .table_ready(table_ready),
      .block_ready(ready),
      .select_valid(select_accept),
      .select_rx(prof_req.select_rx),
      .select_profile(profile),
      .headers(headers),
      .read_valid(switch_read_valid),
      .read_ready(switch_read_ready),
      .read_profile(switch_read_profile),
      .read_row(switch_read_row),
      .read_index(switch_read_index),
      .read_data(ram_read_data[switch_data_profile]),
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

  // Share each table port. APB reads go first and stall the broadcast for a
  // cycle. The validator and the broadcast never use the same table, and APB
  // never reads the table under validation.
  always_comb begin
    for (int index = 0; index < int'(PROFILES); index++) begin
      ram_write[index] = window_write && hit_entry && (profile == PROFILE_W'(index));
      ram_write_addr[index] = entry_addr;
      ram_write_data[index] = {prof_req.wdata[24:16], prof_req.wdata[5:0]};
      ram_read[index] = 1'b0;
      ram_read_addr[index] = {validator_read_row, validator_read_index};
      if (entry_read_issue && (profile == PROFILE_W'(index))) begin
        ram_read[index] = 1'b1;
        ram_read_addr[index] = entry_addr;
      end else if (switch_read_valid && (switch_read_profile == PROFILE_W'(index))) begin
        ram_read[index] = 1'b1;
        ram_read_addr[index] = {switch_read_row, switch_read_index};
      end else if (validator_read_valid && (validator_profile == PROFILE_W'(index))) begin
        ram_read[index] = 1'b1;
      end
    end
    if (load_state == L_WRITE) begin
      ram_write[0] = 1'b1;
      ram_write_addr[0] = {load_row, load_index};
      ram_write_data[0] = load_entry;
    end
  end

  for (genvar index = 0; index < int'(PROFILES); index++) begin : gen_table
    czf_ram_1r1w #(
        .WIDTH(ENTRY_BITS),
        .DEPTH(P_TABLE_DEPTH),
        .WRITE_THROUGH(1'b0)
    ) u_table (
        .clk(clk),
        .wr_en(ram_write[index]),
        .wr_addr(ram_write_addr[index]),
        .wr_data(ram_write_data[index]),
        .rd_en(ram_read[index]),
        .rd_addr(ram_read_addr[index]),
        .rd_data(ram_read_data[index])
    );
  end

  // Report state to the registers
  always_comb begin
    prof_state = '0;
    prof_state.ready = ready;
    prof_state.validator_busy = validator_busy;
    prof_state.validation_done = validator_done;
    prof_state.tx_switch_done = tx_switch_done;
    prof_state.rx_switch_done = rx_switch_done;
    prof_state.tx_pending_valid = tx_pending_valid;
    prof_state.rx_pending_valid = rx_pending_valid;
    prof_state.tx_loaded = tx_loaded;
    prof_state.rx_loaded = rx_loaded;
    prof_state.tx_active = tx_active;
    prof_state.rx_active = rx_active;
    prof_state.tx_pending = tx_pending;
    prof_state.rx_pending = rx_pending;
    prof_state.tx_active_k = k_bits[tx_active];
    prof_state.rx_active_k = k_bits[rx_active];
    prof_state.tx_pending_k = k_bits[tx_pending];
    prof_state.rx_pending_k = k_bits[rx_pending];
  end

`ifndef SYNTHESIS
  // Check selects land only on valid profiles
  assert property (@(posedge clk) disable iff (!rst_n)
      select_accept |-> (status[profile] == PSTAT_VALID))
  else $error("czf_profile: select of profile %0d with status %0d", profile, status[profile]);

  // Check profiles in use are never written or validated
  assert property (@(posedge clk) disable iff (!rst_n) window_write |-> !in_use);
  assert property (@(posedge clk) disable iff (!rst_n)
      validator_active |-> !(tx_loaded && (tx_active == validator_profile)) &&
      !(rx_loaded && (rx_active == validator_profile)) &&
      !(tx_pending_valid && (tx_pending == validator_profile)) &&
      !(rx_pending_valid && (rx_pending == validator_profile)))
  else $error("czf_profile: profile %0d validated while in use", validator_profile);

  // Check no APB read lands on the table under validation
  assert property (@(posedge clk) disable iff (!rst_n)
      validator_busy && entry_read_issue |-> (profile != validator_profile))
  else $error("czf_profile: entry read of profile %0d during its validation", profile);

  // Check the broadcast and the validator never share a table
  assert property (@(posedge clk) disable iff (!rst_n)
      (switch_read_valid && validator_read_valid) |-> (switch_read_profile != validator_profile));

  // Check nothing completes before the table is loaded
  assert property (@(posedge clk) disable iff (!rst_n) !table_ready |-> !ready);
  assert property (@(posedge clk) disable iff (!rst_n) !table_ready |-> !prof_req.valid);

  // Check the entry read is not abandoned
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_read_issue |=> window && !prof_req.write && hit_entry)
  else $error("czf_profile: entry read abandoned during its wait state");
`endif

endmodule
