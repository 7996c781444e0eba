// Transmit unit definitions

package czf_tx_pkg;
  import czf_pkg::*;

  // Positions within a line beat, 0 to LINE_W
  localparam int unsigned POS_W = LINE_COUNT_W;

  // Signed line offsets and lengths relative to a beat start
  localparam int unsigned SPAN_W = 16;

  // A codeword of at most one beat (a short codeword) has at most 192
  // systematic bits in 12 blocks, 8 base rows and 128 parity bits
  localparam int unsigned SHORT_SYS_W = 3 * CZF_CFG.LINE_W / 4;
  localparam int unsigned SHORT_PAR_W = CZF_CFG.LINE_W / 2;
  localparam int unsigned SHORT_KB = 12;
  localparam int unsigned SHORT_MB = 8;
  localparam int unsigned SHORT_Z = 32;
  localparam int unsigned SHORT_ENDS = 2;
  localparam int unsigned SHORT_START_W = POS_W + 1;

  // Piece of a line beat. The systematic bits sit at their line positions. The
  // previous codeword's parity fills [0, sys_lo), or [0, hi) without systematic
  // bits, and this codeword's fills [sys_hi, suf_hi). A second run from run2_lo
  // to the beat end starts the next codeword. A piece of a short profile
  // covers the whole beat and lists the codewords whose systematic run ends
  // in it, each with its start (signed, from the beat start) and its end.
  typedef struct packed {
    logic [CZF_CFG.LINE_W-1:0] data;
    logic short_cw;
    logic [SHORT_ENDS-1:0] end_valid;
    logic [SHORT_ENDS-1:0][SHORT_START_W-1:0] end_start;
    logic [SHORT_ENDS-1:0][POS_W-1:0] end_pos;
    logic [POS_W-1:0] hi;
    logic [POS_W-1:0] sys_lo;
    logic [POS_W-1:0] sys_hi;
    logic [POS_W-1:0] suf_hi;
    logic [POS_W-1:0] run2_lo;
    logic [POS_W-1:0] sf_offset;
    logic has_run2;
    logic has_sys;
    logic sys_first;
    logic sys_last;
    logic has_pre;
    logic has_suf;
    logic beat_end;
    logic sf_start;
  } czf_tx_slot_t;

  // Planned piece inside the framer, with the payload runs and the cut point
  // of a superframe start
  typedef struct packed {
    logic [POS_W-1:0] hi;
    logic [POS_W-1:0] sys_lo;
    logic [POS_W-1:0] sys_hi;
    logic [POS_W-1:0] suf_hi;
    logic [POS_W-1:0] run2_lo;
    logic [POS_W-1:0] sf_offset;
    logic has_run2;
    logic has_sys;
    logic sys_first;
    logic sys_last;
    logic has_pre;
    logic has_suf;
    logic beat_end;
    logic sf_start;
    logic [POS_W-1:0] aw_lo;
    logic [AW_LEN_W-1:0] aw_cnt;
    logic [AW_LEN_W-1:0] aw_base;
    logic [POS_W-1:0] pay_lo;
    logic [POS_W-1:0] pay_first;
    logic [POS_W-1:0] run2_pay_lo;
    logic [POS_W-1:0] run2_hi;
    logic [POS_W-1:0] run2_cum;
    logic [POS_W-1:0] run3_pay_lo;
    logic [POS_W-1:0] run3_hi;
    logic [POS_W-1:0] run3_cum;
    logic [POS_W-1:0] pay_cnt;
    logic run2_sf;
    logic stop;
    logic short_cw;
    logic [SHORT_ENDS-1:0] end_valid;
    logic [SHORT_ENDS-1:0][SHORT_START_W-1:0] end_start;
    logic [SHORT_ENDS-1:0][POS_W-1:0] end_pos;
    logic [SHORT_ENDS-1:0][1:0] end_index;
    logic sf_cut;
    logic [1:0] cut_index;
    logic [POS_W-1:0] cut_lo;
  } czf_tx_plan_t;

endpackage
