// Reduced decoder core

// Layout and test top of one whole core in the reduced configuration
module czf_core_reduced
  import czf_pkg::*;
  import czf_reduced_pkg::*;
#(
    localparam czf_cfg_t CFG = CZF_CFG_REDUCED
) (
    input logic clk,
    input logic rst_n,

    input logic [                Z_W-1:0] hdr_z,
    input logic [               MB_W-1:0] hdr_mb,
    input logic [               NB_W-1:0] hdr_nb,
    input logic [               NB_W-1:0] hdr_kb,
    input logic [             ITER_W-1:0] hdr_iter_limit,
    input logic [           OFFSET_W-1:0] hdr_offset,
    input logic [   CFG.MB_MAX*ROW_W-1:0] hdr_order,
    input logic [CFG.MB_MAX*WEIGHT_W-1:0] hdr_weight,

    input logic               sched_valid,
    input logic [  ROW_W-1:0] sched_position,
    input logic [  ROW_W-1:0] sched_row,
    input logic [ENTRY_W-1:0] sched_index,
    input logic [  COL_W-1:0] sched_column,
    input logic [SHIFT_W-1:0] sched_shift,
    input logic               sched_last,

    input logic                                     ibuf_wr_valid,
    input logic [                    CFG.LANES-1:0] ibuf_enable,
    input logic [             CFG.LANES*WORD_W-1:0] ibuf_address,
    input logic [CFG.LANES*CFG.Z_MAX*CFG.LLR_W-1:0] ibuf_llr,
    input logic                                     ibuf_commit,
    input logic [                    CFG.TAG_W-1:0] desc_tag,
    input logic [                   CW_INDEX_W-1:0] desc_cw_index,
    input logic [                     AW_LEN_W-1:0] desc_align_len,
    input logic [                          Z_W-1:0] desc_z,
    input logic [                         NB_W-1:0] desc_nb,
    input logic [                         NB_W-1:0] desc_kb,

    output logic                 status_ibuf_free,
    output logic                 status_idle,
    output logic [CFG.TAG_W-1:0] status_decode_tag,

    output logic                  res_valid,
    output logic [ CFG.TAG_W-1:0] res_tag,
    output logic [CW_INDEX_W-1:0] res_cw_index,
    output logic [  AW_LEN_W-1:0] res_align_len,
    output logic [       Z_W-1:0] res_z,
    output logic [      NB_W-1:0] res_nb,
    output logic [      NB_W-1:0] res_kb,
    output logic [    ITER_W-1:0] res_iterations,
    output logic                  res_checked,
    output logic                  res_uncorrectable,
    output logic [ CW_BITS_W-1:0] res_corrected,
    input  logic                  res_release,

    input  logic [          CFG.LANES-1:0] obuf_enable,
    input  logic [   CFG.LANES*WORD_W-1:0] obuf_address,
    output logic [CFG.LANES*CFG.Z_MAX-1:0] obuf_data,

    output logic iteration_start
);

  // Interface types at the reduced size
  typedef struct packed {
    logic [Z_W-1:0] z;
    logic [MB_W-1:0] mb;
    logic [NB_W-1:0] nb;
    logic [NB_W-1:0] kb;
    logic [ITER_W-1:0] iter_limit;
    logic [OFFSET_W-1:0] offset;
    logic [CFG.MB_MAX-1:0][ROW_W-1:0] order;
    logic [CFG.MB_MAX-1:0][WEIGHT_W-1:0] weight;
  } hdr_t;

  typedef struct packed {
    logic [CFG.LANES-1:0] enable;
    logic [CFG.LANES-1:0][WORD_W-1:0] address;
    logic [CFG.LANES-1:0][CFG.Z_MAX-1:0][CFG.LLR_W-1:0] llr;
  } ibuf_wr_t;

  typedef struct packed {
    logic [CFG.LANES-1:0] enable;
    logic [CFG.LANES-1:0][WORD_W-1:0] address;
  } obuf_rd_t;

  typedef logic [CFG.LANES-1:0][CFG.Z_MAX-1:0] obuf_data_t;

  hdr_t hdr;
  czf_sched_entry_t sched_entry;
  ibuf_wr_t ibuf_wr;
  czf_cw_desc_t ibuf_desc;
  czf_core_status_t status;
  czf_cw_result_t res;
  obuf_rd_t obuf_rd;
  obuf_data_t obuf_rd_data;

  // Pack the inputs
  assign hdr = '{
          z: hdr_z,
          mb: hdr_mb,
          nb: hdr_nb,
          kb: hdr_kb,
          iter_limit: hdr_iter_limit,
          offset: hdr_offset,
          order: hdr_order,
          weight: hdr_weight
      };

  assign sched_entry = '{
          position: sched_position,
          row: sched_row,
          index: sched_index,
          column: sched_column,
          shift: sched_shift,
          last: sched_last
      };

  assign ibuf_wr = '{enable: ibuf_enable, address: ibuf_address, llr: ibuf_llr};

  assign ibuf_desc = '{
          tag: desc_tag,
          cw_index: desc_cw_index,
          align_len: desc_align_len,
          z: desc_z,
          nb: desc_nb,
          kb: desc_kb
      };

  assign obuf_rd = '{enable: obuf_enable, address: obuf_address};

  czf_core #(
      .CFG        (CFG),
      .hdr_t      (hdr_t),
      .ibuf_wr_t  (ibuf_wr_t),
      .obuf_rd_t  (obuf_rd_t),
      .obuf_data_t(obuf_data_t)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .hdr            (hdr),
      .sched_valid    (sched_valid),
      .sched_entry    (sched_entry),
      .ibuf_wr_valid  (ibuf_wr_valid),
      .ibuf_wr        (ibuf_wr),
      .ibuf_commit    (ibuf_commit),
      .ibuf_desc      (ibuf_desc),
      .status         (status),
      .res_valid      (res_valid),
      .res            (res),
      .res_release    (res_release),
      .obuf_rd        (obuf_rd),
      .obuf_data      (obuf_rd_data),
      .iteration_start(iteration_start)
  );

  // Unpack the outputs
  assign status_ibuf_free = status.ibuf_free;
  assign status_idle = status.idle;
  assign status_decode_tag = status.decode_tag;

  assign res_tag = res.desc.tag;
  assign res_cw_index = res.desc.cw_index;
  assign res_align_len = res.desc.align_len;
  assign res_z = res.desc.z;
  assign res_nb = res.desc.nb;
  assign res_kb = res.desc.kb;
  assign res_iterations = res.iterations;
  assign res_checked = res.checked;
  assign res_uncorrectable = res.uncorrectable;
  assign res_corrected = res.corrected;

  assign obuf_data = obuf_rd_data;

endmodule
