// Gate-level reset bench checks

  localparam integer ResetCycles = 8;
  localparam integer IdleCycles = 1000;
  localparam integer ApbTimeout = 100;
  localparam [31:0] IdValue = 32'h435A4601;
  localparam [31:0] StatusAfterReset = 32'h00060098;
  localparam [15:0] IdAddress = 16'h0000;
  localparam [15:0] StatusAddress = 16'h000C;

  integer errors = 0;
  integer checked_cycles = 0;
  integer cycle = 0;
  reg checking = 1'b0;
  reg [31:0] read_data;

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

  // Hold reset from an all-X start, then release it and run idle with the checks on
  task reset_from_x(input [8*48-1:0] watched);
    begin
      $display("gate: holding rst_n low for %0d cycles from an X start", ResetCycles);
      repeat (ResetCycles) @(posedge clk);

      @(negedge clk);
      rst_n = 1'b1;
      cycle = 0;
      checking = 1'b1;
      $display("gate: reset released, checking %0s for %0d idle cycles", watched, IdleCycles);
      repeat (IdleCycles) @(posedge clk);
    end
  endtask

  // Read the identity and status registers
  task read_id_and_status;
    begin
      $display("gate: reading ID and STATUS");
      expect_register(IdAddress, IdValue);
      expect_register(StatusAddress, StatusAfterReset);
      repeat (20) @(posedge clk);
    end
  endtask
