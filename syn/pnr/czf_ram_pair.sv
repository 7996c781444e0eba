// Macro wrapper beside the RTL wrapper

module czf_ram_pair #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter bit WRITE_THROUGH = 1'b0,
    parameter int unsigned CYCLES = 20000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    output logic done,
    output int unsigned mismatches
);

  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_macro;
  logic [WIDTH-1:0] rd_rtl;
  int unsigned cycle = 0;
  int unsigned count = 0;
  logic compare = 1'b0;

  czf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .WRITE_THROUGH(WRITE_THROUGH)
  ) u_macro (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_macro)
  );

  czf_ram_1r1w_rtl #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .WRITE_THROUGH(WRITE_THROUGH)
  ) u_rtl (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_rtl)
  );

  // Fill every word first, then mix reads and writes at random
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      wr_data[bit_index] = ^{cycle, bit_index, 32'h9e37_79b9 * cycle + bit_index};
    end
    if (cycle < DEPTH) begin
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(cycle);
      rd_en   = 1'b0;
      rd_addr = '0;
    end else begin
      wr_en   = ((cycle * 7) % 3) != 0;
      wr_addr = ADDR_W'(((cycle * 2654435761) >> 7) % DEPTH);
      rd_en   = ((cycle * 5) % 4) != 0;
      rd_addr = (cycle % 9 == 0) ? wr_addr : ADDR_W'(((cycle * 40503) >> 3) % DEPTH);
    end
  end

  // Compare once the first read has landed
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rd_en) compare <= 1'b1;
    if (compare && (rd_macro !== rd_rtl)) count <= count + 1;
  end
  assign done = cycle >= DEPTH + CYCLES;
  assign mismatches = count;

endmodule
