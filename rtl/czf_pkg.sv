// Chuzhou-FEC shared definitions

package czf_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned NUM_CORES;
    int unsigned Z_MAX;
    int unsigned LANES;
    int unsigned NB_MAX;
    int unsigned MB_MAX;
    int unsigned ROW_WEIGHT_MAX;
    int unsigned COL_WEIGHT_MAX;
    int unsigned NUM_PROFILES;
    int unsigned LLR_W;
    int unsigned MSG_W;
    int unsigned APP_W;
    int unsigned LINE_W;
    int unsigned TAG_W;
  } czf_cfg_t;

  localparam czf_cfg_t CZF_CFG_FULL = '{
      NUM_CORES: 6,
      Z_MAX: 256,
      LANES: 8,
      NB_MAX: 64,
      MB_MAX: 16,
      ROW_WEIGHT_MAX: 32,
      COL_WEIGHT_MAX: 8,
      NUM_PROFILES: 4,
      LLR_W: 5,
      MSG_W: 6,
      APP_W: 8,
      LINE_W: 256,
      TAG_W: 5
  };

  localparam czf_cfg_t CZF_CFG_LAYOUT = '{
      NUM_CORES: 2,
      Z_MAX: 64,
      LANES: 8,
      NB_MAX: 64,
      MB_MAX: 16,
      ROW_WEIGHT_MAX: 32,
      COL_WEIGHT_MAX: 8,
      NUM_PROFILES: 4,
      LLR_W: 5,
      MSG_W: 6,
      APP_W: 8,
      LINE_W: 256,
      TAG_W: 5
  };

`ifdef CZF_LAYOUT
  localparam czf_cfg_t CZF_CFG = CZF_CFG_LAYOUT;
`else
  localparam czf_cfg_t CZF_CFG = CZF_CFG_FULL;
