// Hunt correlator group

// Layout slice of the hunt correlators. czf_hunt is built for a line of GROUP start
// positions, so every correlator is the one of the framer and only the lowest-match tree
// and the checked-distance select are smaller. The input registers stand for the
// framer's stage registers, settings and stage enables. The correlator outputs are
// flops already.
module czf_hunt_group
  import czf_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    localparam int unsigned WINDOW_W = GROUP + AW_MAX - 1,
    localparam int unsigned GROUP_W = $clog2(GROUP),
    localparam int unsigned DIST_W = $clog2(AW_MAX + 1)
) (
    input logic clk,

    input logic [         3:0] advance,
    input logic [WINDOW_W-1:0] window,
    input logic [  AW_MAX-1:0] aw_word,
    input logic [  AW_MAX-1:0] aw_mask,
    input logic [   TOL_W-1:0] tolerance,
    input logic [ GROUP_W-1:0] check_offset,

    output logic                     found,
    output logic [LINE_OFFSET_W-1:0] found_offset,
    output logic                     check_match,
    output logic [       DIST_W-1:0] check_errors
);

  function automatic czf_cfg_t group_cfg();
    czf_cfg_t cfg = CZF_CFG;
    cfg.LINE_W = GROUP;
    return cfg;
  endfunction

  localparam czf_cfg_t GROUP_CFG = group_cfg();

  logic [3:0] advance_q;
  logic [WINDOW_W-1:0] window_q;
  logic [AW_MAX-1:0] aw_word_q;
  logic [AW_MAX-1:0] aw_mask_q;
  logic [TOL_W-1:0] tolerance_q;
  logic [GROUP_W-1:0] check_offset_q;

  // Register the inputs
  always_ff @(posedge clk) begin
    advance_q      <= advance;
    window_q       <= window;
    aw_word_q      <= aw_word;
    aw_mask_q      <= aw_mask;
    tolerance_q    <= tolerance;
    check_offset_q <= check_offset;
  end

  // Keep the checked position inside the group
  czf_hunt #(
      .CFG(GROUP_CFG)
  ) u_hunt (
      .clk(clk),
      .advance(advance_q),
      .window(window_q),
      .aw_word(aw_word_q),
      .aw_mask(aw_mask_q),
      .tolerance(tolerance_q),
      .check_offset(LINE_OFFSET_W'(check_offset_q)),
      .found(found),
      .found_offset(found_offset),
      .check_match(check_match),
      .check_errors(check_errors)
  );

endmodule
