// Gate-level reset check of the APB side

`timescale 1ns / 1ps

module gate_regs_reset_tb;

  localparam integer ResetCycles = 8;
  localparam integer IdleCycles = 1000;
  localparam integer ApbTimeout = 100;
  localparam [31:0] IdValue = 32'h435A4601;
  localparam [31:0] StatusAfterReset = 32'h00060098;
  localparam [15:0] IdAddress = 16'h0000;
  localparam [15:0] StatusAddress = 16'h000C;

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

  integer errors = 0;
  integer checked_cycles = 0;
  integer cycle = 0;
  reg checking = 1'b0;
  reg [31:0] read_data;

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

  task check_known(input [8*24-1:0] name, input value);
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        errors = errors + 1;
        if (errors <= 20) $display("gate: FAIL %0s is %b %0d cycles after reset release", name, value, cycle);
      end
    end
  endtask

  // Read one register, waiting for pready
  task expect_register(input [15:0] address, input [31:0] expected);
    integer waited;
    begin
      @(posedge clk);
      psel <= 1'b1;
      paddr <= address;
      @(posedge clk);
      penable <= 1'b1;
      waited = 0;
      @(negedge clk);
      while (pready !== 1'b1 && waited < ApbTimeout) begin
        @(negedge clk);
        waited = waited + 1;
      end
      read_data = prdata;
      if (pready !== 1'b1 || pslverr !== 1'b0 || read_data !== expected) begin
        errors = errors + 1;
        $display("gate: FAIL register 0x%04h read %h (pready %b, pslverr %b), expected %h", address, read_data,
                 pready, pslverr, expected);
      end else begin
        $display("gate: register 0x%04h reads %h as specified", address, read_data);
      end
      @(posedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  initial begin
    // Hold reset from an all-X start
    $display("gate: holding rst_n low for %0d cycles from an X start", ResetCycles);
    repeat (ResetCycles) @(posedge clk);

    // Release reset and watch the idle APB side
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    checking = 1'b1;
    $display("gate: reset released, checking pready, pslverr and irq for %0d idle cycles", IdleCycles);
    repeat (IdleCycles) @(posedge clk);

    // Read the identity and status registers
    $display("gate: reading ID and STATUS");
    expect_register(IdAddress, IdValue);
    expect_register(StatusAddress, StatusAfterReset);
    repeat (20) @(posedge clk);

    $display("gate: %0d cycles checked", checked_cycles);
    if (errors == 0) $display("gate: APB reset check PASS");
    else $display("gate: APB reset check FAIL, %0d errors", errors);
    $finish;
  end

endmodule
