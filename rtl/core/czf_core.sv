// Decoder core

module czf_core
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type hdr_t = czf_code_hdr_t,
    parameter type sched_t = czf_sched_entry_t,
    parameter type ibuf_wr_t = czf_ibuf_wr_t,
    parameter type desc_t = czf_cw_desc_t,
    parameter type status_t = czf_core_status_t,
    parameter type result_t = czf_cw_result_t,
    parameter type obuf_rd_t = czf_obuf_rd_t,
    parameter type obuf_data_t = czf_obuf_data_t
) (
    input  logic       clk,
    input  logic       rst_n,
    // active receive profile and schedule broadcast
    input  hdr_t       hdr,
    input  logic       sched_valid,
    input  sched_t     sched_entry,
    // input buffer from the dispatcher
    input  logic       ibuf_wr_valid,
    input  ibuf_wr_t   ibuf_wr,
    input  logic       ibuf_commit,
    input  desc_t      ibuf_desc,
    output status_t    status,
    // result and output buffer to the output unit
    output logic       res_valid,
    output result_t    res,
    input  logic       res_release,
    input  obuf_rd_t   obuf_rd,
    output obuf_data_t obuf_data,
    // observation: high in the cycle the first entry of processing position 0 issues, every iteration
    output logic       iteration_start
);

  localparam int unsigned ROWS = CFG.Z_MAX;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES;
  localparam int unsigned COLUMN_WORD_W = $clog2(COLUMN_WORDS);
  localparam int unsigned COLUMN_W = $clog2(CFG.NB_MAX + 1);
  localparam int unsigned SLOTS = (CFG.ROW_WEIGHT_MAX < COLUMN_WORDS) ? CFG.ROW_WEIGHT_MAX : COLUMN_WORDS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ENTRY_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned EDGE_W = $clog2(COLUMN_WORDS * CFG.COL_WEIGHT_MAX);
  localparam int unsigned ROTATION_W = $clog2(CFG.Z_MAX);
  localparam int unsigned Z_WIDTH = $clog2(CFG.Z_MAX + 1);
  localparam int unsigned LAYERS = CFG.MB_MAX;
  localparam int unsigned LAYER_W = $clog2(LAYERS);

  // The broadcast arrives in processing order, so the order table is not read here
  logic unused_order;
  assign unused_order = ^hdr.order;

  // Schedule store
  logic sched_rd_en;
  logic [LAYER_W-1:0] sched_rd_position;
  logic [ENTRY_COUNT_W-1:0] row_width;
  logic [LANES-1:0][ENTRY_COUNT_W-1:0] row_count;
  logic [LANES-1:0][EDGE_W-1:0] row_edge;
  logic [LANES-1:0][SLOTS-1:0][COLUMN_WORD_W-1:0] row_word;
  logic [LANES-1:0][SLOTS-1:0][ROTATION_W-1:0] row_shift;
  logic [LANES-1:0][COLUMN_WORDS-1:0][LAYERS-1:0] column_layers;

  // Schedule copy for the final check
  logic check_rd_en;
  logic [LAYER_W-1:0] check_rd_position;
  logic [ENTRY_COUNT_W-1:0] check_width;
  logic [LANES-1:0][ENTRY_COUNT_W-1:0] check_count;
  logic [LANES-1:0][SLOTS-1:0][COLUMN_WORD_W-1:0] check_word;
  logic [LANES-1:0][SLOTS-1:0][ROTATION_W-1:0] check_shift;

  // Stage I
  logic [LANES-1:0] issue_valid;
  logic [LANES-1:0][COLUMN_WORD_W-1:0] issue_word;
  logic [LANES-1:0] issue_from_app;
  logic [LANES-1:0][ROTATION_W-1:0] issue_rotation;
  logic [LANES-1:0][ROTATION_W-1:0] issue_shift;
  logic [LANES-1:0][SLOT_W-1:0] issue_slot;
  logic [LANES-1:0][EDGE_W-1:0] issue_edge;
  logic issue_first;
  logic issue_last;
  logic issue_message;
  logic [LAYER_W-1:0] issue_position;
  logic flush;

  // Stages B2 and C
  logic b2_clean;
  logic [LANES-1:0] c_pop;
  logic [LANES-1:0] c_write;
  logic [LANES-1:0][COLUMN_WORD_W-1:0] c_word;
  logic [LANES-1:0][ROTATION_W-1:0] c_shift;
  logic [LANES-1:0] changed;
  logic [LANES-1:0][COLUMN_WORD_W-1:0] changed_word;

  // Unload
  logic unload_rd_en;
  logic [COLUMN_WORD_W-1:0] unload_word;
  logic unload_last;
  logic [LANES-1:0][ROTATION_W-1:0] unload_rotation;
  logic [LANES-1:0] unload_written;
  logic unload_start;
  desc_t unload_desc;
  logic [ITER_W-1:0] unload_iterations;
  logic unload_check;
  logic unload_busy;
  logic unload_active;
  logic check_busy;
  logic [LANES-1:0][ROWS-1:0] unload_hard;
  logic [LANES-1:0][ROWS-1:0] unload_channel;

  czf_core_sched #(
      .CFG    (CFG),
      .sched_t(sched_t)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .row_weight       (hdr.weight),
      .sched_valid      (sched_valid),
      .sched_entry      (sched_entry),
      .rd_en            (sched_rd_en),
      .rd_position      (sched_rd_position),
      .row_width        (row_width),
      .row_count        (row_count),
      .row_edge         (row_edge),
      .row_word         (row_word),
      .row_shift        (row_shift),
      .check_rd_en      (check_rd_en),
      .check_rd_position(check_rd_position),
      .check_width      (check_width),
      .check_count      (check_count),
      .check_word       (check_word),
      .check_shift      (check_shift),
      .column_layers    (column_layers)
  );

  // The next unload waits for the check, which still reads the last one's hard decisions
  assign unload_busy = unload_active || check_busy;

  czf_core_ctrl #(
      .CFG     (CFG),
      .desc_t  (desc_t),
      .status_t(status_t)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .z                (Z_WIDTH'(hdr.z)),
      .mb               (hdr.mb),
      .nb               (hdr.nb),
      .iter_limit       (hdr.iter_limit),
      .sched_rd_en      (sched_rd_en),
      .sched_rd_position(sched_rd_position),
      .sched_valid      (sched_valid),
      .row_width        (row_width),
      .row_count        (row_count),
      .row_edge         (row_edge),
      .row_word         (row_word),
      .row_shift        (row_shift),
      .column_layers    (column_layers),
      .ibuf_commit      (ibuf_commit),
      .ibuf_desc        (ibuf_desc),
      .status           (status),
      .issue_valid      (issue_valid),
      .issue_word       (issue_word),
      .issue_from_app   (issue_from_app),
      .issue_rotation   (issue_rotation),
      .issue_shift      (issue_shift),
      .issue_slot       (issue_slot),
      .issue_edge       (issue_edge),
      .issue_first      (issue_first),
      .issue_last       (issue_last),
      .issue_message    (issue_message),
      .issue_position   (issue_position),
      .flush            (flush),
      .b2_clean         (b2_clean),
      .c_pop            (c_pop),
      .c_write          (c_write),
      .c_word           (c_word),
      .c_shift          (c_shift),
      .changed          (changed),
      .changed_word     (changed_word),
      .unload_rd_en     (unload_rd_en),
      .unload_word      (unload_word),
      .unload_last      (unload_last),
      .unload_rotation  (unload_rotation),
      .unload_written   (unload_written),
      .unload_start     (unload_start),
      .unload_desc      (unload_desc),
      .unload_iterations(unload_iterations),
      .unload_check     (unload_check),
      .unload_busy      (unload_busy),
      .res_valid        (res_valid),
      .iteration_start  (iteration_start)
  );

  czf_core_dp #(
      .CFG      (CFG),
      .ibuf_wr_t(ibuf_wr_t)
  ) u_dp (
      .clk           (clk),
      .rst_n         (rst_n),
      .z             (Z_WIDTH'(hdr.z)),
      .offset        (hdr.offset),
      .ibuf_wr_valid (ibuf_wr_valid),
      .ibuf_wr       (ibuf_wr),
      .issue_valid   (issue_valid),
      .issue_word    (issue_word),
      .issue_from_app(issue_from_app),
      .issue_rotation(issue_rotation),
      .issue_shift   (issue_shift),
      .issue_slot    (issue_slot),
      .issue_edge    (issue_edge),
      .issue_first   (issue_first),
      .issue_last    (issue_last),
      .issue_message (issue_message),
      .issue_position(issue_position),
      .flush         (flush),
      .b2_clean      (b2_clean),
      .c_pop         (c_pop),
      .c_write       (c_write),
      .c_word        (c_word),
      .c_shift       (c_shift),
      .changed       (changed),
      .changed_word  (changed_word),
      .unload_rd_en  (unload_rd_en),
      .unload_word   (unload_word),
      .unload_hard   (unload_hard),
      .unload_channel(unload_channel)
  );

  czf_core_unload #(
      .CFG        (CFG),
      .desc_t     (desc_t),
      .result_t   (result_t),
      .obuf_rd_t  (obuf_rd_t),
      .obuf_data_t(obuf_data_t)
  ) u_unload (
      .clk              (clk),
      .rst_n            (rst_n),
      .z                (Z_WIDTH'(hdr.z)),
      .mb               (hdr.mb),
      .nb               (COLUMN_W'(hdr.nb)),
      .kb               (COLUMN_W'(hdr.kb)),
      .start            (unload_start),
      .start_desc       (unload_desc),
      .start_iterations (unload_iterations),
      .start_check      (unload_check),
      .read_valid       (unload_rd_en),
      .read_word        (unload_word),
      .read_last        (unload_last),
      .read_rotation    (unload_rotation),
      .read_written     (unload_written),
      .hard             (unload_hard),
      .channel          (unload_channel),
      .busy             (unload_active),
      .check_rd_en      (check_rd_en),
      .check_rd_position(check_rd_position),
      .check_width      (check_width),
      .check_count      (check_count),
      .check_word       (check_word),
      .check_shift      (check_shift),
      .check_busy       (check_busy),
      .res_valid        (res_valid),
      .res              (res),
      .res_release      (res_release),
      .obuf_rd          (obuf_rd),
      .obuf_data        (obuf_data)
  );

`ifndef SYNTHESIS
  // Broadcast and header held from the unload start until the check ends
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_start || unload_active || check_busy |-> !sched_valid && $stable(
      hdr
  ))
  else $error("czf_core: schedule or header written while a final check is pending or running");
`endif

endmodule
