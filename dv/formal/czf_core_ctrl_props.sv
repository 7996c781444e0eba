// Core scoreboard assertions for simulation

module czf_core_ctrl_props
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES,
    localparam int unsigned WORD_W = $clog2(COLUMN_WORDS),
    localparam int unsigned ROTATION_W = $clog2(CFG.Z_MAX),
    localparam int unsigned Z_WIDTH = $clog2(CFG.Z_MAX + 1)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [   Z_WIDTH-1:0]                   z,
    input logic [     LANES-1:0]                   issue_valid,
    input logic [     LANES-1:0][    WORD_W-1:0]   issue_word,
    input logic [     LANES-1:0]                   issue_from_app,
    input logic [     LANES-1:0][ROTATION_W-1:0]   issue_rotation,
    input logic [     LANES-1:0][ROTATION_W-1:0]   issue_shift,
    input logic                                    flush,
    input logic [     LANES-1:0]                   c_pop,
    input logic [     LANES-1:0]                   c_write,
    input logic [     LANES-1:0][    WORD_W-1:0]   c_word,
    input logic [     LANES-1:0][ROTATION_W-1:0]   c_shift,
    input logic                                    start,
    input logic                                    unload_rd_en
);

  logic [LANES-1:0][COLUMN_WORDS-1:0] in_flight;
  logic [LANES-1:0][COLUMN_WORDS-1:0][ROTATION_W-1:0] flight_shift;
  logic [LANES-1:0][COLUMN_WORDS-1:0] written;
  logic [LANES-1:0][COLUMN_WORDS-1:0][ROTATION_W-1:0] written_shift;
  logic [LANES-1:0] hit;
  logic [LANES-1:0] expect_from_app;
  logic [LANES-1:0][ROTATION_W-1:0] expect_rotation;

  // Track the reads whose writes are still in flight, and the columns written back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      flight_shift <= '0;
      written <= '0;
      written_shift <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (c_write[lane]) begin
          in_flight[lane][c_word[lane]] <= 1'b0;
          written[lane][c_word[lane]] <= 1'b1;
          written_shift[lane][c_word[lane]] <= c_shift[lane];
        end
        if (issue_valid[lane]) begin
          in_flight[lane][issue_word[lane]] <= 1'b1;
          flight_shift[lane][issue_word[lane]] <= issue_shift[lane];
        end
      end
      if (flush) in_flight <= '0;
      if (start) begin
        in_flight <= '0;
        written   <= '0;
      end
    end
  end

  // Expected read source and rotation, with the write of this cycle bypassed
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ROTATION_W-1:0] stored;
      hit[lane] = c_pop[lane] && (c_word[lane] == issue_word[lane]);
      expect_from_app[lane] = hit[lane] || written[lane][issue_word[lane]];
      stored = hit[lane] ? c_shift[lane] : written[lane][issue_word[lane]]
          ? written_shift[lane][issue_word[lane]] : '0;
      if (issue_shift[lane] >= stored) expect_rotation[lane] = issue_shift[lane] - stored;
      else expect_rotation[lane] = ROTATION_W'(Z_WIDTH'(issue_shift[lane]) + z - Z_WIDTH'(stored));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[lane] && !flush |->
        !in_flight[lane][issue_word[lane]] || (c_write[lane] && hit[lane]))
    else $error("czf_core_ctrl_props: lane %0d read a column with a write in flight", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[lane] && !flush |-> issue_from_app[lane] == expect_from_app[lane]
        && (!expect_from_app[lane] || issue_rotation[lane] == expect_rotation[lane]))
    else $error("czf_core_ctrl_props: lane %0d read the wrong source or rotation", lane);

    // The datapath writes back a column that was read, with the shift of its read
    assert property (@(posedge clk) disable iff (!rst_n)
        c_write[lane] |-> in_flight[lane][c_word[lane]]
        && c_shift[lane] == flight_shift[lane][c_word[lane]])
    else $error("czf_core_ctrl_props: lane %0d wrote back a column that was not read", lane);
  end

  assert property (@(posedge clk) disable iff (!rst_n) start && !flush |-> in_flight == '0)
  else $error("czf_core_ctrl_props: codeword started with writes in flight");

  assert property (@(posedge clk) disable iff (!rst_n) unload_rd_en |-> in_flight == '0)
  else $error("czf_core_ctrl_props: unload with writes in flight");

endmodule

bind czf_core_ctrl czf_core_ctrl_props #(
    .CFG(CFG)
) u_core_ctrl_props (
    .clk(clk),
    .rst_n(rst_n),
    .z(z),
    .issue_valid(issue_valid),
    .issue_word(issue_word),
    .issue_from_app(issue_from_app),
    .issue_rotation(issue_rotation),
    .issue_shift(issue_shift),
    .flush(flush),
    .c_pop(c_pop),
    .c_write(c_write),
    .c_word(c_word),
    .c_shift(c_shift),
    .start(start),
    .unload_rd_en(unload_rd_en)
);
