// Decoder core final check

module czf_core_check
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned ROWS = CFG.Z_MAX,
    localparam int unsigned Z_WIDTH = $clog2(CFG.Z_MAX + 1),
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES,
    localparam int unsigned COLUMN_WORD_W = $clog2(COLUMN_WORDS),
    localparam int unsigned SLOTS = (CFG.ROW_WEIGHT_MAX < COLUMN_WORDS) ? CFG.ROW_WEIGHT_MAX : COLUMN_WORDS,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ENTRY_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned ROTATION_W = $clog2(CFG.Z_MAX),
    localparam int unsigned LAYERS = CFG.MB_MAX,
    localparam int unsigned LAYER_W = $clog2(LAYERS)
) (
    input logic clk,
    input logic rst_n,

    input logic [Z_WIDTH-1:0] z,
    input logic [   MB_W-1:0] mb,

    // Hard decisions from the unload, in codeword order
    input logic [        LANES-1:0]           hard_wr_en,
    input logic [COLUMN_WORD_W-1:0]           hard_wr_word,
    input logic [        LANES-1:0][ROWS-1:0] hard_wr_data,

    // Check request, in the cycle of the last hard decision write
    input logic request,

    // Layer read from the schedule copy, data one cycle later
    output logic                                                           sched_rd_en,
    output logic [      LAYER_W-1:0]                                       sched_rd_position,
    input  logic [ENTRY_COUNT_W-1:0]                                       row_width,
    input  logic [        LANES-1:0][ENTRY_COUNT_W-1:0]                    row_count,
    input  logic [        LANES-1:0][        SLOTS-1:0][COLUMN_WORD_W-1:0] row_word,
    input  logic [        LANES-1:0][        SLOTS-1:0][   ROTATION_W-1:0] row_shift,

    output logic busy,
    output logic done,
    output logic fail
);

  typedef enum logic [1:0] {
    CK_IDLE,
    CK_FIRST,
    CK_RUN,
    CK_DRAIN
  } state_e;

  state_e state;
  logic [ROWS-1:0] row_mask;

  // Layer being walked
  logic [LAYER_W-1:0] position;
  logic [ENTRY_COUNT_W-1:0] slot;
  logic [ENTRY_COUNT_W-1:0] layer_width;
  logic [LANES-1:0][ENTRY_COUNT_W-1:0] layer_count;
  logic [LANES-1:0][SLOTS-1:0][COLUMN_WORD_W-1:0] layer_word;
  logic [LANES-1:0][SLOTS-1:0][ROTATION_W-1:0] layer_shift;
  logic load_layer;
  logic layer_end;
  logic walk_end;
  logic [LANES-1:0] read_en;

  // Stage K1: hard decisions read
  logic k1_valid;
  logic k1_first;
  logic k1_last;
  logic [LANES-1:0] k1_lane;
  logic [LANES-1:0][ROTATION_W-1:0] k1_shift;
  logic [LANES-1:0][ROWS-1:0] k1_hard;
  logic [LANES-1:0][ROWS-1:0] k1_rotated;

  // Stage K2: rotated into the layer's check rows
  logic k2_valid;
  logic k2_first;
  logic k2_last;
  logic [LANES-1:0][ROWS-1:0] k2_rotated;
  logic [ROWS-1:0] k2_sum;

  // Stage K3: syndrome of a finished layer
  logic k3_last;
  logic [ROWS-1:0] syndrome;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) row_mask[row] <= (Z_WIDTH'(row) < z);
  end

  // Walk every layer, one slot of every lane per cycle
  assign layer_end  = (state == CK_RUN) && (slot + 1'b1 == layer_width);
  assign walk_end   = layer_end && (32'(position) + 1 == 32'(mb));
  assign load_layer = (state == CK_FIRST) || (layer_end && !walk_end);

  always_comb begin
    sched_rd_en = 1'b0;
    sched_rd_position = '0;
    if (state == CK_IDLE && request) begin
      sched_rd_en = 1'b1;
    end else if (state == CK_FIRST) begin
      sched_rd_en = 1'b1;
      sched_rd_position = LAYER_W'(1);
    end else if (load_layer) begin
      sched_rd_en = 1'b1;
      sched_rd_position = position + LAYER_W'(2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CK_IDLE;
      position <= '0;
      slot <= '0;
    end else begin
      case (state)
        CK_IDLE:  if (request) state <= CK_FIRST;
        CK_FIRST: begin
          state <= CK_RUN;
          position <= '0;
          slot <= '0;
        end
        CK_RUN: begin
          if (walk_end) begin
            state <= CK_DRAIN;
          end else if (layer_end) begin
            position <= position + 1'b1;
            slot <= '0;
          end else begin
            slot <= slot + 1'b1;
          end
        end
        CK_DRAIN: if (!k1_valid && !k2_valid && !k3_last) state <= CK_IDLE;
        default:  state <= CK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_width <= '0;
      layer_count <= '0;
      layer_word  <= '0;
      layer_shift <= '0;
    end else if (load_layer) begin
      layer_width <= row_width;
      layer_count <= row_count;
      layer_word  <= row_word;
      layer_shift <= row_shift;
    end
  end

  // Read the slot's column block in every lane that has one
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign read_en[lane] = (state == CK_RUN) && (slot < layer_count[lane]);

    czf_ram_1r1w #(
        .WIDTH(ROWS),
        .DEPTH(COLUMN_WORDS),
        .WRITE_THROUGH(1'b0)
    ) u_hard_ram (
        .clk    (clk),
        .wr_en  (hard_wr_en[lane]),
        .wr_addr(hard_wr_word),
        .wr_data(hard_wr_data[lane]),
        .rd_en  (read_en[lane]),
        .rd_addr(layer_word[lane][SLOT_W'(slot)]),
        .rd_data(k1_hard[lane])
    );

    czf_qsn #(
        .CFG  (CFG),
        .WIDTH(1)
    ) u_qsn (
        .z       (z),
        .shift   (k1_shift[lane]),
        .data_in (k1_hard[lane]),
        .data_out(k1_rotated[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k1_valid <= 1'b0;
      k2_valid <= 1'b0;
      k3_last  <= 1'b0;
    end else begin
      k1_valid <= (state == CK_RUN);
      k2_valid <= k1_valid;
      k3_last  <= k2_valid && k2_last;
    end
  end

  always_ff @(posedge clk) begin
    k1_first <= (slot == '0);
    k1_last  <= layer_end;
    k1_lane  <= read_en;
    for (int lane = 0; lane < LANES; lane++) k1_shift[lane] <= layer_shift[lane][SLOT_W'(slot)];

    k2_first <= k1_first;
    k2_last  <= k1_last;
    for (int lane = 0; lane < LANES; lane++) begin
      k2_rotated[lane] <= k1_lane[lane] ? k1_rotated[lane] : '0;
    end
  end

  // Add up the layer's rotated blocks
  always_comb begin
    k2_sum = '0;
    for (int lane = 0; lane < LANES; lane++) k2_sum = k2_sum ^ k2_rotated[lane];
  end

  always_ff @(posedge clk) begin
    if (k2_valid) syndrome <= k2_first ? k2_sum : syndrome ^ k2_sum;
  end

  // Collect the failing layers, cleared by the next request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fail <= 1'b0;
    else if (state == CK_IDLE && request) fail <= 1'b0;
    else if (k3_last && ((syndrome & row_mask) != '0)) fail <= 1'b1;
  end

  assign busy = (state != CK_IDLE);
  assign done = (state == CK_DRAIN) && !k1_valid && !k2_valid && !k3_last;

`ifndef SYNTHESIS
  // One check at a time
  assert property (@(posedge clk) disable iff (!rst_n) request |-> (state == CK_IDLE))
  else $error("czf_core_check: request while a check runs");

  // Hard decisions stay put while they are read
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> (hard_wr_en == '0))
  else $error("czf_core_check: hard decisions written during a check");

  // First read comes two cycles after the last write, the RAM is not write-through
  for (genvar lane = 0; lane < LANES; lane++) begin : g_assert_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        read_en[lane] |-> !hard_wr_en[lane] && !$past(
        hard_wr_en[lane]
    ))
    else $error("czf_core_check: lane %0d read beside a hard decision write", lane);
  end

  // Every layer has at least one entry
  assert property (@(posedge clk) disable iff (!rst_n) load_layer |=> (layer_width != '0))
  else $error("czf_core_check: empty layer");
`endif

endmodule
