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

  localparam int unsigned CHUNK_W = 32;
  localparam int unsigned CHUNKS = AW_MAX / CHUNK_W;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_W + 1);

  logic [OFFSETS-1:0][CHUNKS-1:0][CHUNK_W-1:0] mismatch;
  logic [OFFSETS-1:0][CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count;
  logic [OFFSETS-1:0][DIST_W-1:0] distance;
  logic [OFFSETS-1:0] match;
  logic [DIST_W-1:0] selected_errors;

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
      for (int c = 0; c < CHUNKS; c++) begin
        mismatch[p][c] = (window[p+c*CHUNK_W+:CHUNK_W] ^ aw_word[c*CHUNK_W+:CHUNK_W])
            & aw_mask[c*CHUNK_W+:CHUNK_W];
      end
    end
  end

  // Count mismatches per chunk of the word
  always_ff @(posedge clk) begin
    if (advance[0]) begin
      for (int p = 0; p < OFFSETS; p++) begin
        for (int c = 0; c < CHUNKS; c++) begin
          chunk_count[p][c] <= count_ones(mismatch[p][c]);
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
