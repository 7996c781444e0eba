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

  logic [WINDOW_W-1:0] window;
  logic [AW_MAX-1:0] word_bits;
  logic [AW_MAX-1:0] mismatch;
  logic [AW_CHUNKS-1:0][AW_CHUNK_COUNT_W-1:0] chunk_count;
  logic [2:0] busy;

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
      for (int c = 0; c < AW_CHUNKS; c++) begin
        chunk_count[c] <= aw_chunk_ones(mismatch[c*AW_CHUNK_W+:AW_CHUNK_W]);
      end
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
