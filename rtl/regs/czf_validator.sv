// Code profile validator

module czf_validator
  import czf_pkg::*;
  import czf_regs_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type hdr_t = czf_prof_hdr_t,
    parameter type entry_t = czf_prof_entry_t
) (
    input logic clk,
    input logic rst_n,

    input  logic       start,
    input  hdr_t       hdr,
    output logic       busy,
    output logic       done,
    output czf_pstat_e result,

    // Entry reads, data one cycle after an accepted read
    output logic                   read_valid,
    input  logic                   read_ready,
    output logic   [  P_ROW_W-1:0] read_row,
    output logic   [P_INDEX_W-1:0] read_index,
    input  entry_t                 read_data
);

  localparam int unsigned COLUMNS = 1 << P_COLUMN_W;
  localparam int unsigned COL_WEIGHT_MAX = CFG.COL_WEIGHT_MAX;
  localparam int unsigned ROW_WEIGHT_MAX = CFG.ROW_WEIGHT_MAX;

  typedef enum logic [2:0] {
    V_IDLE,
    V_HEADER,
    V_WALK,
    V_DRAIN,
    V_COLUMNS,
    V_DONE
  } state_e;

  state_e state;

  // Header faults
  logic bad_z;
  logic bad_mb;
  logic bad_nb;
  logic bad_iter;
  logic bad_order;
  logic bad_row_weight;
  logic header_fault;

  // Entry faults
  logic bad_shift;
  logic bad_column;
  logic dup_column;
  logic bad_col_weight;
  logic bad_parity;

  // Walk position
  logic [P_ROW_W-1:0] row;
  logic [P_INDEX_W-1:0] index;
  logic read_accept;
  logic last_in_row;
  logic last_row;

  // Check stage
  logic check_valid;
  logic check_first;
  logic [P_ROW_W-1:0] check_row;
  logic [COLUMNS-1:0] row_seen;
  logic [COLUMNS-1:0][P_COL_WEIGHT_W-1:0] col_count;
  logic [COLUMNS-1:0] col_used;
  logic [COLUMNS-1:0] col_parity;
  logic [P_NB_W-1:0] kb;
  logic [P_NB_W-1:0] kb_next;
  logic kb_top_seen;
  logic kb_bottom_seen;
  logic [P_SHIFT_W-1:0] kb_top_shift;
  logic [P_SHIFT_W-1:0] kb_bottom_shift;

  // Check the header from the table flops
  logic [P_ROWS-1:0] order_seen;
  logic order_range_fault;
  logic weight_fault;
  logic [P_ROWS-1:0] row_used;

  always_comb begin
    order_seen = '0;
    order_range_fault = 1'b0;
    weight_fault = 1'b0;
    for (int position = 0; position < int'(P_ROWS); position++) begin
      row_used[position] = (P_MB_W'(position) < hdr.mb);
      if (row_used[position]) begin
        order_seen[hdr.order[position]] = 1'b1;
        if (P_MB_W'(hdr.order[position]) >= hdr.mb) order_range_fault = 1'b1;
        if ((hdr.weight[position] == '0) || (32'(hdr.weight[position]) > ROW_WEIGHT_MAX)) begin
          weight_fault = 1'b1;
        end
      end
    end
  end

  // Walk base rows 0 to mb-1, entries 0 to weight-1
  assign read_valid = (state == V_WALK) && !header_fault;
  assign read_row = row;
  assign read_index = index;
  assign read_accept = read_valid && read_ready;
  assign last_in_row = (index == P_INDEX_W'(hdr.weight[row] - 1'b1));
  assign last_row = (P_MB_W'(row) == hdr.mb - 1'b1);

  // Sequence the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= V_IDLE;
      row   <= '0;
      index <= '0;
    end else begin
      unique case (state)
        V_IDLE: begin
          if (start) state <= V_HEADER;
          row   <= '0;
          index <= '0;
        end
        V_HEADER: state <= V_WALK;
        V_WALK: begin
          if (header_fault) state <= V_DONE;
          else if (read_accept) begin
            if (last_in_row) begin
              index <= '0;
              row   <= row + 1'b1;
              if (last_row) state <= V_DRAIN;
            end else begin
              index <= index + 1'b1;
            end
          end
        end
        V_DRAIN: if (!check_valid) state <= V_COLUMNS;
        V_COLUMNS: state <= V_DONE;
        V_DONE: state <= V_IDLE;
        default: state <= V_IDLE;
      endcase
    end
  end

  assign busy = (state != V_IDLE);

  // Register header faults and column classes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_z <= 1'b0;
      bad_mb <= 1'b0;
      bad_nb <= 1'b0;
      bad_iter <= 1'b0;
      bad_order <= 1'b0;
      bad_row_weight <= 1'b0;
      header_fault <= 1'b0;
      kb <= '0;
      kb_next <= '0;
      col_used <= '0;
      col_parity <= '0;
    end else if (state == V_HEADER) begin
      bad_z <= (hdr.z < P_Z_W'(P_Z_MIN)) || (32'(hdr.z) > CFG.Z_MAX);
      bad_mb <= (hdr.mb < P_MB_W'(P_MB_MIN)) || (32'(hdr.mb) > CFG.MB_MAX);
      bad_nb <= (32'(hdr.nb) > CFG.NB_MAX) || (32'(hdr.nb) < 2 * 32'(hdr.mb));
      bad_iter <= (hdr.iter_limit == '0) || (hdr.iter_limit > P_ITER_W'(P_ITER_MAX));
      bad_order <= order_range_fault || ((order_seen & row_used) != row_used);
      bad_row_weight <= weight_fault;
      header_fault <=
          (hdr.z < P_Z_W'(P_Z_MIN)) || (32'(hdr.z) > CFG.Z_MAX) ||
          (hdr.mb < P_MB_W'(P_MB_MIN)) || (32'(hdr.mb) > CFG.MB_MAX) ||
          (32'(hdr.nb) > CFG.NB_MAX) || (32'(hdr.nb) < 2 * 32'(hdr.mb)) ||
          (hdr.iter_limit == '0) || (hdr.iter_limit > P_ITER_W'(P_ITER_MAX)) ||
          order_range_fault || ((order_seen & row_used) != row_used) || weight_fault;
      kb <= hdr.nb - P_NB_W'(hdr.mb);
      kb_next <= hdr.nb - P_NB_W'(hdr.mb) + 1'b1;
      for (int column = 0; column < int'(COLUMNS); column++) begin
        col_used[column] <= (P_NB_W'(column) < hdr.nb);
        col_parity[column] <= (P_NB_W'(column) > hdr.nb - P_NB_W'(hdr.mb)) &&
            (P_NB_W'(column) < hdr.nb);
      end
    end
  end

  // Track the read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_first <= 1'b0;
      check_row   <= '0;
    end else begin
      check_valid <= read_accept;
      check_first <= (index == '0);
      check_row   <= row;
    end
  end

  // Check one entry per cycle
  logic [P_NB_W-1:0] column_wide;
  logic [P_NB_W-1:0] diagonal_distance;
  logic entry_is_kb;
  logic entry_is_parity;
  logic [COLUMNS-1:0] column_onehot;

  assign column_wide = P_NB_W'(read_data.column);
  assign diagonal_distance = P_NB_W'(check_row) + kb_next - column_wide;
  assign entry_is_kb = (column_wide == kb);
  assign entry_is_parity = col_parity[read_data.column];
  assign column_onehot = COLUMNS'(1) << read_data.column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_shift <= 1'b0;
      bad_column <= 1'b0;
      dup_column <= 1'b0;
      bad_parity <= 1'b0;
      kb_top_seen <= 1'b0;
      kb_bottom_seen <= 1'b0;
      kb_top_shift <= '0;
      kb_bottom_shift <= '0;
      row_seen <= '0;
      col_count <= '0;
    end else if (state == V_HEADER) begin
      bad_shift <= 1'b0;
      bad_column <= 1'b0;
      dup_column <= 1'b0;
      bad_parity <= 1'b0;
      kb_top_seen <= 1'b0;
      kb_bottom_seen <= 1'b0;
      row_seen <= '0;
      col_count <= '0;
    end else if (check_valid) begin
      if (read_data.shift >= hdr.z) bad_shift <= 1'b1;
      if (column_wide >= hdr.nb) bad_column <= 1'b1;

      // Flag duplicate columns within the base row
      if (check_first) row_seen <= column_onehot;
      else begin
        row_seen <= row_seen | column_onehot;
        if (row_seen[read_data.column]) dup_column <= 1'b1;
      end

      // Count column weight, saturating
      if (col_count[read_data.column] != '1) begin
        col_count[read_data.column] <= col_count[read_data.column] + 1'b1;
      end

      // Check column kb at rows 0, x and mb-1, the diagonal at rows j and j+1
      if (entry_is_kb) begin
        if (check_row == '0) begin
          kb_top_seen  <= 1'b1;
          kb_top_shift <= read_data.shift;
        end else if (P_MB_W'(check_row) == hdr.mb - 1'b1) begin
          kb_bottom_seen  <= 1'b1;
          kb_bottom_shift <= read_data.shift;
        end else if (read_data.shift != '0) begin
          bad_parity <= 1'b1;
        end
      end
      if (entry_is_parity && ((diagonal_distance > P_NB_W'(1)) || (read_data.shift != '0))) begin
        bad_parity <= 1'b1;
      end
    end else if (state == V_COLUMNS) begin
      if (col_count[kb[P_COLUMN_W-1:0]] != P_COL_WEIGHT_W'(3)) bad_parity <= 1'b1;
      if (!kb_top_seen || !kb_bottom_seen || (kb_top_shift != kb_bottom_shift)) begin
        bad_parity <= 1'b1;
      end
      for (int column = 0; column < int'(COLUMNS); column++) begin
        if (col_parity[column] && (col_count[column] != P_COL_WEIGHT_W'(2))) bad_parity <= 1'b1;
      end
    end
  end

  // Check column weights over the used columns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bad_col_weight <= 1'b0;
    else if (state == V_COLUMNS) begin
      bad_col_weight <= 1'b0;
      for (int column = 0; column < int'(COLUMNS); column++) begin
        if (col_used[column] && ((col_count[column] == '0) ||
                                 (32'(col_count[column]) > COL_WEIGHT_MAX))) begin
          bad_col_weight <= 1'b1;
        end
      end
    end
  end

  // Report the lowest fault code
  always_comb begin
    result = PSTAT_VALID;
    if (bad_z) result = PSTAT_BAD_Z;
    else if (bad_mb) result = PSTAT_BAD_MB;
    else if (bad_nb) result = PSTAT_BAD_NB;
    else if (bad_iter) result = PSTAT_BAD_ITER;
    else if (bad_order) result = PSTAT_BAD_ORDER;
    else if (bad_row_weight) result = PSTAT_BAD_ROW_WEIGHT;
    else if (bad_shift) result = PSTAT_BAD_SHIFT;
    else if (bad_column) result = PSTAT_BAD_COLUMN;
    else if (dup_column) result = PSTAT_DUP_COLUMN;
    else if (bad_col_weight) result = PSTAT_BAD_COL_WEIGHT;
    else if (bad_parity) result = PSTAT_BAD_PARITY;
  end

  assign done = (state == V_DONE);

`ifndef SYNTHESIS
  // Check the walk stays inside the used part of the table
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> (P_MB_W'(row) < hdr.mb))
  else $error("czf_validator: read of base row %0d beyond mb", row);
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> (32'(index) < ROW_WEIGHT_MAX))
  else $error("czf_validator: read of entry %0d beyond the row", index);

  // Check the header is frozen while the walk runs
  assert property (@(posedge clk) disable iff (!rst_n) (busy && (state != V_HEADER)) |-> $stable(
      hdr
  ))
  else $error("czf_validator: header changed during validation");

  // Check a start comes only while idle
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("czf_validator: start while busy");

  // Check header faults skip the walk
  assert property (@(posedge clk) disable iff (!rst_n) (state == V_WALK && header_fault) |-> !read_valid);
`endif

endmodule
