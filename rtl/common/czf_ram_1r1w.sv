// Two-port RAM wrapper

module czf_ram_1r1w #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter bit WRITE_THROUGH = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  // Registered read, with the same-cycle write forwarded when asked for
  always_ff @(posedge clk) begin
    if (rd_en) begin
      if (WRITE_THROUGH && wr_en && (wr_addr == rd_addr)) rd_data <= wr_data;
      else rd_data <= mem[rd_addr];
    end
  end

`ifndef SYNTHESIS
  // Address range
  assert property (@(posedge clk) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("czf_ram_1r1w: write address %0d out of range", wr_addr);
  assert property (@(posedge clk) rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("czf_ram_1r1w: read address %0d out of range", rd_addr);
`endif

endmodule
