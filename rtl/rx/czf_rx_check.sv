// Alignment word check at one position

module czf_rx_check
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned DIST_W = $clog2(AW_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                     start,
    input logic [   CFG.LINE_W-1:0] current_signs,
    input logic [       AW_MAX-2:0] next_signs,
    input logic [LINE_OFFSET_W-1:0] offset,
    input logic [       AW_MAX-1:0] aw_word,
    input logic [       AW_MAX-1:0] aw_mask,
    input logic [        TOL_W-1:0] tolerance,

    output logic              done,
    output logic              match,
    output logic [DIST_W-1:0] errors
);

  localparam int unsigned WINDOW_W = 2 * CFG.LINE_W;
  localparam int unsigned CHUNK_W = 32;
  localparam int unsigned CHUNKS = AW_MAX / CHUNK_W;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_W + 1);

  logic [WINDOW_W-1:0] window;
  logic [AW_MAX-1:0] word_bits;
  logic [AW_MAX-1:0] mismatch;
  logic [CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count;
  logic [2:0] busy;

  function automatic logic [CHUNK_COUNT_W-1:0] count_ones(input logic [CHUNK_W-1:0] bits);
    logic [15:0][1:0] pairs;
    logic [ 7:0][2:0] quads;
    logic [ 3:0][3:0] octets;
    logic [ 1:0][4:0] halves;
    for (int i = 0; i < 16; i++) pairs[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    for (int i = 0; i < 8; i++) quads[i] = {1'b0, pairs[2*i]} + {1'b0, pairs[2*i+1]};
    for (int i = 0; i < 4; i++) octets[i] = {1'b0, quads[2*i]} + {1'b0, quads[2*i+1]};
    for (int i = 0; i < 2; i++) halves[i] = {1'b0, octets[2*i]} + {1'b0, octets[2*i+1]};
    return {1'b0, halves[0]} + {1'b0, halves[1]};
  endfunction

  // Take the word's bits at the offset
  assign window = {{(WINDOW_W - CFG.LINE_W - AW_MAX + 1) {1'b0}}, next_signs, current_signs};

  czf_rx_funnel #(
      .IN_N(WINDOW_W),
      .OUT_N(AW_MAX),
      .ELEM_W(1),
      .SHIFT_W(LINE_OFFSET_W)
  ) u_funnel (
      .data_in(window),
      .shift(offset),
      .data_out(word_bits)
  );

  // Compare, count per chunk, then add
  always_ff @(posedge clk) begin
    if (start) mismatch <= (word_bits ^ aw_word) & aw_mask;
    if (busy[0]) begin
      for (int c = 0; c < CHUNKS; c++) chunk_count[c] <= count_ones(mismatch[c*CHUNK_W+:CHUNK_W]);
    end
    if (busy[1]) begin
      errors <= DIST_W'(chunk_count[0]) + DIST_W'(chunk_count[1]) + DIST_W'(chunk_count[2])
          + DIST_W'(chunk_count[3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy <= '0;
    else busy <= {busy[1:0], start};
  end

  assign done  = busy[2];
  assign match = errors <= DIST_W'(tolerance);

endmodule
