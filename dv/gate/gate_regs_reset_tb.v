// Gate-level reset check of the APB side

`timescale 1ns / 1ps

module gate_regs_reset_tb;

  // Idle core status of both cores: input buffer free, idle, tag 0
  localparam [13:0] CoresIdle = {2{7'b1100000}};

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [15:0] paddr = 16'h0000;
  wire rst_sync_n;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [150:0] ctrl;
  wire [49:0] prof_req;
  wire [35:0] prof_rsp;
  wire [80:0] prof_state;

`include "gate_reset_checks.vh"

  czf_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Tie the transmit, receive and core sides to idle
  czf_regs u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(32'h0),
      .pstrb(4'h0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .ctrl(ctrl),
      .tx_idle(1'b1),
      .rx_idle(1'b1),
      .rx_state(2'd0),
      .rx_event(11'd0),
      .cw_event_valid(1'b0),
      .cw_event(32'd0),
      .prof_req(prof_req),
      .prof_rsp(prof_rsp),
      .prof_state(prof_state)
  );

  czf_profile u_profile (
      .clk(clk),
      .rst_n(rst_sync_n),
      .prof_req(prof_req),
      .prof_rsp(prof_rsp),
      .prof_state(prof_state),
      .aw_len(ctrl[20:13]),
      .tx_hdr(),
      .rx_hdr(),
      .tx_sched_valid(),
      .tx_sched_entry(),
      .rx_sched_valid(),
      .rx_sched_entry(),
      .tx_hold(),
      .tx_held(1'b0),
      .rx_hold(),
      .rx_held(1'b0),
      .dispatch_idle(1'b1),
      .core_status(CoresIdle)
  );

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Check the APB outputs before every rising edge after reset release
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles = checked_cycles + 1;
      check_known("pready", pready);
      check_known("pslverr", pslverr);
      check_known("irq", irq);
    end
  end

  initial begin
    reset_from_x("pready, pslverr and irq");
    read_id_and_status();

    $display("gate: %0d cycles checked", checked_cycles);
    if (errors == 0) $display("gate: APB reset check PASS");
    else $display("gate: APB reset check FAIL, %0d errors", errors);
    $finish;
  end

endmodule
