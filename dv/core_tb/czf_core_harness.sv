// Decoder core test harness

module czf_core_harness
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = czf_pkg::CZF_CFG
) (
    input logic clk,
    input logic rst_n,

    input logic [Z_W-1:0] hdr_z,
    input logic [MB_W-1:0] hdr_mb,
    input logic [NB_W-1:0] hdr_nb,
    input logic [NB_W-1:0] hdr_kb,
    input logic [ITER_W-1:0] hdr_iter_limit,
    input logic [OFFSET_W-1:0] hdr_offset,
    input logic [CFG.MB_MAX*ROW_W-1:0] hdr_order,
    input logic [CFG.MB_MAX*WEIGHT_W-1:0] hdr_weight,

    input logic sched_valid,
    input logic [ROW_W-1:0] sched_position,
    input logic [ROW_W-1:0] sched_row,
    input logic [ENTRY_W-1:0] sched_index,
    input logic [COL_W-1:0] sched_column,
    input logic [SHIFT_W-1:0] sched_shift,
    input logic sched_last,

    input logic ibuf_wr_valid,
    input logic [CFG.LANES-1:0] ibuf_enable,
    input logic [CFG.LANES*WORD_W-1:0] ibuf_address,
    input logic [CFG.LANES*CFG.Z_MAX*CFG.LLR_W-1:0] ibuf_llr,
    input logic ibuf_commit,
    input logic [CFG.TAG_W-1:0] desc_tag,
    input logic [CW_INDEX_W-1:0] desc_cw_index,
    input logic [AW_LEN_W-1:0] desc_align_len,
    input logic [Z_W-1:0] desc_z,
    input logic [NB_W-1:0] desc_nb,
    input logic [NB_W-1:0] desc_kb,

    output logic status_ibuf_free,
    output logic status_idle,
    output logic [CFG.TAG_W-1:0] status_decode_tag,

    output logic res_valid,
    output logic [CFG.TAG_W-1:0] res_tag,
    output logic [CW_INDEX_W-1:0] res_cw_index,
    output logic [AW_LEN_W-1:0] res_align_len,
    output logic [Z_W-1:0] res_z,
    output logic [NB_W-1:0] res_nb,
    output logic [NB_W-1:0] res_kb,
    output logic [ITER_W-1:0] res_iterations,
    output logic res_checked,
    output logic res_uncorrectable,
    output logic [CW_BITS_W-1:0] res_corrected,
    input logic res_release,

    input logic [CFG.LANES-1:0] obuf_enable,
    input logic [CFG.LANES*WORD_W-1:0] obuf_address,
    output logic [CFG.LANES*CFG.Z_MAX-1:0] obuf_data,

    output logic iteration_start,
    output logic [7:0] code_cycles_per_iter
);

  czf_code_hdr_t hdr;
  czf_sched_entry_t sched_entry;
  czf_ibuf_wr_t ibuf_wr;
  czf_cw_desc_t ibuf_desc;
  czf_core_status_t status;
  czf_cw_result_t res;
  czf_obuf_rd_t obuf_rd;
  czf_obuf_data_t obuf_rd_data;

  // Pack header and schedule
  always_comb begin
    hdr.z = hdr_z;
    hdr.mb = hdr_mb;
    hdr.nb = hdr_nb;
    hdr.kb = hdr_kb;
    hdr.iter_limit = hdr_iter_limit;
    hdr.offset = hdr_offset;
    hdr.order = hdr_order;
    hdr.weight = hdr_weight;
  end

  always_comb begin
    sched_entry.position = sched_position;
    sched_entry.row = sched_row;
    sched_entry.index = sched_index;
    sched_entry.column = sched_column;
    sched_entry.shift = sched_shift;
    sched_entry.last = sched_last;
  end

  // Pack input buffer write and descriptor
  always_comb begin
    ibuf_wr.enable = ibuf_enable;
    ibuf_wr.address = ibuf_address;
    ibuf_wr.llr = ibuf_llr;
  end

  always_comb begin
    ibuf_desc.tag = desc_tag;
    ibuf_desc.cw_index = desc_cw_index;
    ibuf_desc.align_len = desc_align_len;
    ibuf_desc.z = desc_z;
    ibuf_desc.nb = desc_nb;
    ibuf_desc.kb = desc_kb;
  end

  always_comb begin
    obuf_rd.enable  = obuf_enable;
    obuf_rd.address = obuf_address;
  end

  // Core under test
  czf_core #(
      .CFG(CFG)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .hdr(hdr),
      .sched_valid(sched_valid),
      .sched_entry(sched_entry),
      .ibuf_wr_valid(ibuf_wr_valid),
      .ibuf_wr(ibuf_wr),
      .ibuf_commit(ibuf_commit),
      .ibuf_desc(ibuf_desc),
      .status(status),
      .res_valid(res_valid),
      .res(res),
      .res_release(res_release),
      .obuf_rd(obuf_rd),
      .obuf_data(obuf_rd_data),
      .iteration_start(iteration_start)
  );

  // Unpack status and result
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

  // Modelled iteration time of the default code, for the cycle count check
  assign code_cycles_per_iter = 8'(czf_default_code_pkg::DEFAULT_CYCLES_PER_ITER);

endmodule
