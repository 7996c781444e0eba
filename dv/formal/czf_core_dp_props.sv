// Q buffer assertions for simulation

module czf_core_dp_props
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES,
    localparam int unsigned WORD_W = $clog2(COLUMN_WORDS),
    localparam int unsigned FLYING_W = $clog2(COLUMN_WORDS + 1) + 1,
    localparam int unsigned COUNT_W = $clog2(COLUMN_WORDS + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [LANES-1:0]                     issue_valid,
    input logic [LANES-1:0][        WORD_W-1:0] issue_word,
    input logic                                 flush,
    input logic [LANES-1:0]                     a_valid,
    input logic [LANES-1:0]                     b1_valid,
    input logic [LANES-1:0]                     c_write,
    input logic [LANES-1:0][        WORD_W-1:0] c_word,
    input logic [LANES-1:0][       COUNT_W-1:0] count
);

  logic [LANES-1:0][COLUMN_WORDS-1:0] in_flight;
  logic [LANES-1:0][FLYING_W-1:0] flying;

  // Track the column words whose writes are in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (c_write[lane]) in_flight[lane][c_word[lane]] <= 1'b0;
        if (issue_valid[lane]) in_flight[lane][issue_word[lane]] <= 1'b1;
      end
      if (flush) in_flight <= '0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      flying[lane] = '0;
      for (int word = 0; word < COLUMN_WORDS; word++) flying[lane] += FLYING_W'(in_flight[lane][word]);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // One entry per column word with a write in flight, less the reads still in A and B1
    assert property (@(posedge clk) disable iff (!rst_n)
        FLYING_W'(count[lane]) + FLYING_W'(a_valid[lane]) + FLYING_W'(b1_valid[lane]) == flying[lane])
    else $error("czf_core_dp_props: lane %0d holds %0d Q entries for %0d words in flight", lane,
                count[lane], flying[lane]);

    assert property (@(posedge clk) disable iff (!rst_n) 32'(count[lane]) <= COLUMN_WORDS)
    else $error("czf_core_dp_props: lane %0d holds %0d Q entries", lane, count[lane]);
  end

endmodule

bind czf_core_dp czf_core_dp_props #(
    .CFG(CFG)
) u_core_dp_props (
    .clk(clk),
    .rst_n(rst_n),
    .issue_valid(issue_valid),
    .issue_word(issue_word),
    .flush(flush),
    .a_valid(a_valid),
    .b1_valid(b1_valid),
    .c_write(c_write),
    .c_word(c_word),
    .count(queue_count)
);
