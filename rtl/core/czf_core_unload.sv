// Decoder core unload and output buffer

module czf_core_unload
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type desc_t = czf_cw_desc_t,
    parameter type result_t = czf_cw_result_t,
    parameter type obuf_rd_t = czf_obuf_rd_t,
    parameter type obuf_data_t = czf_obuf_data_t,
    localparam int unsigned ROWS = CFG.Z_MAX,
    localparam int unsigned Z_WIDTH = $clog2(CFG.Z_MAX + 1),
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES,
    localparam int unsigned COLUMN_WORD_W = $clog2(COLUMN_WORDS),
    localparam int unsigned COLUMN_W = $clog2(CFG.NB_MAX + 1),
    localparam int unsigned SLOTS = (CFG.ROW_WEIGHT_MAX < COLUMN_WORDS) ? CFG.ROW_WEIGHT_MAX : COLUMN_WORDS,
    localparam int unsigned ENTRY_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned ROTATION_W = $clog2(CFG.Z_MAX),
    localparam int unsigned LAYER_W = $clog2(CFG.MB_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic [ Z_WIDTH-1:0] z,
    input logic [    MB_W-1:0] mb,
    input logic [COLUMN_W-1:0] nb,
    input logic [COLUMN_W-1:0] kb,

    // Codeword to unload, with its first read
    input logic               start,
    input desc_t              start_desc,
    input logic  [ITER_W-1:0] start_iterations,
    input logic               start_check,

    // One column word per cycle, read by the datapath
    input  logic                                     read_valid,
    input  logic [COLUMN_WORD_W-1:0]                 read_word,
    input  logic                                     read_last,
    input  logic [        LANES-1:0][ROTATION_W-1:0] read_rotation,
    input  logic [        LANES-1:0]                 read_written,
    input  logic [        LANES-1:0][      ROWS-1:0] hard,
    input  logic [        LANES-1:0][      ROWS-1:0] channel,
    output logic                                     busy,

    // Final check against the schedule copy
    output logic                                                           check_rd_en,
    output logic [      LAYER_W-1:0]                                       check_rd_position,
    input  logic [ENTRY_COUNT_W-1:0]                                       check_width,
    input  logic [        LANES-1:0][ENTRY_COUNT_W-1:0]                    check_count,
    input  logic [        LANES-1:0][        SLOTS-1:0][COLUMN_WORD_W-1:0] check_word,
    input  logic [        LANES-1:0][        SLOTS-1:0][   ROTATION_W-1:0] check_shift,
    output logic                                                           check_busy,

    // Result and output buffer
    output logic       res_valid,
    output result_t    res,
    input  logic       res_release,
    input  obuf_rd_t   obuf_rd,
    output obuf_data_t obuf_data
);

  localparam int unsigned LANE_COUNT_W = $clog2(ROWS + 1);
  localparam int unsigned TOTAL_W = $bits(res.corrected);

  logic [ROWS-1:0] row_mask;

  logic u1_valid;
  logic u1_last;
  logic [COLUMN_WORD_W-1:0] u1_word;
  logic [LANES-1:0][ROTATION_W-1:0] u1_rotation;
  logic [LANES-1:0] u1_written;
  logic [LANES-1:0][ROWS-1:0] u1_rotated;
  logic [LANES-1:0][ROWS-1:0] u1_hard;

  logic u2_valid;
  logic u2_last;
  logic [COLUMN_WORD_W-1:0] u2_word;
  logic [LANES-1:0][ROWS-1:0] u2_hard;
  logic [LANES-1:0][ROWS-1:0] u2_channel;
  logic [LANES-1:0] u2_column_valid;
  logic [LANES-1:0] u2_systematic;
  logic [LANES-1:0][LANE_COUNT_W-1:0] u2_count;

  logic u3_valid;
  logic u3_last;
  logic [LANES-1:0][LANE_COUNT_W-1:0] u3_count;
  logic [TOTAL_W-1:0] u3_sum;
  logic [TOTAL_W-1:0] corrected;

  logic check_wanted;
  logic check_request;
  logic check_done;
  logic check_fail;
  logic [LANES-1:0] check_wr_en;
  logic [LANES-1:0][ROWS-1:0] check_wr_data;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) row_mask[row] <= (Z_WIDTH'(row) < z);
  end

  // Stage U1: undo the stored rotation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid <= 1'b0;
      u2_valid <= 1'b0;
      u3_valid <= 1'b0;
    end else begin
      u1_valid <= read_valid;
      u2_valid <= u1_valid;
      u3_valid <= u2_valid;
    end
  end

  always_ff @(posedge clk) begin
    u1_last <= read_last;
    u1_word <= read_word;
    u1_written <= read_written;
    for (int lane = 0; lane < LANES; lane++) begin
      u1_rotation[lane] <= (read_rotation[lane] == '0) ? '0
                                                       : ROTATION_W'(z - Z_WIDTH'(read_rotation[lane]));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    czf_qsn #(
        .CFG  (CFG),
        .WIDTH(1)
    ) u_qsn (
        .z       (z),
        .shift   (u1_rotation[lane]),
        .data_in (hard[lane]),
        .data_out(u1_rotated[lane])
    );

    // Columns never written keep their channel sign
    assign u1_hard[lane] = u1_written[lane] ? u1_rotated[lane] : channel[lane];

    // Stage U2: write the output buffer and count per lane
    assign u2_column_valid[lane] = ((COLUMN_W'(u2_word) << LANE_W) + COLUMN_W'(lane)) < nb;
    assign u2_systematic[lane] = ((COLUMN_W'(u2_word) << LANE_W) + COLUMN_W'(lane)) < kb;
    assign u2_count[lane] = u2_column_valid[lane] ? LANE_COUNT_W'($countones(
        (u2_hard[lane] ^ u2_channel[lane]) & row_mask
    )) : '0;

    czf_ram_1r1w #(
        .WIDTH(ROWS),
        .DEPTH(COLUMN_WORDS),
        .WRITE_THROUGH(1'b0)
    ) u_output_ram (
        .clk    (clk),
        .wr_en  (u2_valid && u2_systematic[lane]),
        .wr_addr(u2_word),
        .wr_data(u2_hard[lane] & row_mask),
        .rd_en  (obuf_rd.enable[lane]),
        .rd_addr(COLUMN_WORD_W'(obuf_rd.address[lane])),
        .rd_data(obuf_data[lane])
    );

    // Every block goes to the final check, parity included
    assign check_wr_en[lane]   = u2_valid && u2_column_valid[lane];
    assign check_wr_data[lane] = u2_hard[lane] & row_mask;
  end

  // Check every layer on the unloaded hard decisions once the last word is written. The
  // check runs beside the next codeword's decode, so it adds no core time.
  assign check_request = u2_valid && u2_last && check_wanted;

  czf_core_check #(
      .CFG(CFG)
  ) u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .z                (z),
      .mb               (mb),
      .hard_wr_en       (check_wr_en),
      .hard_wr_word     (u2_word),
      .hard_wr_data     (check_wr_data),
      .request          (check_request),
      .sched_rd_en      (check_rd_en),
      .sched_rd_position(check_rd_position),
      .row_width        (check_width),
      .row_count        (check_count),
      .row_word         (check_word),
      .row_shift        (check_shift),
      .busy             (check_busy),
      .done             (check_done),
      .fail             (check_fail)
  );

  always_ff @(posedge clk) begin
    u2_last <= u1_last;
    u2_word <= u1_word;
    u2_hard <= u1_hard;
    u2_channel <= channel;
    u3_last <= u2_last;
    u3_count <= u2_count;
  end

  // Stage U3: add up the corrected bits
  always_comb begin
    u3_sum = corrected;
    for (int lane = 0; lane < LANES; lane++) u3_sum = u3_sum + TOTAL_W'(u3_count[lane]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected <= '0;
      res_valid <= 1'b0;
      res <= '0;
      check_wanted <= 1'b0;
    end else begin
      if (start) begin
        corrected <= '0;
        res.desc <= start_desc;
        res.iterations <= start_iterations;
        res.uncorrectable <= 1'b0;
        res.checked <= !start_check;
        check_wanted <= start_check;
      end else if (u3_valid) begin
        corrected <= u3_sum;
      end

      // A stopped codeword needs no check, one at the limit is marked when its check ends
      if (check_done) begin
        res.uncorrectable <= check_fail;
        res.checked <= 1'b1;
      end

      if (u3_valid && u3_last) begin
        res.corrected <= u3_sum;
        res_valid <= 1'b1;
      end else if (res_release) begin
        res_valid <= 1'b0;
      end
    end
  end

  assign busy = u1_valid || u2_valid || u3_valid;

`ifndef SYNTHESIS
  // Result held until released, the check outcome set once
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_release |=> res_valid && $stable(
      res.desc
  ) && $stable(
      res.iterations
  ) && $stable(
      res.corrected
  ))
  else $error("czf_core_unload: result changed while waiting for release");
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res.checked && !res_release |=> res.checked && $stable(
      res.uncorrectable
  ))
  else $error("czf_core_unload: check outcome changed after it was given");
  assert property (@(posedge clk) disable iff (!rst_n) res_release |-> res.checked)
  else $error("czf_core_unload: release before the final check ended");
  assert property (@(posedge clk) disable iff (!rst_n) check_done |-> check_wanted && !start)
  else $error("czf_core_unload: check ended without a codeword waiting for it");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !res_valid && !busy)
  else $error("czf_core_unload: unload started over an unreleased result");
  assert property (@(posedge clk) disable iff (!rst_n) res_release |-> res_valid)
  else $error("czf_core_unload: release without a result");
`endif

endmodule
