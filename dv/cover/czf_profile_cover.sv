// Profile status cover points

module czf_profile_cover
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic window_write,
    input logic commit_write,
    input logic validator_done,
    input czf_pstat_e validator_result
);

  czf_pstat_e write_code;

  assign write_code = commit_write ? PSTAT_BUSY : PSTAT_UNCOMMITTED;

  status_valid :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_VALID)) || (validator_done && (validator_result == PSTAT_VALID)));

  status_uncommitted :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_UNCOMMITTED)) || (validator_done && (validator_result == PSTAT_UNCOMMITTED)));

  status_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BUSY)) || (validator_done && (validator_result == PSTAT_BUSY)));

  status_bad_z :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BAD_Z)) || (validator_done && (validator_result == PSTAT_BAD_Z)));

  status_bad_mb :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BAD_MB)) || (validator_done && (validator_result == PSTAT_BAD_MB)));

  status_bad_nb :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BAD_NB)) || (validator_done && (validator_result == PSTAT_BAD_NB)));

  status_bad_iter :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BAD_ITER)) || (validator_done && (validator_result == PSTAT_BAD_ITER)));

  status_bad_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BAD_ORDER)) || (validator_done && (validator_result == PSTAT_BAD_ORDER)));

  status_bad_row_weight :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BAD_ROW_WEIGHT)) || (validator_done && (validator_result == PSTAT_BAD_ROW_WEIGHT)));

  status_bad_shift :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BAD_SHIFT)) || (validator_done && (validator_result == PSTAT_BAD_SHIFT)));

  status_bad_column :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BAD_COLUMN)) || (validator_done && (validator_result == PSTAT_BAD_COLUMN)));

  status_dup_column :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_DUP_COLUMN)) || (validator_done && (validator_result == PSTAT_DUP_COLUMN)));

  status_bad_col_weight :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BAD_COL_WEIGHT)) || (validator_done && (validator_result == PSTAT_BAD_COL_WEIGHT)));

  status_bad_parity :
  cover property (@(posedge clk) disable iff (!rst_n)
      (window_write && (write_code == PSTAT_BAD_PARITY)) || (validator_done && (validator_result == PSTAT_BAD_PARITY)));

endmodule

bind czf_profile czf_profile_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .window_write(window_write),
    .commit_write(hit_commit),
    .validator_done(validator_done),
    .validator_result(validator_result)
);
