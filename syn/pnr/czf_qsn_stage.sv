// Stage A rotator of one lane

// Layout slice of the decoder core. The inputs stand for the held header, the rotation
// register and the APP read register that drive the QSN in czf_core_dp, and the output
// register stands for app_b1.
module czf_qsn_stage
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    localparam int unsigned SIZE = CFG.Z_MAX,
    localparam int unsigned WIDTH = CFG.APP_W,
    localparam int unsigned SIZE_W = $clog2(SIZE + 1),
    localparam int unsigned AMOUNT_W = $clog2(SIZE)
) (
    input  logic                           clk,
    input  logic [  SIZE_W-1:0]            z,
    input  logic [AMOUNT_W-1:0]            shift,
    input  logic [    SIZE-1:0][WIDTH-1:0] data_in,
    output logic [    SIZE-1:0][WIDTH-1:0] data_out
);

  logic [SIZE_W-1:0] z_a;
  logic [AMOUNT_W-1:0] shift_a;
  logic [SIZE-1:0][WIDTH-1:0] source_a;
  logic [SIZE-1:0][WIDTH-1:0] rotated;

  // Register the inputs
  always_ff @(posedge clk) begin
    z_a <= z;
    shift_a <= shift;
    source_a <= data_in;
  end

  czf_qsn #(
      .CFG  (CFG),
      .WIDTH(WIDTH)
  ) u_qsn (
      .z       (z_a),
      .shift   (shift_a),
      .data_in (source_a),
      .data_out(rotated)
  );

  // Register the rotated word
  always_ff @(posedge clk) data_out <= rotated;

endmodule
