// Gate-level reset check

`timescale 1ns / 1ps

module gate_reset_tb;

  localparam integer LineWidth = 256;
  localparam integer LlrWidth = 5;
  localparam integer ResetCycles = 8;
  localparam integer IdleCycles = 1000;
  localparam integer ApbTimeout = 100;
  localparam [31:0] IdValue = 32'h435A4601;
  localparam [31:0] StatusAfterReset = 32'h00060098;
  localparam [15:0] IdAddress = 16'h0000;
  localparam [15:0] StatusAddress = 16'h000C;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [15:0] paddr = 16'h0000;
  reg [31:0] pwdata = 32'h0;
  reg [3:0] pstrb = 4'h0;
  reg [2:0] pprot = 3'h0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  reg s_axis_llr_tvalid = 1'b0;
  wire s_axis_llr_tready;
  reg [LineWidth*LlrWidth-1:0] s_axis_llr_tdata = 0;
  wire m_axis_pay_tvalid;
  reg m_axis_pay_tready = 1'b1;
  wire m_axis_pay_tlast;
  reg s_axis_txp_tvalid = 1'b0;
  wire s_axis_txp_tready;
  reg [LineWidth-1:0] s_axis_txp_tdata = 0;
  wire m_axis_txc_tvalid;
  reg m_axis_txc_tready = 1'b1;

  integer errors = 0;
  integer checked_cycles = 0;
  integer ready_cycle = -1;
  integer cycle = 0;
  reg checking = 1'b0;
  reg [31:0] read_data;

  czf_top u_top (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata(s_axis_llr_tdata),
      .m_axis_pay_tvalid(m_axis_pay_tvalid),
      .m_axis_pay_tready(m_axis_pay_tready),
      .m_axis_pay_tdata(),
      .m_axis_pay_tlast(m_axis_pay_tlast),
      .m_axis_pay_tuser(),
      .s_axis_txp_tvalid(s_axis_txp_tvalid),
      .s_axis_txp_tready(s_axis_txp_tready),
      .s_axis_txp_tdata(s_axis_txp_tdata),
      .m_axis_txc_tvalid(m_axis_txc_tvalid),
      .m_axis_txc_tready(m_axis_txc_tready),
      .m_axis_txc_tdata(),
      .m_axis_txc_tuser()
  );

  always #1 clk = ~clk;

  // Check the control outputs before every rising edge after reset release
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles = checked_cycles + 1;
      check_known("pready", pready);
      check_known("pslverr", pslverr);
      check_known("irq", irq);
      check_known("s_axis_llr_tready", s_axis_llr_tready);
      check_known("s_axis_txp_tready", s_axis_txp_tready);
      check_known("m_axis_pay_tvalid", m_axis_pay_tvalid);
      check_known("m_axis_pay_tlast", m_axis_pay_tlast);
      check_known("m_axis_txc_tvalid", m_axis_txc_tvalid);
      if (ready_cycle < 0 && s_axis_llr_tready === 1'b1) begin
        ready_cycle = cycle;
        $display("gate: s_axis_llr_tready rose %0d cycles after reset release", cycle);
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  task check_known(input [8*24-1:0] name, input value);
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        errors = errors + 1;
        if (errors <= 20) $display("gate: FAIL %0s is %b %0d cycles after reset release", name, value, cycle);
      end
    end
  endtask

  // Read one register, waiting for pready
  task apb_read(input [15:0] address, output [31:0] data);
    integer waited;
    begin
      @(posedge clk);
      psel <= 1'b1;
      paddr <= address;
      pwrite <= 1'b0;
      @(posedge clk);
      penable <= 1'b1;
      waited = 0;
      @(negedge clk);
      while (pready !== 1'b1 && waited < ApbTimeout) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (pready !== 1'b1) begin
        errors = errors + 1;
        $display("gate: FAIL read of 0x%04h did not complete in %0d cycles", address, ApbTimeout);
      end
      data = prdata;
      if (pslverr !== 1'b0) begin
        errors = errors + 1;
        $display("gate: FAIL read of 0x%04h ended with pslverr %b", address, pslverr);
      end
      @(posedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  task expect_register(input [15:0] address, input [31:0] expected);
    begin
      apb_read(address, read_data);
      if (read_data !== expected) begin
        errors = errors + 1;
        $display("gate: FAIL register 0x%04h read %h, expected %h", address, read_data, expected);
      end else begin
        $display("gate: register 0x%04h reads %h as specified", address, read_data);
      end
    end
  endtask

  initial begin
    // Hold reset from an all-X start
    $display("gate: holding rst_n low for %0d cycles from an X start", ResetCycles);
    repeat (ResetCycles) @(posedge clk);

    // Release reset and watch the idle block
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    checking = 1'b1;
    $display("gate: reset released, checking control outputs for %0d idle cycles", IdleCycles);
    repeat (IdleCycles) @(posedge clk);
    if (ready_cycle < 0) begin
      errors = errors + 1;
      $display("gate: FAIL s_axis_llr_tready never rose after reset");
    end

    // Read the identity and status registers
    $display("gate: reading ID and STATUS");
    expect_register(IdAddress, IdValue);
    expect_register(StatusAddress, StatusAfterReset);
    repeat (20) @(posedge clk);

    $display("gate: %0d cycles checked, outputs checked: pready pslverr irq s_axis_llr_tready",
             checked_cycles);
    $display("gate: s_axis_txp_tready m_axis_pay_tvalid m_axis_pay_tlast m_axis_txc_tvalid");
    if (errors == 0) $display("gate: reset check PASS");
    else $display("gate: reset check FAIL, %0d errors", errors);
    $finish;
  end

endmodule
