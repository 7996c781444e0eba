// Reduced core configuration

// Two lanes of 16 rows, up to 8 block columns and 4 layers, which is the smallest code
// the profile rules allow (Z 16, mb 4, nb 8). The scalar fields of the interfaces keep the
// widths of czf_pkg, so every user must be built with CZF_LAYOUT defined, as the flow does.
package czf_reduced_pkg;

  import czf_pkg::*;

  localparam czf_cfg_t CZF_CFG_REDUCED = '{
      NUM_CORES: 1,
      Z_MAX: 16,
      LANES: 2,
      NB_MAX: 8,
      MB_MAX: 4,
      ROW_WEIGHT_MAX: 8,
      COL_WEIGHT_MAX: 4,
      NUM_PROFILES: CZF_CFG.NUM_PROFILES,
      LLR_W: CZF_CFG.LLR_W,
      MSG_W: CZF_CFG.MSG_W,
      APP_W: CZF_CFG.APP_W,
      LINE_W: CZF_CFG.LINE_W,
      TAG_W: CZF_CFG.TAG_W
  };

endpackage
