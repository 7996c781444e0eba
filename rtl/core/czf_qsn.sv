// Quasi-cyclic shift network

module czf_qsn
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter int unsigned WIDTH = CFG.APP_W,
    localparam int unsigned SIZE = CFG.Z_MAX,
    localparam int unsigned SIZE_W = $clog2(SIZE + 1),
    localparam int unsigned AMOUNT_W = $clog2(SIZE)
) (
    input  logic [  SIZE_W-1:0]            z,
    input  logic [AMOUNT_W-1:0]            shift,
    input  logic [    SIZE-1:0][WIDTH-1:0] data_in,
    output logic [    SIZE-1:0][WIDTH-1:0] data_out
);

  localparam int unsigned FLAT_W = SIZE * WIDTH;
  localparam int unsigned FLAT_SHIFT_W = $clog2(FLAT_W + 1);

  logic [SIZE_W-1:0] span;
  logic [AMOUNT_W-1:0] wrap_shift;
  logic [FLAT_SHIFT_W-1:0] direct_bits;
  logic [FLAT_SHIFT_W-1:0] wrap_bits;
  logic [FLAT_SHIFT_W-1:0] span_bits;
  logic [FLAT_W-1:0] direct;
  logic [FLAT_W-1:0] wrapped;
  logic [FLAT_W-1:0] keep;

  // Positions below z - shift read in[t + shift], the rest wrap by z
  assign span = z - SIZE_W'(shift);
  assign direct_bits = FLAT_SHIFT_W'(shift) * FLAT_SHIFT_W'(WIDTH);
  assign wrap_shift = AMOUNT_W'(SIZE_W'(shift) + SIZE_W'(SIZE) - z);
  assign wrap_bits = FLAT_SHIFT_W'(wrap_shift) * FLAT_SHIFT_W'(WIDTH);
  assign span_bits = FLAT_SHIFT_W'(span) * FLAT_SHIFT_W'(WIDTH);

  // Two rotations of the full vector, merged by position
  assign direct = (data_in >> direct_bits) | (data_in << (FLAT_SHIFT_W'(FLAT_W) - direct_bits));
  assign wrapped = (data_in >> wrap_bits) | (data_in << (FLAT_SHIFT_W'(FLAT_W) - wrap_bits));
  assign keep = ~({FLAT_W{1'b1}} << span_bits);
  assign data_out = (direct & keep) | (wrapped & ~keep);

endmodule
