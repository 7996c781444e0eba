// Alignment word correlators

module czf_hunt
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned OFFSETS = CFG.LINE_W,
    localparam int unsigned WINDOW_W = CFG.LINE_W + AW_MAX - 1,
    localparam int unsigned DIST_W = $clog2(AW_MAX + 1)
) (
    input logic clk,

    input logic [         3:0] advance,
    input logic [WINDOW_W-1:0] window,

    input logic [  AW_MAX-1:0] aw_word,
    input logic [  AW_MAX-1:0] aw_mask,
    input logic [   TOL_W-1:0] tolerance,
    input logic [LINE_OFFSET_W-1:0] check_offset,

    output logic                     found,
    output logic [LINE_OFFSET_W-1:0] found_offset,
    output logic                     check_match,
    output logic [       DIST_W-1:0] check_errors
);

  logic [OFFSETS-1:0][AW_CHUNKS-1:0][AW_CHUNK_W-1:0] mismatch;
  logic [OFFSETS-1:0][AW_CHUNKS-1:0][AW_CHUNK_COUNT_W-1:0] chunk_count;
  logic [OFFSETS-1:0][DIST_W-1:0] distance;
  logic [OFFSETS-1:0] match;
  logic [DIST_W-1:0] selected_errors;

  // Lowest set bit as a balanced tree
  function automatic logic [LINE_OFFSET_W:0] first_set(input logic [OFFSETS-1:0] bits);
    logic [OFFSETS-1:0] valid;
    logic [OFFSETS-1:0][LINE_OFFSET_W-1:0] index;
    valid = bits;
    index = '0;
    for (int level = 0; level < LINE_OFFSET_W; level++) begin
      for (int i = 0; i < (OFFSETS >> (level + 1)); i++) begin
        index[i] = valid[2*i] ? index[2*i] : (index[2*i+1] | LINE_OFFSET_W'(1 << level));
        valid[i] = valid[2*i] | valid[2*i+1];
      end
    end
    return {valid[0], index[0]};
  endfunction

  // Compare every start position with the word
  always_comb begin
    for (int p = 0; p < OFFSETS; p++) begin
      for (int c = 0; c < AW_CHUNKS; c++) begin
        mismatch[p][c] = (window[p+c*AW_CHUNK_W+:AW_CHUNK_W] ^ aw_word[c*AW_CHUNK_W+:AW_CHUNK_W])
            & aw_mask[c*AW_CHUNK_W+:AW_CHUNK_W];
      end
    end
  end

  // Count mismatches per chunk of the word
  always_ff @(posedge clk) begin
    if (advance[0]) begin
      for (int p = 0; p < OFFSETS; p++) begin
        for (int c = 0; c < AW_CHUNKS; c++) begin
          chunk_count[p][c] <= aw_chunk_ones(mismatch[p][c]);
        end
      end
    end
  end

  // Add the chunks
  always_ff @(posedge clk) begin
    if (advance[1]) begin
      for (int p = 0; p < OFFSETS; p++) begin
        distance[p] <= DIST_W'(chunk_count[p][0]) + DIST_W'(chunk_count[p][1])
            + DIST_W'(chunk_count[p][2]) + DIST_W'(chunk_count[p][3]);
      end
    end
  end

  // Compare with the tolerance and pick the checked offset
  always_ff @(posedge clk) begin
    if (advance[2]) begin
      for (int p = 0; p < OFFSETS; p++) match[p] <= distance[p] <= DIST_W'(tolerance);
      selected_errors <= distance[check_offset];
    end
  end

  // Find the lowest match
  always_ff @(posedge clk) begin
    if (advance[3]) begin
      {found, found_offset} <= first_set(match);
      check_match <= selected_errors <= DIST_W'(tolerance);
      check_errors <= selected_errors;
    end
  end

endmodule
