// Reduced decoder core without its datapath

// Layout top of the reduced core with czf_core_dp taken out, wired as in czf_core. The
// datapath is over the cell limit of one layout at every size the profile rules allow,
// so its side of each connection is a port here.
module czf_core_reduced_shell
  import czf_pkg::*;
  import czf_reduced_pkg::*;
#(
    localparam czf_cfg_t CFG = CZF_CFG_REDUCED,
    localparam int unsigned ROWS = CFG.Z_MAX,
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES,
    localparam int unsigned COLUMN_WORD_W = $clog2(COLUMN_WORDS),
    localparam int unsigned COLUMN_W = $clog2(CFG.NB_MAX + 1),
    localparam int unsigned SLOTS = (CFG.ROW_WEIGHT_MAX < COLUMN_WORDS) ? CFG.ROW_WEIGHT_MAX : COLUMN_WORDS,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ENTRY_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned EDGE_W = $clog2(COLUMN_WORDS * CFG.COL_WEIGHT_MAX),
    localparam int unsigned ROTATION_W = $clog2(CFG.Z_MAX),
    localparam int unsigned Z_WIDTH = $clog2(CFG.Z_MAX + 1),
    localparam int unsigned LAYERS = CFG.MB_MAX,
    localparam int unsigned LAYER_W = $clog2(LAYERS)
) (
    input logic clk,
    input logic rst_n,

    input logic [                Z_W-1:0] hdr_z,
    input logic [               MB_W-1:0] hdr_mb,
    input logic [               NB_W-1:0] hdr_nb,
    input logic [               NB_W-1:0] hdr_kb,
    input logic [             ITER_W-1:0] hdr_iter_limit,
    input logic [CFG.MB_MAX*WEIGHT_W-1:0] hdr_weight,

    input logic             sched_valid,
    input czf_sched_entry_t sched_entry,

    input  logic             ibuf_commit,
    input  czf_cw_desc_t     ibuf_desc,
    output czf_core_status_t status,

    output logic                                   res_valid,
    output czf_cw_result_t                         res,
    input  logic                                   res_release,
    input  logic           [LANES-1:0]             obuf_enable,
    input  logic           [LANES-1:0][WORD_W-1:0] obuf_address,
    output logic           [LANES-1:0][  ROWS-1:0] obuf_data,

    output logic iteration_start,

    // Datapath side
    output logic [        LANES-1:0]                    issue_valid,
    output logic [        LANES-1:0][COLUMN_WORD_W-1:0] issue_word,
    output logic [        LANES-1:0]                    issue_from_app,
    output logic [        LANES-1:0][   ROTATION_W-1:0] issue_rotation,
    output logic [        LANES-1:0][   ROTATION_W-1:0] issue_shift,
    output logic [        LANES-1:0][       SLOT_W-1:0] issue_slot,
    output logic [        LANES-1:0][       EDGE_W-1:0] issue_edge,
    output logic                                        issue_first,
    output logic                                        issue_last,
    output logic                                        issue_message,
    output logic [      LAYER_W-1:0]                    issue_position,
    output logic                                        flush,
    input  logic                                        b2_clean,
    output logic [        LANES-1:0]                    c_pop,
    output logic [        LANES-1:0]                    c_write,
    input  logic [        LANES-1:0][COLUMN_WORD_W-1:0] c_word,
    input  logic [        LANES-1:0][   ROTATION_W-1:0] c_shift,
    input  logic [        LANES-1:0]                    changed,
    input  logic [        LANES-1:0][COLUMN_WORD_W-1:0] changed_word,
    output logic                                        unload_rd_en,
    output logic [COLUMN_WORD_W-1:0]                    unload_word,
    input  logic [        LANES-1:0][         ROWS-1:0] unload_hard,
    input  logic [        LANES-1:0][         ROWS-1:0] unload_channel
);

  typedef struct packed {
    logic [LANES-1:0] enable;
    logic [LANES-1:0][WORD_W-1:0] address;
  } obuf_rd_t;

  typedef logic [LANES-1:0][ROWS-1:0] obuf_data_t;

  obuf_rd_t obuf_rd;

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

  // Unload
  logic unload_last;
  logic [LANES-1:0][ROTATION_W-1:0] unload_rotation;
  logic [LANES-1:0] unload_written;
  logic unload_start;
  czf_cw_desc_t unload_desc;
  logic [ITER_W-1:0] unload_iterations;
  logic unload_check;
  logic unload_busy;
  logic unload_active;
  logic check_busy;

  assign obuf_rd = '{enable: obuf_enable, address: obuf_address};

  czf_core_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .row_weight       (hdr_weight),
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
      .CFG(CFG)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .z                (Z_WIDTH'(hdr_z)),
      .mb               (hdr_mb),
      .nb               (hdr_nb),
      .iter_limit       (hdr_iter_limit),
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

  czf_core_unload #(
      .CFG        (CFG),
      .obuf_rd_t  (obuf_rd_t),
      .obuf_data_t(obuf_data_t)
  ) u_unload (
      .clk              (clk),
      .rst_n            (rst_n),
      .z                (Z_WIDTH'(hdr_z)),
      .mb               (hdr_mb),
      .nb               (COLUMN_W'(hdr_nb)),
      .kb               (COLUMN_W'(hdr_kb)),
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

endmodule
