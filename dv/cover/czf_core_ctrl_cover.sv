// Core control cover points

module czf_core_ctrl_cover
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES,
    localparam int unsigned COLUMN_WORD_W = $clog2(COLUMN_WORDS),
    localparam int unsigned SLOTS = (CFG.ROW_WEIGHT_MAX < COLUMN_WORDS) ? CFG.ROW_WEIGHT_MAX : COLUMN_WORDS,
    localparam int unsigned ENTRY_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned ROTATION_W = $clog2(CFG.Z_MAX),
    localparam int unsigned Z_WIDTH = $clog2(CFG.Z_MAX + 1),
    localparam int unsigned LAYERS = CFG.MB_MAX,
    localparam int unsigned LAYER_W = $clog2(LAYERS)
) (
    input logic clk,
    input logic rst_n,

    input logic [Z_WIDTH-1:0] z,
    input logic [LANES-1:0] issue_valid,
    input logic [LANES-1:0][ROTATION_W-1:0] issue_shift,
    input logic [LANES-1:0][COLUMN_WORD_W-1:0] issue_word,
    input logic issue_first,
    input logic issuing,
    input logic [LANES-1:0] lane_issue,
    input logic [LANES-1:0][SLOTS-1:0] remaining,
    input logic [LANES-1:0][COLUMN_WORDS-1:0] pending,
    input logic [LANES-1:0][COLUMN_WORDS-1:0] c_hit,

    input logic load_layer,
    input logic start,
    input logic [LANES-1:0][ENTRY_COUNT_W-1:0] layer_count,
    input logic [LANES-1:0][SLOTS-1:0][COLUMN_WORD_W-1:0] layer_word,
    input logic [LANES-1:0][ENTRY_COUNT_W-1:0] row_count,
    input logic [LANES-1:0][SLOTS-1:0][COLUMN_WORD_W-1:0] row_word,

    input logic stop,
    input logic [LAYER_W-1:0] stop_position
);

  logic [LANES-1:0] z17_lane;
  logic [LANES-1:0] bypass_lane;
  logic [LANES-1:0] blocked_lane;
  logic [LANES-1:0][COLUMN_WORDS-1:0] current_columns;
  logic [LANES-1:0][COLUMN_WORDS-1:0] next_columns;
  int unsigned layer_weight;

  // Classify each lane's issue
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      z17_lane[lane] = issue_valid[lane] && (z == Z_WIDTH'(17)) && (issue_shift[lane] == ROTATION_W'(16));
      bypass_lane[lane] = issue_valid[lane] && pending[lane][issue_word[lane]] && c_hit[lane][issue_word[lane]];
      blocked_lane[lane] = issuing && (remaining[lane] != '0) && !lane_issue[lane];
    end
  end

  // Collect the column sets of the current and the next layer
  always_comb begin
    current_columns = '0;
    next_columns = '0;
    layer_weight = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      layer_weight += 32'(layer_count[lane]);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot < 32'(layer_count[lane])) current_columns[lane][layer_word[lane][slot]] = 1'b1;
        if (slot < 32'(row_count[lane])) next_columns[lane][row_word[lane][slot]] = 1'b1;
      end
    end
  end

  z17_shift16 :
  cover property (@(posedge clk) disable iff (!rst_n) z17_lane != '0);

  shared_columns_next_layer :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_layer && !start && ((current_columns & ~next_columns) == '0));

  row_weight_32 :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_first && (issue_valid != '0) && (layer_weight == 32));

  scoreboard_full :
  cover property (@(posedge clk) disable iff (!rst_n) blocked_lane != '0);

  scoreboard_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) bypass_lane != '0);

  for (genvar position = 0; position < LAYERS; position++) begin : g_stop
    early_stop_position :
    cover property (@(posedge clk) disable iff (!rst_n)
        stop && (stop_position == LAYER_W'(position)));
  end

endmodule

bind czf_core_ctrl czf_core_ctrl_cover #(
    .CFG(CFG)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .z(z),
    .issue_valid(issue_valid),
    .issue_shift(issue_shift),
    .issue_word(issue_word),
    .issue_first(issue_first),
    .issuing(issuing),
    .lane_issue(lane_issue),
    .remaining(remaining),
    .pending(pending),
    .c_hit(c_hit),
    .load_layer(load_layer),
    .start(start),
    .layer_count(layer_count),
    .layer_word(layer_word),
    .row_count(row_count),
    .row_word(row_word),
    .stop(stop),
    .stop_position(tag_c.position)
);
