// Decoder core datapath

module czf_core_dp
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type ibuf_wr_t = czf_ibuf_wr_t,
    localparam int unsigned ROWS = CFG.Z_MAX,
    localparam int unsigned Z_WIDTH = $clog2(CFG.Z_MAX + 1),
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES,
    localparam int unsigned COLUMN_WORD_W = $clog2(COLUMN_WORDS),
    localparam int unsigned SLOTS = (CFG.ROW_WEIGHT_MAX < COLUMN_WORDS) ? CFG.ROW_WEIGHT_MAX : COLUMN_WORDS,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned EDGES = COLUMN_WORDS * CFG.COL_WEIGHT_MAX,
    localparam int unsigned EDGE_W = $clog2(EDGES),
    localparam int unsigned ROTATION_W = $clog2(CFG.Z_MAX),
    localparam int unsigned LAYERS = CFG.MB_MAX,
    localparam int unsigned LAYER_W = $clog2(LAYERS)
) (
    input logic clk,
    input logic rst_n,

    input logic [ Z_WIDTH-1:0] z,
    input logic [OFFSET_W-1:0] offset,

    // Input buffer writes
    input logic     ibuf_wr_valid,
    input ibuf_wr_t ibuf_wr,

    // Stage I
    input logic [  LANES-1:0]                    issue_valid,
    input logic [  LANES-1:0][COLUMN_WORD_W-1:0] issue_word,
    input logic [  LANES-1:0]                    issue_from_app,
    input logic [  LANES-1:0][   ROTATION_W-1:0] issue_rotation,
    input logic [  LANES-1:0][   ROTATION_W-1:0] issue_shift,
    input logic [  LANES-1:0][       SLOT_W-1:0] issue_slot,
    input logic [  LANES-1:0][       EDGE_W-1:0] issue_edge,
    input logic                                  issue_first,
    input logic                                  issue_last,
    input logic                                  issue_message,
    input logic [LAYER_W-1:0]                    issue_position,
    input logic                                  flush,

    // Stage B2
    output logic b2_clean,

    // Stage C
    input  logic [LANES-1:0]                    c_pop,
    input  logic [LANES-1:0]                    c_write,
    output logic [LANES-1:0][COLUMN_WORD_W-1:0] c_word,
    output logic [LANES-1:0][   ROTATION_W-1:0] c_shift,

    // Sign changes of the previous cycle's writes
    output logic [LANES-1:0]                    changed,
    output logic [LANES-1:0][COLUMN_WORD_W-1:0] changed_word,

    // Unload reads, data one cycle later
    input  logic                               unload_rd_en,
    input  logic [COLUMN_WORD_W-1:0]           unload_word,
    output logic [        LANES-1:0][ROWS-1:0] unload_hard,
    output logic [        LANES-1:0][ROWS-1:0] unload_channel
);

  localparam int unsigned LLR_W = CFG.LLR_W;
  localparam int unsigned APP_W = CFG.APP_W;
  localparam int unsigned MSG_W = CFG.MSG_W;
  localparam int unsigned Q_W = APP_W + 1;
  localparam int unsigned MAG_W = $clog2(MSG_MAG_MAX + 1);
  localparam int unsigned INDEX_W = LANE_W + SLOT_W;
  localparam logic signed [Q_W:0] SUM_MAX = (Q_W + 1)'(APP_MAX);
  localparam logic signed [Q_W:0] SUM_MIN = -(Q_W + 1)'(APP_MAX);
  // Size the Q buffer at one entry per column word. A lane never holds more, because the
  // scoreboard refuses a read of a word whose write is still in flight.
  localparam int unsigned QUEUE_DEPTH = COLUMN_WORDS;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic [INDEX_W-1:0] index;
    logic parity;
  } check_t;

  typedef struct packed {
    logic [ROWS-1:0][Q_W-1:0] q;
    logic [ROWS-1:0] hard;
    logic [COLUMN_WORD_W-1:0] word;
    logic [ROTATION_W-1:0] shift;
    logic [SLOT_W-1:0] slot;
  } queue_t;

  // New message magnitude and sign applied to a value
  function automatic logic [MSG_W-1:0] message(check_t check, logic [INDEX_W-1:0] edge_index,
                                               logic sign, logic [OFFSET_W-1:0] off);
    logic [MAG_W-1:0] pick;
    logic [MAG_W-1:0] magnitude;
    pick = (check.index == edge_index) ? check.min2 : check.min1;
    magnitude = (pick > MAG_W'(off)) ? pick - MAG_W'(off) : '0;
    return (check.parity ^ sign) ? -MSG_W'(magnitude) : MSG_W'(magnitude);
  endfunction

  logic [ROWS-1:0] row_mask;

  // Stage A registers
  logic [LANES-1:0] a_valid;
  logic [LANES-1:0][COLUMN_WORD_W-1:0] a_word;
  logic [LANES-1:0] a_from_app;
  logic [LANES-1:0][ROTATION_W-1:0] a_rotation;
  logic [LANES-1:0][ROTATION_W-1:0] a_shift;
  logic [LANES-1:0][SLOT_W-1:0] a_slot;
  logic [LANES-1:0][EDGE_W-1:0] a_edge;
  logic a_first;
  logic a_last;
  logic a_message;
  logic [LAYER_W-1:0] a_position;

  // Stage B1 registers
  logic [LANES-1:0] b1_valid;
  logic [LANES-1:0][COLUMN_WORD_W-1:0] b1_word;
  logic [LANES-1:0][ROTATION_W-1:0] b1_shift;
  logic [LANES-1:0][SLOT_W-1:0] b1_slot;
  logic [LANES-1:0][EDGE_W-1:0] b1_edge;
  logic b1_first;
  logic b1_last;
  logic [LAYER_W-1:0] b1_position;

  // Stage B2 registers
  logic b2_valid;
  logic b2_last;
  logic [LAYER_W-1:0] b2_position;

  check_t [ROWS-1:0] check_rd_data;

  // Stage B1 results
  logic [LANES-1:0][ROWS-1:0][MAG_W-1:0] b1_mag;
  logic [LANES-1:0][ROWS-1:0] b1_sign;
  logic [LANES-1:0][ROWS-1:0] b1_hard;
  logic [LANES-1:0] b1_push;

  // Stage B2 and C state
  logic [ROWS-1:0][MAG_W-1:0] layer_min1;
  logic [ROWS-1:0][MAG_W-1:0] layer_min2;
  logic [ROWS-1:0][INDEX_W-1:0] layer_index;
  logic [ROWS-1:0] layer_parity;
  logic [ROWS-1:0] layer_syndrome;
  check_t [ROWS-1:0] layer_check;
  check_t [ROWS-1:0] final_check;

  // Q buffer pointers
  logic [LANES-1:0][QUEUE_PTR_W-1:0] queue_wr_ptr;
  logic [LANES-1:0][QUEUE_PTR_W-1:0] queue_rd_ptr;
  logic [LANES-1:0][QUEUE_PTR_W-1:0] queue_rd_addr;
  logic [LANES-1:0][QUEUE_COUNT_W-1:0] queue_count;

  // Mask rows at and above Z
  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) row_mask[row] <= (Z_WIDTH'(row) < z);
  end

  // Advance the stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid  <= '0;
      b1_valid <= '0;
      b2_valid <= 1'b0;
    end else begin
      a_valid  <= flush ? '0 : issue_valid;
      b1_valid <= flush ? '0 : a_valid;
      b2_valid <= !flush && (b1_valid != '0);
    end
  end

  always_ff @(posedge clk) begin
    a_word <= issue_word;
    a_from_app <= issue_from_app;
    a_rotation <= issue_rotation;
    a_shift <= issue_shift;
    a_slot <= issue_slot;
    a_edge <= issue_edge;
    a_first <= issue_first;
    a_last <= issue_last;
    a_message <= issue_message;
    a_position <= issue_position;

    b1_word <= a_word;
    b1_shift <= a_shift;
    b1_slot <= a_slot;
    b1_edge <= a_edge;
    b1_first <= a_first;
    b1_last <= a_last;
    b1_position <= a_position;

    b2_last <= b1_last;
    b2_position <= b1_position;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam logic [LANE_W-1:0] LANE_ID = LANE_W'(lane);

    logic [ROWS-1:0][APP_W-1:0] app_data;
    logic [ROWS-1:0][LLR_W-1:0] input_data;
    logic [ROWS-1:0] sign_data;
    logic [ROWS-1:0] channel_data;
    queue_t queue_data;
    logic [ROWS-1:0][Q_W-1:0] queue_q;
    logic [ROWS-1:0] queue_hard;
    logic [ROWS-1:0][APP_W-1:0] source;
    logic [ROWS-1:0][APP_W-1:0] rotated;
    logic [ROWS-1:0][MSG_W-1:0] old_message;
    logic [ROWS-1:0] channel;
    logic [ROWS-1:0][APP_W-1:0] app_b1;
    logic [ROWS-1:0][MSG_W-1:0] old_b1;
    logic [ROWS-1:0][Q_W-1:0] q_b1;
    logic [ROWS-1:0][MAG_W-1:0] mag_b1;
    logic [ROWS-1:0] sign_b1;
    logic [ROWS-1:0] hard_b1;
    logic [ROWS-1:0][APP_W-1:0] app_c;
    logic [ROWS-1:0] flips;
    logic [ROWS-1:0] changed_rows;

    // Input LLR buffer
    czf_ram_1r1w #(
        .WIDTH(ROWS * LLR_W),
        .DEPTH(COLUMN_WORDS),
        .WRITE_THROUGH(1'b0)
    ) u_input_ram (
        .clk    (clk),
        .wr_en  (ibuf_wr_valid && ibuf_wr.enable[lane]),
        .wr_addr(COLUMN_WORD_W'(ibuf_wr.address[lane])),
        .wr_data(ibuf_wr.llr[lane]),
        .rd_en  (issue_valid[lane] && !issue_from_app[lane]),
        .rd_addr(issue_word[lane]),
        .rd_data(input_data)
    );

    // APP store, written by C and read by I in the same cycle through the bypass
    czf_ram_1r1w #(
        .WIDTH(ROWS * APP_W),
        .DEPTH(COLUMN_WORDS),
        .WRITE_THROUGH(1'b1)
    ) u_app_ram (
        .clk    (clk),
        .wr_en  (c_write[lane]),
        .wr_addr(c_word[lane]),
        .wr_data(app_c),
        .rd_en  ((issue_valid[lane] && issue_from_app[lane]) || unload_rd_en),
        .rd_addr(unload_rd_en ? unload_word : issue_word[lane]),
        .rd_data(app_data)
    );

    // Check sign store, one word per edge
    czf_ram_1r1w #(
        .WIDTH(ROWS),
        .DEPTH(EDGES),
        .WRITE_THROUGH(1'b0)
    ) u_sign_ram (
        .clk    (clk),
        .wr_en  (b1_push[lane]),
        .wr_addr(b1_edge[lane]),
        .wr_data(sign_b1),
        .rd_en  (issue_valid[lane] && issue_message),
        .rd_addr(issue_edge[lane]),
        .rd_data(sign_data)
    );

    // Channel signs, written at first touch
    czf_ram_1r1w #(
        .WIDTH(ROWS),
        .DEPTH(COLUMN_WORDS),
        .WRITE_THROUGH(1'b0)
    ) u_channel_ram (
        .clk    (clk),
        .wr_en  (a_valid[lane] && !a_from_app[lane]),
        .wr_addr(a_word[lane]),
        .wr_data(channel),
        .rd_en  (unload_rd_en),
        .rd_addr(unload_word),
        .rd_data(channel_data)
    );

    // Q buffer between the passes
    czf_ram_1r1w #(
        .WIDTH($bits(queue_t)),
        .DEPTH(QUEUE_DEPTH),
        .WRITE_THROUGH(1'b1)
    ) u_queue_ram (
        .clk    (clk),
        .wr_en  (b1_push[lane]),
        .wr_addr(queue_wr_ptr[lane]),
        .wr_data({q_b1, hard_b1, b1_word[lane], b1_shift[lane], b1_slot[lane]}),
        .rd_en  (1'b1),
        .rd_addr(queue_rd_addr[lane]),
        .rd_data(queue_data)
    );

    // Stage A: select the source, rotate, rebuild the old message
    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        source[row] = a_from_app[lane] ? app_data[row] : APP_W'(signed'(input_data[row]));
        channel[row] = input_data[row][LLR_W-1];
        old_message[row] = a_message ?
            message(check_rd_data[row], {LANE_ID, a_slot[lane]}, sign_data[row], offset) : '0;
      end
    end

    czf_qsn #(
        .CFG  (CFG),
        .WIDTH(APP_W)
    ) u_qsn (
        .z       (z),
        .shift   (a_rotation[lane]),
        .data_in (source),
        .data_out(rotated)
    );

    always_ff @(posedge clk) begin
      app_b1 <= rotated;
      old_b1 <= old_message;
    end

    // Stage B1: form Q, its magnitude and sign
    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        logic [Q_W-1:0] magnitude;
        q_b1[row] = Q_W'(signed'(app_b1[row])) - Q_W'(signed'(old_b1[row]));
        sign_b1[row] = q_b1[row][Q_W-1];
        hard_b1[row] = app_b1[row][APP_W-1];
        magnitude = sign_b1[row] ? -q_b1[row] : q_b1[row];
        mag_b1[row] = (magnitude > Q_W'(MSG_MAG_MAX)) ? MAG_W'(MSG_MAG_MAX) : MAG_W'(magnitude);
      end
    end

    assign b1_mag[lane]  = mag_b1;
    assign b1_sign[lane] = sign_b1;
    assign b1_hard[lane] = hard_b1;
    assign b1_push[lane] = b1_valid[lane];

    // Move the Q buffer pointers, reading one entry ahead of C
    always_comb begin
      queue_rd_addr[lane] = queue_rd_ptr[lane];
      if (flush) queue_rd_addr[lane] = '0;
      else if (c_pop[lane])
        queue_rd_addr[lane] = (32'(queue_rd_ptr[lane]) == QUEUE_DEPTH - 1) ? '0 : queue_rd_ptr[lane] + 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_wr_ptr[lane] <= '0;
        queue_rd_ptr[lane] <= '0;
        queue_count[lane]  <= '0;
      end else if (flush) begin
        queue_wr_ptr[lane] <= '0;
        queue_rd_ptr[lane] <= '0;
        queue_count[lane]  <= '0;
      end else begin
        if (b1_push[lane])
          queue_wr_ptr[lane] <= (32'(queue_wr_ptr[lane]) == QUEUE_DEPTH - 1) ? '0 : queue_wr_ptr[lane] + 1'b1;
        queue_rd_ptr[lane] <= queue_rd_addr[lane];
        queue_count[lane] <= queue_count[lane] + QUEUE_COUNT_W'(b1_push[lane]) - QUEUE_COUNT_W'(c_pop[lane]);
      end
    end

    // Stage C: rebuild the message, add, saturate and find sign changes
    assign c_word[lane] = queue_data.word;
    assign c_shift[lane] = queue_data.shift;
    assign queue_q = queue_data.q;
    assign queue_hard = queue_data.hard;

    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        logic [MSG_W-1:0] update;
        logic signed [Q_W:0] sum;
        update = message(final_check[row], {LANE_ID, queue_data.slot}, queue_q[row][Q_W-1], offset);
        sum = (Q_W + 1)'(signed'(queue_q[row])) + (Q_W + 1)'(signed'(update));
        if (sum > SUM_MAX) app_c[row] = APP_W'(APP_MAX);
        else if (sum < SUM_MIN) app_c[row] = APP_W'(-APP_MAX);
        else app_c[row] = APP_W'(sum);
        flips[row] = app_c[row][APP_W-1] ^ queue_hard[row];
      end
    end

    // Register the flipped rows, because the reduction would not fit behind the sum
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) changed_rows <= '0;
      else changed_rows <= c_write[lane] ? (flips & row_mask) : '0;
    end

    always_ff @(posedge clk) changed_word[lane] <= c_word[lane];

    assign changed[lane] = (changed_rows != '0);

    // Pass the sign bits to the unload
    always_comb begin
      for (int row = 0; row < ROWS; row++) unload_hard[lane][row] = app_data[row][APP_W-1];
    end
    assign unload_channel[lane] = channel_data;
  end

  // Store the layer state, one word per layer
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      layer_check[row] = '{
          min1: layer_min1[row],
          min2: layer_min2[row],
          index: layer_index[row],
          parity: layer_parity[row]
      };
    end
  end

  czf_ram_1r1w #(
      .WIDTH(ROWS * $bits(check_t)),
      .DEPTH(LAYERS),
      .WRITE_THROUGH(1'b0)
  ) u_check_ram (
      .clk    (clk),
      .wr_en  (b2_valid && b2_last),
      .wr_addr(b2_position),
      .wr_data(layer_check),
      .rd_en  ((issue_valid != '0) && issue_message),
      .rd_addr(issue_position),
      .rd_data(check_rd_data)
  );

  // Search the two minimums in B1 and B2
  czf_cnu #(
      .CFG(CFG)
  ) u_cnu (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .b1_valid     (b1_valid != '0),
      .b1_first     (b1_first),
      .b1_lane_valid(b1_valid),
      .b1_slot      (b1_slot),
      .b1_mag       (b1_mag),
      .b1_sign      (b1_sign),
      .b1_hard      (b1_hard),
      .min1         (layer_min1),
      .min2         (layer_min2),
      .index        (layer_index),
      .parity       (layer_parity),
      .syndrome     (layer_syndrome)
  );

  assign b2_clean = ((layer_syndrome & row_mask) == '0);

  // Hold the layer state for pass two
  always_ff @(posedge clk) begin
    if (b2_valid && b2_last) final_check <= layer_check;
  end

`ifndef SYNTHESIS
  // Q buffer occupancy
  for (genvar lane = 0; lane < LANES; lane++) begin : g_assert_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        !flush |-> (32'(queue_count[lane]) + 32'(b1_push[lane]) <= QUEUE_DEPTH + 32'(c_pop[lane])))
    else $error("czf_core_dp: Q buffer overflow in lane %0d", lane);
    assert property (@(posedge clk) disable iff (!rst_n) c_pop[lane] |-> (queue_count[lane] != '0))
    else $error("czf_core_dp: Q buffer underflow in lane %0d", lane);
    assert property (@(posedge clk) disable iff (!rst_n) c_write[lane] |-> c_pop[lane])
    else $error("czf_core_dp: APP write without a Q entry in lane %0d", lane);
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[lane] && issue_from_app[lane] |-> !unload_rd_en)
    else $error("czf_core_dp: APP read port claimed twice in lane %0d", lane);
    assert property (@(posedge clk) disable iff (!rst_n)
        a_valid[lane] |-> !(c_write[lane] && c_word[lane] == a_word[lane]))
    else $error("czf_core_dp: lane %0d read a column in A while its write was in flight", lane);
    assert property (@(posedge clk) disable iff (!rst_n)
        a_valid[lane] |-> (Z_WIDTH'(a_rotation[lane]) < z))
    else $error("czf_core_dp: rotation %0d not below Z in lane %0d", a_rotation[lane], lane);
  end

`endif

endmodule
