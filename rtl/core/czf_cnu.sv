// Check-node unit, two-minimum search

module czf_cnu
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned ROWS = CFG.Z_MAX,
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned PAIRS = LANES / 2,
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / CFG.LANES,
    localparam int unsigned SLOTS = (CFG.ROW_WEIGHT_MAX < COLUMN_WORDS) ? CFG.ROW_WEIGHT_MAX : COLUMN_WORDS,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned INDEX_W = LANE_W + SLOT_W,
    localparam int unsigned MAG_W = $clog2(MSG_MAG_MAX + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Group in B1
    input logic                                    b1_valid,
    input logic                                    b1_first,
    input logic [LANES-1:0]                        b1_lane_valid,
    input logic [LANES-1:0][SLOT_W-1:0]            b1_slot,
    input logic [LANES-1:0][  ROWS-1:0][MAG_W-1:0] b1_mag,
    input logic [LANES-1:0][  ROWS-1:0]            b1_sign,
    input logic [LANES-1:0][  ROWS-1:0]            b1_hard,

    // Layer state including the group in B2
    output logic [ROWS-1:0][  MAG_W-1:0] min1,
    output logic [ROWS-1:0][  MAG_W-1:0] min2,
    output logic [ROWS-1:0][INDEX_W-1:0] index,
    output logic [ROWS-1:0]              parity,
    output logic [ROWS-1:0]              syndrome
);

  localparam int unsigned CMP_W = MAG_W + 1;
  localparam logic [CMP_W-1:0] INF = CMP_W'(MSG_MAG_MAX + 1);

  typedef struct packed {
    logic [CMP_W-1:0]   min1;
    logic [CMP_W-1:0]   min2;
    logic [INDEX_W-1:0] index;
  } partial_t;

  function automatic partial_t merge(partial_t a, partial_t b);
    partial_t result;
    if (a.min1 <= b.min1) begin
      result.min1  = a.min1;
      result.index = a.index;
      result.min2  = (a.min2 <= b.min1) ? a.min2 : b.min1;
    end else begin
      result.min1  = b.min1;
      result.index = b.index;
      result.min2  = (b.min2 <= a.min1) ? b.min2 : a.min1;
    end
    return result;
  endfunction

  logic b2_valid;
  logic b2_first;
  partial_t [ROWS-1:0] b2_pair[PAIRS];
  logic [ROWS-1:0] b1_parity;
  logic [ROWS-1:0] b1_syndrome;
  logic [ROWS-1:0] b2_parity;
  logic [ROWS-1:0] b2_syndrome;
  partial_t [ROWS-1:0] run_state;
  logic [ROWS-1:0] run_parity;
  logic [ROWS-1:0] run_syndrome;
  partial_t [ROWS-1:0] merged;

  // Compare lane pairs and fold the parities
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    localparam int unsigned EVEN = 2 * pair;
    localparam int unsigned ODD = 2 * pair + 1;
    logic [ROWS-1:0][MAG_W-1:0] even_mag;
    logic [ROWS-1:0][MAG_W-1:0] odd_mag;
    partial_t [ROWS-1:0] result;

    assign even_mag = b1_mag[EVEN];
    assign odd_mag  = b1_mag[ODD];

    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        logic [CMP_W-1:0] even_value;
        logic [CMP_W-1:0] odd_value;
        even_value = b1_lane_valid[EVEN] ? CMP_W'(even_mag[row]) : INF;
        odd_value  = b1_lane_valid[ODD] ? CMP_W'(odd_mag[row]) : INF;
        if (even_value <= odd_value)
          result[row] = '{even_value, odd_value, {LANE_W'(EVEN), b1_slot[EVEN]}};
        else result[row] = '{odd_value, even_value, {LANE_W'(ODD), b1_slot[ODD]}};
      end
    end

    always_ff @(posedge clk) begin
      if (b1_valid) b2_pair[pair] <= result;
    end
  end

  always_comb begin
    b1_parity   = '0;
    b1_syndrome = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (b1_lane_valid[lane]) begin
        b1_parity ^= b1_sign[lane];
        b1_syndrome ^= b1_hard[lane];
      end
    end
  end

  // Register the group for B2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b2_valid <= 1'b0;
      b2_first <= 1'b0;
    end else begin
      b2_valid <= b1_valid && !flush;
      b2_first <= b1_first;
    end
  end

  always_ff @(posedge clk) begin
    if (b1_valid) begin
      b2_parity   <= b1_parity;
      b2_syndrome <= b1_syndrome;
    end
  end

  // Finish the tree and merge the running state
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      partial_t group;
      partial_t base;
      group = b2_pair[0][row];
      for (int pair = 1; pair < PAIRS; pair++) group = merge(group, b2_pair[pair][row]);
      base = b2_first ? '{min1: INF, min2: INF, index: '0} : run_state[row];
      merged[row] = merge(base, group);
      min1[row] = merged[row].min1[CMP_W-1] ? MAG_W'(MSG_MAG_MAX) : merged[row].min1[MAG_W-1:0];
      min2[row] = merged[row].min2[CMP_W-1] ? MAG_W'(MSG_MAG_MAX) : merged[row].min2[MAG_W-1:0];
      index[row] = merged[row].index;
    end
  end

  assign parity   = b2_first ? b2_parity : b2_parity ^ run_parity;
  assign syndrome = b2_first ? b2_syndrome : b2_syndrome ^ run_syndrome;

  // Hold the running state
  always_ff @(posedge clk) begin
    if (b2_valid) begin
      run_state <= merged;
      run_parity <= parity;
      run_syndrome <= syndrome;
    end
  end

`ifndef SYNTHESIS
  // A layer opens with its first group
  assert property (@(posedge clk) disable iff (!rst_n) b1_valid |-> (b1_lane_valid != '0))
  else $error("czf_cnu: group without a lane");
`endif

endmodule
