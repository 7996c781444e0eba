// Transmit units at a reduced configuration

// Synthesis counts only. This configuration keeps the eight lanes and Z_MAX 64 that a
// 256-bit beat needs, and cuts the row count, the column count and the column weight to
// a quarter of the layout configuration. No testbench runs it, so it is not laid out.
package czf_tx_small_pkg;
  import czf_pkg::*;

  localparam czf_cfg_t CZF_CFG_TX_SMALL = '{
      NUM_CORES: CZF_CFG_LAYOUT.NUM_CORES,
      Z_MAX: CZF_CFG_LAYOUT.Z_MAX,
      LANES: CZF_CFG_LAYOUT.LANES,
      NB_MAX: 16,
      MB_MAX: 4,
      ROW_WEIGHT_MAX: CZF_CFG_LAYOUT.ROW_WEIGHT_MAX,
      COL_WEIGHT_MAX: 2,
      NUM_PROFILES: CZF_CFG_LAYOUT.NUM_PROFILES,
      LLR_W: CZF_CFG_LAYOUT.LLR_W,
      MSG_W: CZF_CFG_LAYOUT.MSG_W,
      APP_W: CZF_CFG_LAYOUT.APP_W,
      LINE_W: CZF_CFG_LAYOUT.LINE_W,
      TAG_W: CZF_CFG_LAYOUT.TAG_W
  };
endpackage

module czf_encoder_small
  import czf_pkg::*;
  import czf_tx_pkg::*;
  import czf_tx_small_pkg::*;
#(
    localparam czf_cfg_t CFG = CZF_CFG_TX_SMALL
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  czf_code_hdr_t                             hdr,
    input  logic                                      sched_valid,
    input  czf_sched_entry_t                          sched_entry,
    input  logic                                      slot_valid,
    output logic                                      slot_ready,
    input  czf_tx_slot_t                              slot,
    output logic          [1:0]                       bank_valid,
    output logic          [1:0][CFG.MB_MAX-1:0][CFG.Z_MAX-1:0] bank,
    input  logic          [1:0]                       bank_release,
    output logic          [1:0]                       bank_fill,
    output logic                                      busy
);

  czf_encoder #(
      .CFG(CFG)
  ) u_encoder (
      .*
  );

endmodule

module czf_tx_gearbox_small
  import czf_pkg::*;
  import czf_tx_pkg::*;
  import czf_tx_small_pkg::*;
#(
    localparam czf_cfg_t CFG = CZF_CFG_TX_SMALL
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  czf_code_hdr_t                                      hdr,
    input  logic                                               slot_valid,
    output logic                                               slot_ready,
    input  czf_tx_slot_t                                       slot,
    input  logic          [1:0]                                bank_valid,
    input  logic          [1:0][CFG.MB_MAX-1:0][CFG.Z_MAX-1:0] bank,
    output logic          [1:0]                                bank_release,
    input  logic          [1:0]                                bank_fill,
    input  logic                                               short_valid,
    output logic                                               short_ready,
    input  logic          [SHORT_ENDS-1:0][SHORT_PAR_W-1:0]    short_par,
    input  logic                                               flush,
    output logic                                               busy,
    output logic                                               m_axis_txc_tvalid,
    input  logic                                               m_axis_txc_tready,
    output logic          [CFG.LINE_W-1:0]                     m_axis_txc_tdata,
    output czf_txc_user_t                                      m_axis_txc_tuser
);

  czf_tx_gearbox #(
      .CFG(CFG)
  ) u_gearbox (
      .*
  );

endmodule
