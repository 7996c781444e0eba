// Statistics counters and snapshot

module czf_stats
  import czf_pkg::*;
#(
    // Counter widths are fixed by the register map, not by the build
    /* verilator lint_off UNUSEDPARAM */
    parameter czf_cfg_t CFG = CZF_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter type rx_event_t = czf_rx_event_t,
    parameter type cw_event_t = czf_cw_event_t
) (
    input logic clk,
    input logic rst_n,

    // Lock gained only feeds the interrupt
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_event_t rx_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      cw_event_valid,
    input cw_event_t cw_event,

    input logic snapshot,
    input logic clear,

    // Shadow read
    input  logic [APB_ADDR_W-1:0] read_address,
    output logic                  read_hit,
    output logic [APB_DATA_W-1:0] read_data
);

  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned SUM_W = 48;
  localparam int unsigned BINS = 16;

  typedef struct packed {
    logic [COUNTER_W-1:0] decoded;
    logic [COUNTER_W-1:0] uncorrectable;
    logic [SUM_W-1:0] corrected;
    logic [SUM_W-1:0] code_bits;
    logic [COUNTER_W-1:0] superframes;
    logic [COUNTER_W-1:0] aw_errors;
    logic [COUNTER_W-1:0] lock_losses;
    logic [BINS-1:0][COUNTER_W-1:0] iter_hist;
  } counters_t;

  counters_t count;
  counters_t shadow;

  // Register the events to keep the wide adds in a stage of their own
  logic cw_valid_q;
  cw_event_t cw_q;
  logic superframe_q;
  logic lock_lost_q;
  logic [AW_LEN_W-1:0] aw_errors_q;
  logic [BINS-1:0] bin_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_valid_q <= 1'b0;
      cw_q <= '0;
      superframe_q <= 1'b0;
      lock_lost_q <= 1'b0;
      aw_errors_q <= '0;
    end else begin
      cw_valid_q <= cw_event_valid;
      cw_q <= cw_event;
      superframe_q <= rx_event.superframe;
      lock_lost_q <= rx_event.lock_lost;
      aw_errors_q <= rx_event.aw_errors;
    end
  end

  always_comb begin
    for (int bin = 0; bin < int'(BINS); bin++) begin
      bin_hit[bin] = cw_valid_q && (cw_q.iterations == ITER_W'(bin + 1));
    end
  end

  // Delay the snapshot and the clear by the same stage as the events. An event
  // in the cycle of the command then lands after it and an earlier one before.
  logic snapshot_q;
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      snapshot_q <= snapshot;
      clear_q <= clear;
    end
  end

  // Count from zero after a clear
  counters_t start;

  assign start = clear_q ? '0 : count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= start;
      if (cw_valid_q) begin
        count.decoded   <= start.decoded + 1'b1;
        count.corrected <= start.corrected + SUM_W'(cw_q.corrected);
        count.code_bits <= start.code_bits + SUM_W'(cw_q.code_bits);
        if (cw_q.uncorrectable) count.uncorrectable <= start.uncorrectable + 1'b1;
      end
      for (int bin = 0; bin < int'(BINS); bin++) begin
        if (bin_hit[bin]) count.iter_hist[bin] <= start.iter_hist[bin] + 1'b1;
      end
      if (superframe_q) begin
        count.superframes <= start.superframes + 1'b1;
        count.aw_errors   <= start.aw_errors + COUNTER_W'(aw_errors_q);
      end
      if (lock_lost_q) count.lock_losses <= start.lock_losses + 1'b1;
    end
  end

  // Copy to the shadows, before a same-cycle clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow <= '0;
    else if (snapshot_q) shadow <= count;
  end

  // Read the shadows
  localparam logic [APB_ADDR_W-1:0] HIST_END = REG_STAT_ITER_HIST0 + APB_ADDR_W'(4 * BINS);

  logic [3:0] hist_bin;

  // The histogram base is 64-byte aligned, so the bin is the word address
  assign hist_bin = read_address[5:2];

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    if ((read_address >= REG_STAT_ITER_HIST0) && (read_address < HIST_END)) begin
      read_data = shadow.iter_hist[hist_bin];
    end else begin
      unique case (read_address)
        REG_STAT_DECODED: read_data = shadow.decoded;
        REG_STAT_UNCORRECTABLE: read_data = shadow.uncorrectable;
        REG_STAT_CORRECTED_LO: read_data = shadow.corrected[31:0];
        REG_STAT_CORRECTED_HI: read_data = APB_DATA_W'(shadow.corrected[SUM_W-1:32]);
        REG_STAT_CODE_BITS_LO: read_data = shadow.code_bits[31:0];
        REG_STAT_CODE_BITS_HI: read_data = APB_DATA_W'(shadow.code_bits[SUM_W-1:32]);
        REG_STAT_SUPERFRAMES: read_data = shadow.superframes;
        REG_STAT_AW_ERRORS: read_data = shadow.aw_errors;
        REG_STAT_LOCK_LOSSES: read_data = shadow.lock_losses;
        default: read_hit = 1'b0;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Check event fields are in range
  assert property (@(posedge clk) disable iff (!rst_n)
      cw_event_valid |-> (cw_event.iterations != '0) && (32'(cw_event.iterations) <= BINS))
  else $error("czf_stats: codeword event with %0d iterations", cw_event.iterations);
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_event.superframe |-> (32'(rx_event.aw_errors) <= AW_MAX));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bin_hit));
`endif

endmodule
