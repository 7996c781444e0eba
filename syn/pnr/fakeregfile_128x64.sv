// Register-file macro model

// Simulation view of the ASAP7 fakeregfile_128x64 macro, which comes with a LEF and a
// Liberty view only. Enables are taken as active high, a read returns the word held
// before a write to the same row in the same cycle, and the read data holds between reads.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

  // Write the unmasked bits
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
