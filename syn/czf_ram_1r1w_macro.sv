// RAM wrapper timing stand-in

// Replaces rtl/common/czf_ram_1r1w.sv in the full-size datapath runs. The array becomes a
// single word, so the cell count drops to a few flops per bit, while the read register,
// its enable and the write-through select stay as in the wrapper. Address and enable pins
// end in kept flops, as they would at a macro's inputs.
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

  (* keep *) logic [2*ADDR_W+1:0] pins;
  logic [WIDTH-1:0] word;

  // Capture the pins
  always_ff @(posedge clk) pins <= {wr_en, wr_addr, rd_en, rd_addr};

  // Stand in for the array
  always_ff @(posedge clk) begin
    if (wr_en) word <= wr_data;
  end

  // Read register with the same-cycle write forwarded when asked for
  always_ff @(posedge clk) begin
    if (rd_en) begin
      if (WRITE_THROUGH && wr_en && (wr_addr == rd_addr)) rd_data <= wr_data;
      else rd_data <= word;
    end
  end

endmodule