`endif

  // Field widths
  localparam int unsigned Z_W = $clog2(CZF_CFG.Z_MAX + 1);
  localparam int unsigned SHIFT_W = $clog2(CZF_CFG.Z_MAX);
  localparam int unsigned MB_W = $clog2(CZF_CFG.MB_MAX + 1);
  localparam int unsigned NB_W = $clog2(CZF_CFG.NB_MAX + 1);
  localparam int unsigned ROW_W = $clog2(CZF_CFG.MB_MAX);
  localparam int unsigned COL_W = $clog2(CZF_CFG.NB_MAX);
  localparam int unsigned ENTRY_W = $clog2(CZF_CFG.ROW_WEIGHT_MAX);
  localparam int unsigned WEIGHT_W = $clog2(CZF_CFG.ROW_WEIGHT_MAX + 1);
  localparam int unsigned WORDS = CZF_CFG.NB_MAX / CZF_CFG.LANES;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned ITER_W = 5;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned CW_INDEX_W = 3;
  localparam int unsigned CW_PER_SF = 8;
  localparam int unsigned AW_MAX = 128;
  localparam int unsigned AW_MIN = 32;
  localparam int unsigned AW_LEN_W = 8;
  localparam int unsigned TOL_W = 5;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned CW_BITS_W = $clog2(CZF_CFG.NB_MAX * CZF_CFG.Z_MAX + 1);
  localparam int unsigned LINE_COUNT_W = $clog2(CZF_CFG.LINE_W + 1);
  localparam int unsigned LINE_OFFSET_W = $clog2(CZF_CFG.LINE_W);
  localparam int unsigned PROFILE_W = $clog2(CZF_CFG.NUM_PROFILES);

  // Top-level port widths
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned LLR_TDATA_W = CZF_CFG.LINE_W * CZF_CFG.LLR_W;

  // Code profile header, as used by the datapaths
  typedef struct packed {
    logic [Z_W-1:0] z;
    logic [MB_W-1:0] mb;
    logic [NB_W-1:0] nb;
    logic [NB_W-1:0] kb;
    logic [ITER_W-1:0] iter_limit;
    logic [OFFSET_W-1:0] offset;
    logic [CZF_CFG.MB_MAX-1:0][ROW_W-1:0] order;
    logic [CZF_CFG.MB_MAX-1:0][WEIGHT_W-1:0] weight;
  } czf_code_hdr_t;

  // Schedule broadcast entry, sent in processing order
  typedef struct packed {
    logic [ROW_W-1:0] position;
    logic [ROW_W-1:0] row;
    logic [ENTRY_W-1:0] index;
    logic [COL_W-1:0] column;
    logic [SHIFT_W-1:0] shift;
    logic last;
  } czf_sched_entry_t;

  // Control and framer settings from the registers
  typedef struct packed {
    logic tx_enable;
    logic rx_enable;
    logic [AW_MAX-1:0] aw_word;
    logic [AW_LEN_W-1:0] aw_len;
    logic [TOL_W-1:0] tolerance;
    logic [COUNT_W-1:0] presync;
    logic [COUNT_W-1:0] loss;
  } czf_ctrl_t;

  // Receive framer to dispatcher, one codeword per run of beats
  typedef struct packed {
    logic [CZF_CFG.LINE_W-1:0][CZF_CFG.LLR_W-1:0] llr;
    logic [LINE_COUNT_W-1:0] count;
    logic cw_start;
    logic cw_last;
    logic [CW_INDEX_W-1:0] cw_index;
    logic [AW_LEN_W-1:0] align_len;
  } czf_rx_beat_t;

  // Receive framer events for statistics and interrupts
  typedef struct packed {
    logic lock_gained;
    logic lock_lost;
    logic superframe;
    logic [AW_LEN_W-1:0] aw_errors;
  } czf_rx_event_t;

  // Codeword descriptor, carried from dispatch to output
  typedef struct packed {
    logic [CZF_CFG.TAG_W-1:0] tag;
    logic [CW_INDEX_W-1:0] cw_index;
    logic [AW_LEN_W-1:0] align_len;
    logic [Z_W-1:0] z;
    logic [NB_W-1:0] nb;
    logic [NB_W-1:0] kb;
  } czf_cw_desc_t;

  // Dispatcher write into one core's input buffer
  typedef struct packed {
    logic [CZF_CFG.LANES-1:0] enable;
    logic [CZF_CFG.LANES-1:0][WORD_W-1:0] address;
    logic [CZF_CFG.LANES-1:0][CZF_CFG.Z_MAX-1:0][CZF_CFG.LLR_W-1:0] llr;
  } czf_ibuf_wr_t;

  // Core state seen by the dispatcher and the profile switch
  typedef struct packed {
    logic ibuf_free;
    logic idle;
    logic [CZF_CFG.TAG_W-1:0] decode_tag;
  } czf_core_status_t;

  // Decoded codeword, held until released. The uncorrectable flag is known once checked is set.
  typedef struct packed {
    czf_cw_desc_t desc;
    logic [ITER_W-1:0] iterations;
    logic checked;
    logic uncorrectable;
    logic [CW_BITS_W-1:0] corrected;
  } czf_cw_result_t;

  // Output buffer read request and data (data one cycle later)
  typedef struct packed {
    logic [CZF_CFG.LANES-1:0] enable;
    logic [CZF_CFG.LANES-1:0][WORD_W-1:0] address;
  } czf_obuf_rd_t;

  typedef logic [CZF_CFG.LANES-1:0][CZF_CFG.Z_MAX-1:0] czf_obuf_data_t;

  // Released codeword, for statistics
  typedef struct packed {
    logic uncorrectable;
    logic [ITER_W-1:0] iterations;
    logic [CW_BITS_W-1:0] corrected;
    logic [CW_BITS_W-1:0] code_bits;
  } czf_cw_event_t;

  // Stream sideband
  typedef struct packed {
    logic [LINE_COUNT_W-1:0] last_bits;
    logic [15:0] corrected;
    logic [ITER_W-1:0] iterations;
    logic uncorrectable;
    logic [CW_INDEX_W-1:0] cw_index;
  } czf_pay_user_t;

  typedef struct packed {
    logic [LINE_OFFSET_W-1:0] sf_offset;
    logic sf_start;
  } czf_txc_user_t;

  localparam int unsigned PAY_USER_W = $bits(czf_pay_user_t);
  localparam int unsigned TXC_USER_W = $bits(czf_txc_user_t);

  // Validation status codes
  typedef enum logic [3:0] {
    PSTAT_VALID          = 4'd0,
    PSTAT_UNCOMMITTED    = 4'd1,
    PSTAT_BUSY           = 4'd2,
    PSTAT_BAD_Z          = 4'd3,
    PSTAT_BAD_MB         = 4'd4,
    PSTAT_BAD_NB         = 4'd5,
    PSTAT_BAD_ITER       = 4'd6,
    PSTAT_BAD_ORDER      = 4'd7,
    PSTAT_BAD_ROW_WEIGHT = 4'd8,
    PSTAT_BAD_SHIFT      = 4'd9,
    PSTAT_BAD_COLUMN     = 4'd10,
    PSTAT_DUP_COLUMN     = 4'd11,
    PSTAT_BAD_COL_WEIGHT = 4'd12,
    PSTAT_BAD_PARITY     = 4'd13
  } czf_pstat_e;

  // Profile select result codes
  typedef enum logic [1:0] {
    SEL_ACCEPTED       = 2'd0,
    SEL_NOT_VALID      = 2'd1,
    SEL_ALIGN_TOO_LONG = 2'd2,
    SEL_PENDING        = 2'd3
  } czf_sel_e;

  // Receive framer states as reported in STATUS
  typedef enum logic [1:0] {
    RX_OFF     = 2'd0,
    RX_HUNT    = 2'd1,
    RX_PRESYNC = 2'd2,
    RX_LOCK    = 2'd3
  } czf_rx_state_e;

  // Interrupt cause bits
  localparam int unsigned IRQ_LOCK_GAINED = 0;
  localparam int unsigned IRQ_LOCK_LOST = 1;
  localparam int unsigned IRQ_UNCORRECTABLE = 2;
  localparam int unsigned IRQ_VALIDATION_DONE = 3;
  localparam int unsigned IRQ_RX_SWITCH_DONE = 4;
  localparam int unsigned IRQ_TX_SWITCH_DONE = 5;
  localparam int unsigned IRQ_W = 6;

  // Register map
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_CMD = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_TX_SELECT = 16'h0018;
  localparam logic [15:0] REG_RX_SELECT = 16'h001C;
  localparam logic [15:0] REG_SELECT_STATUS = 16'h0020;
  localparam logic [15:0] REG_FRAMER_CFG = 16'h0030;
  localparam logic [15:0] REG_AW_WORD0 = 16'h0040;
  localparam logic [15:0] REG_STAT_DECODED = 16'h0100;
  localparam logic [15:0] REG_STAT_UNCORRECTABLE = 16'h0104;
  localparam logic [15:0] REG_STAT_CORRECTED_LO = 16'h0108;
  localparam logic [15:0] REG_STAT_CORRECTED_HI = 16'h010C;
  localparam logic [15:0] REG_STAT_CODE_BITS_LO = 16'h0110;
  localparam logic [15:0] REG_STAT_CODE_BITS_HI = 16'h0114;
  localparam logic [15:0] REG_STAT_SUPERFRAMES = 16'h0118;
  localparam logic [15:0] REG_STAT_AW_ERRORS = 16'h011C;
  localparam logic [15:0] REG_STAT_LOCK_LOSSES = 16'h0120;
  localparam logic [15:0] REG_STAT_ITER_HIST0 = 16'h0140;
  localparam logic [15:0] REG_PROFILE_BASE = 16'h1000;
  localparam logic [15:0] REG_PROFILE_STRIDE = 16'h1000;
  localparam logic [11:0] PREG_Z = 12'h000;
  localparam logic [11:0] PREG_DIM = 12'h004;
  localparam logic [11:0] PREG_DECODE = 12'h008;
  localparam logic [11:0] PREG_ORDER_LO = 12'h010;
  localparam logic [11:0] PREG_ORDER_HI = 12'h014;
  localparam logic [11:0] PREG_COMMIT = 12'h018;
  localparam logic [11:0] PREG_STATUS = 12'h01C;
  localparam logic [11:0] PREG_WEIGHT0 = 12'h040;
  localparam logic [11:0] PREG_ENTRY0 = 12'h800;

  localparam logic [31:0] CZF_ID = 32'h435A_4601;

  // Framer settings after reset
  localparam logic [AW_MAX-1:0] AW_WORD_RESET = 128'h5A0F_3C96_E1D2_4B87_C3A5_69F0_1E2D_B478;
  localparam logic [AW_LEN_W-1:0] AW_LEN_RESET = 8'd64;
  localparam logic [TOL_W-1:0] TOLERANCE_RESET = 5'd8;
  localparam logic [COUNT_W-1:0] PRESYNC_RESET = 4'd2;
  localparam logic [COUNT_W-1:0] LOSS_RESET = 4'd4;

  // LLR limits
  localparam int LLR_PIN = 15;
  localparam int MSG_MAG_MAX = 31;
  localparam int APP_MAX = 127;

  // Alignment word mismatches, counted in 32-bit chunks
  localparam int unsigned AW_CHUNK_W = 32;
  localparam int unsigned AW_CHUNKS = AW_MAX / AW_CHUNK_W;
  localparam int unsigned AW_CHUNK_COUNT_W = $clog2(AW_CHUNK_W + 1);

  // Count the ones of one chunk as an adder tree
  function automatic logic [AW_CHUNK_COUNT_W-1:0] aw_chunk_ones(input logic [AW_CHUNK_W-1:0] bits);
    logic [15:0][1:0] pairs;
    logic [ 7:0][2:0] quads;
    logic [ 3:0][3:0] octets;
    logic [ 1:0][4:0] halves;
    for (int i = 0; i < 16; i++) pairs[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    for (int i = 0; i < 8; i++) quads[i] = {1'b0, pairs[2*i]} + {1'b0, pairs[2*i+1]};
    for (int i = 0; i < 4; i++) octets[i] = {1'b0, quads[2*i]} + {1'b0, quads[2*i+1]};
    for (int i = 0; i < 2; i++) halves[i] = {1'b0, octets[2*i]} + {1'b0, octets[2*i+1]};
    return {1'b0, halves[0]} + {1'b0, halves[1]};
  endfunction

endpackage
