// Check-node unit between registers

// Layout slice of the decoder core. The input registers stand for the B1 registers of
// czf_core_dp, whose Q magnitudes, signs and hard decisions feed the unit, and the output
// registers stand for the check store and the final check register behind it. Each row
// of the unit is a check node of its own, so the slice keeps 8 of the rows and every
// other size of the configuration. The whole unit at Z_MAX 64 is over twice too large
// for one layout.
module czf_cnu_stage
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter int unsigned ROWS = 8,
    localparam czf_cfg_t SLICE_CFG = '{
        NUM_CORES: CFG.NUM_CORES,
        Z_MAX: ROWS,
        LANES: CFG.LANES,
        NB_MAX: CFG.NB_MAX,
        MB_MAX: CFG.MB_MAX,
        ROW_WEIGHT_MAX: CFG.ROW_WEIGHT_MAX,
        COL_WEIGHT_MAX: CFG.COL_WEIGHT_MAX,
        NUM_PROFILES: CFG.NUM_PROFILES,
        LLR_W: CFG.LLR_W,
        MSG_W: CFG.MSG_W,
        APP_W: CFG.APP_W,
        LINE_W: CFG.LINE_W,
        TAG_W: CFG.TAG_W
    },
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / CFG.LANES,
    localparam int unsigned SLOTS = (CFG.ROW_WEIGHT_MAX < COLUMN_WORDS) ? CFG.ROW_WEIGHT_MAX : COLUMN_WORDS,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned INDEX_W = $clog2(LANES) + SLOT_W,
    localparam int unsigned MAG_W = $clog2(MSG_MAG_MAX + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                                    valid,
    input logic                                    first,
    input logic [LANES-1:0]                        lane_valid,
    input logic [LANES-1:0][SLOT_W-1:0]            slot,
    input logic [LANES-1:0][  ROWS-1:0][MAG_W-1:0] mag,
    input logic [LANES-1:0][  ROWS-1:0]            sign,
    input logic [LANES-1:0][  ROWS-1:0]            hard,

    output logic [ROWS-1:0][  MAG_W-1:0] min1,
    output logic [ROWS-1:0][  MAG_W-1:0] min2,
    output logic [ROWS-1:0][INDEX_W-1:0] index,
    output logic [ROWS-1:0]              parity,
    output logic [ROWS-1:0]              syndrome
);

  logic flush_b1;
  logic valid_b1;
  logic first_b1;
  logic [LANES-1:0] lane_valid_b1;
  logic [LANES-1:0][SLOT_W-1:0] slot_b1;
  logic [LANES-1:0][ROWS-1:0][MAG_W-1:0] mag_b1;
  logic [LANES-1:0][ROWS-1:0] sign_b1;
  logic [LANES-1:0][ROWS-1:0] hard_b1;
  logic [ROWS-1:0][MAG_W-1:0] min1_b2;
  logic [ROWS-1:0][MAG_W-1:0] min2_b2;
  logic [ROWS-1:0][INDEX_W-1:0] index_b2;
  logic [ROWS-1:0] parity_b2;
  logic [ROWS-1:0] syndrome_b2;

  // Register the group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_b1 <= 1'b0;
      valid_b1 <= 1'b0;
      lane_valid_b1 <= '0;
    end else begin
      flush_b1 <= flush;
      valid_b1 <= valid;
      lane_valid_b1 <= lane_valid;
    end
  end

  always_ff @(posedge clk) begin
    first_b1 <= first;
    slot_b1  <= slot;
    mag_b1   <= mag;
    sign_b1  <= sign;
    hard_b1  <= hard;
  end

  czf_cnu #(
      .CFG(SLICE_CFG)
  ) u_cnu (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush_b1),
      .b1_valid     (valid_b1),
      .b1_first     (first_b1),
      .b1_lane_valid(lane_valid_b1),
      .b1_slot      (slot_b1),
      .b1_mag       (mag_b1),
      .b1_sign      (sign_b1),
      .b1_hard      (hard_b1),
      .min1         (min1_b2),
      .min2         (min2_b2),
      .index        (index_b2),
      .parity       (parity_b2),
      .syndrome     (syndrome_b2)
  );

  // Register the layer state
  always_ff @(posedge clk) begin
    min1 <= min1_b2;
    min2 <= min2_b2;
    index <= index_b2;
    parity <= parity_b2;
    syndrome <= syndrome_b2;
  end

endmodule
