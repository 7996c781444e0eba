// Core input cover points

module czf_core_cover
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type ibuf_wr_t = czf_ibuf_wr_t,
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned ROWS = CFG.Z_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic [Z_W-1:0] z,
    input logic ibuf_wr_valid,
    input ibuf_wr_t ibuf_wr,
    input logic ibuf_commit
);

  logic write_zero;
  logic written;
  logic all_zero;

  // Test the written LLRs below Z
  always_comb begin
    write_zero = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int row = 0; row < ROWS; row++) begin
        if (ibuf_wr.enable[lane] && (row < 32'(z)) && (ibuf_wr.llr[lane][row] != '0))
          write_zero = 1'b0;
      end
    end
  end

  // Track whether every write of the codeword so far was zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written  <= 1'b0;
      all_zero <= 1'b1;
    end else if (ibuf_commit) begin
      written  <= 1'b0;
      all_zero <= 1'b1;
    end else if (ibuf_wr_valid) begin
      written  <= 1'b1;
      all_zero <= all_zero && write_zero;
    end
  end

  all_zero_llr :
  cover property (@(posedge clk) disable iff (!rst_n)
      ibuf_commit && (written || ibuf_wr_valid) && all_zero && (write_zero || !ibuf_wr_valid));

endmodule

bind czf_core czf_core_cover #(
    .CFG(CFG),
    .ibuf_wr_t(ibuf_wr_t)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .z(hdr.z),
    .ibuf_wr_valid(ibuf_wr_valid),
    .ibuf_wr(ibuf_wr),
    .ibuf_commit(ibuf_commit)
);
