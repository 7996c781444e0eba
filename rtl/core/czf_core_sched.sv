// Decoder core schedule store

module czf_core_sched
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type sched_t = czf_sched_entry_t,
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES,
    localparam int unsigned COLUMN_WORD_W = $clog2(COLUMN_WORDS),
    localparam int unsigned SLOTS = (CFG.ROW_WEIGHT_MAX < COLUMN_WORDS) ? CFG.ROW_WEIGHT_MAX : COLUMN_WORDS,
    localparam int unsigned ENTRY_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned EDGES = COLUMN_WORDS * CFG.COL_WEIGHT_MAX,
    localparam int unsigned EDGE_W = $clog2(EDGES),
    localparam int unsigned ROTATION_W = $clog2(CFG.Z_MAX),
    localparam int unsigned LAYERS = CFG.MB_MAX,
    localparam int unsigned LAYER_W = $clog2(LAYERS)
) (
    input logic clk,
    input logic rst_n,

    // Broadcast
    input logic   [LAYERS-1:0][WEIGHT_W-1:0] row_weight,
    input logic                              sched_valid,
    input sched_t                            sched_entry,

    // Layer read, data one cycle later
    input  logic                                                           rd_en,
    input  logic [      LAYER_W-1:0]                                       rd_position,
    output logic [ENTRY_COUNT_W-1:0]                                       row_width,
    output logic [        LANES-1:0][ENTRY_COUNT_W-1:0]                    row_count,
    output logic [        LANES-1:0][       EDGE_W-1:0]                    row_edge,
    output logic [        LANES-1:0][        SLOTS-1:0][COLUMN_WORD_W-1:0] row_word,
    output logic [        LANES-1:0][        SLOTS-1:0][   ROTATION_W-1:0] row_shift,

    // Layer read by the final check, data one cycle later
    input  logic                                                           check_rd_en,
    input  logic [      LAYER_W-1:0]                                       check_rd_position,
    output logic [ENTRY_COUNT_W-1:0]                                       check_width,
    output logic [        LANES-1:0][ENTRY_COUNT_W-1:0]                    check_count,
    output logic [        LANES-1:0][        SLOTS-1:0][COLUMN_WORD_W-1:0] check_word,
    output logic [        LANES-1:0][        SLOTS-1:0][   ROTATION_W-1:0] check_shift,

    // Layers that hold each column block, by processing position
    output logic [LANES-1:0][COLUMN_WORDS-1:0][LAYERS-1:0] column_layers
);

  typedef struct packed {
    logic [ENTRY_COUNT_W-1:0] width;
    logic [LANES-1:0][ENTRY_COUNT_W-1:0] count;
    logic [LANES-1:0][EDGE_W-1:0] edge_base;
    logic [LANES-1:0][SLOTS-1:0][COLUMN_WORD_W-1:0] word;
    logic [LANES-1:0][SLOTS-1:0][ROTATION_W-1:0] shift;
  } row_t;

  typedef struct packed {
    logic [ENTRY_COUNT_W-1:0] width;
    logic [LANES-1:0][ENTRY_COUNT_W-1:0] count;
    logic [LANES-1:0][SLOTS-1:0][COLUMN_WORD_W-1:0] word;
    logic [LANES-1:0][SLOTS-1:0][ROTATION_W-1:0] shift;
  } check_row_t;

  row_t stage;
  row_t stage_next;
  row_t row_data;
  logic [LANES-1:0][EDGE_W:0] lane_edges;
  logic [LANES-1:0][EDGE_W:0] lane_edges_next;
  logic [LANE_W-1:0] entry_lane;
  logic [COLUMN_WORD_W-1:0] entry_word;
  logic [ENTRY_COUNT_W-1:0] entry_slot;
  logic layer_open;
  logic profile_open;
  logic layer_close;

  assign entry_lane   = LANE_W'(sched_entry.column);
  assign entry_word   = COLUMN_WORD_W'(sched_entry.column >> LANE_W);
  assign layer_open   = (sched_entry.index == '0);
  assign profile_open = layer_open && (sched_entry.position == '0);
  assign layer_close  = (32'(sched_entry.index) + 1 == 32'(row_weight[sched_entry.row]));

  // Place the entry in its lane, in list order
  always_comb begin
    stage_next = stage;
    lane_edges_next = lane_edges;
    if (layer_open) begin
      stage_next.count = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        stage_next.edge_base[lane] = profile_open ? '0 : EDGE_W'(lane_edges[lane]);
        if (profile_open) lane_edges_next[lane] = '0;
      end
    end

    entry_slot = stage_next.count[entry_lane];
    stage_next.word[entry_lane][entry_slot[$clog2(SLOTS)-1:0]] = entry_word;
    stage_next.shift[entry_lane][entry_slot[$clog2(SLOTS)-1:0]] = ROTATION_W'(sched_entry.shift);
    stage_next.count[entry_lane] = entry_slot + 1'b1;
    lane_edges_next[entry_lane] = lane_edges_next[entry_lane] + 1'b1;

    stage_next.width = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (stage_next.count[lane] > stage_next.width) stage_next.width = stage_next.count[lane];
    end
  end

  // Stage the layer being broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
      lane_edges <= '0;
    end else if (sched_valid) begin
      stage <= stage_next;
      lane_edges <= lane_edges_next;
    end
  end

  // Record the layers of each column block. The table is not reset, like RAM contents,
  // so a loaded schedule survives a reset.
  always_ff @(posedge clk) begin
    if (sched_valid) begin
      if (profile_open) column_layers <= '0;
      column_layers[entry_lane][entry_word][LAYER_W'(sched_entry.position)] <= 1'b1;
    end
  end

  // Store one word per processing position
  czf_ram_1r1w #(
      .WIDTH($bits(row_t)),
      .DEPTH(LAYERS),
      .WRITE_THROUGH(1'b0)
  ) u_layer_ram (
      .clk    (clk),
      .wr_en  (sched_valid && layer_close),
      .wr_addr(LAYER_W'(sched_entry.position)),
      .wr_data(stage_next),
      .rd_en  (rd_en),
      .rd_addr(rd_position),
      .rd_data(row_data)
  );

  // Keep a copy for the final check, which runs beside the next codeword's decode
  check_row_t check_wr_data;
  check_row_t check_data;

  assign check_wr_data = '{
          width: stage_next.width,
          count: stage_next.count,
          word: stage_next.word,
          shift: stage_next.shift
      };

  czf_ram_1r1w #(
      .WIDTH($bits(check_row_t)),
      .DEPTH(LAYERS),
      .WRITE_THROUGH(1'b0)
  ) u_check_ram (
      .clk    (clk),
      .wr_en  (sched_valid && layer_close),
      .wr_addr(LAYER_W'(sched_entry.position)),
      .wr_data(check_wr_data),
      .rd_en  (check_rd_en),
      .rd_addr(check_rd_position),
      .rd_data(check_data)
  );

  assign check_width = check_data.width;
  assign check_count = check_data.count;
  assign check_word = check_data.word;
  assign check_shift = check_data.shift;

  assign row_width = row_data.width;
  assign row_count = row_data.count;
  assign row_edge = row_data.edge_base;
  assign row_word = row_data.word;
  assign row_shift = row_data.shift;

`ifndef SYNTHESIS
  // Lane capacity and edge space
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_valid |-> (32'(stage_next.count[entry_lane]) <= SLOTS))
  else $error("czf_core_sched: more than %0d entries of a layer in one lane", SLOTS);
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_valid |-> (32'(lane_edges_next[entry_lane]) <= EDGES))
  else $error("czf_core_sched: lane edge store overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_valid |-> (32'(sched_entry.index) < 32'(row_weight[sched_entry.row])))
  else $error("czf_core_sched: entry index beyond the row weight");
  assert property (@(posedge clk) disable iff (!rst_n) sched_valid && sched_entry.last |-> layer_close)
  else $error("czf_core_sched: broadcast ends inside a layer");
`endif

endmodule
