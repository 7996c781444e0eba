// Synchronous FIFO in flops

module czf_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data,

    output logic [COUNT_W-1:0] count
);

  data_t slots[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic push;
  logic pop;

  assign in_ready = (count < COUNT_W'(DEPTH));
  assign out_valid = (count != '0);
  assign out_data = slots[read_ptr];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Store
  always_ff @(posedge clk) begin
    if (push) slots[write_ptr] <= in_data;
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (push) write_ptr <= (32'(write_ptr) == DEPTH - 1) ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= (32'(read_ptr) == DEPTH - 1) ? '0 : read_ptr + 1'b1;
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

`ifndef SYNTHESIS
  // Handshake and occupancy
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("czf_fifo: producer dropped valid while stalled");
`endif

endmodule
