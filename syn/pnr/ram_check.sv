// Macro wrapper check over four shapes

module czf_ram_check;

  logic clk = 1'b0;
  logic [3:0] done;
  int unsigned mismatches[4];

  always #1 clk = ~clk;

  czf_ram_pair #(
      .WIDTH(15),
      .DEPTH(512)
  ) u_profile (
      .clk       (clk),
      .done      (done[0]),
      .mismatches(mismatches[0])
  );

  czf_ram_pair #(
      .WIDTH(652),
      .DEPTH(9),
      .WRITE_THROUGH(1'b1)
  ) u_queue (
      .clk       (clk),
      .done      (done[1]),
      .mismatches(mismatches[1])
  );

  czf_ram_pair #(
      .WIDTH(100),
      .DEPTH(300),
      .WRITE_THROUGH(1'b1)
  ) u_odd (
      .clk       (clk),
      .done      (done[2]),
      .mismatches(mismatches[2])
  );

  czf_ram_pair #(
      .WIDTH(64),
      .DEPTH(8)
  ) u_flops (
      .clk       (clk),
      .done      (done[3]),
      .mismatches(mismatches[3])
  );

  // Report each shape
  initial begin
    wait (&done);
    $display("ram check: %0d cycles at %0t", u_profile.cycle, $time);
    $display("ram check: 512 x 15, %0d mismatches", mismatches[0]);
    $display("ram check: 9 x 652 write-through, %0d mismatches", mismatches[1]);
    $display("ram check: 300 x 100 write-through, %0d mismatches", mismatches[2]);
    $display("ram check: 8 x 64 in flops, %0d mismatches", mismatches[3]);
    if (mismatches[0] + mismatches[1] + mismatches[2] + mismatches[3] != 0) begin
      $display("ram check: FAIL");
      $fatal(1);
    end
    $display("ram check: PASS");
    $finish;
  end

endmodule
