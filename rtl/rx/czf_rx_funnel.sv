// LLR funnel shifter

module czf_rx_funnel #(
    parameter int unsigned IN_N = 512,
    parameter int unsigned OUT_N = 256,
    parameter int unsigned ELEM_W = 5,
    parameter int unsigned SHIFT_W = 8
) (
    input  logic [   IN_N-1:0][ELEM_W-1:0] data_in,
    input  logic [SHIFT_W-1:0]             shift,
    output logic [  OUT_N-1:0][ELEM_W-1:0] data_out
);

  logic [SHIFT_W:0][IN_N-1:0][ELEM_W-1:0] level;

  // Shift by one power of two per level
  assign level[0] = data_in;
  for (genvar k = 0; k < SHIFT_W; k++) begin : g_level
    assign level[k+1] = shift[k] ? (level[k] >> (ELEM_W * (2 ** k))) : level[k];
  end

  assign data_out = level[SHIFT_W][OUT_N-1:0];

endmodule
