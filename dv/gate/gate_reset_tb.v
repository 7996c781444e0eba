// Gate-level reset check

`timescale 1ns / 1ps

module gate_reset_tb;

  localparam integer LineWidth = 256;
  localparam integer LlrWidth = 5;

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

  integer ready_cycle = -1;

`include "gate_reset_checks.vh"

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

  initial begin
    reset_from_x("control outputs");
    if (ready_cycle < 0) begin
      errors = errors + 1;
      $display("gate: FAIL s_axis_llr_tready never rose after reset");
    end
    read_id_and_status();

    $display("gate: %0d cycles checked, outputs checked: pready pslverr irq s_axis_llr_tready",
             checked_cycles);
    $display("gate: s_axis_txp_tready m_axis_pay_tvalid m_axis_pay_tlast m_axis_txc_tvalid");
    if (errors == 0) $display("gate: reset check PASS");
    else $display("gate: reset check FAIL, %0d errors", errors);
    $finish;
  end

endmodule
