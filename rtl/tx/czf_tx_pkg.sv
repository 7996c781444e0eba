// Transmit unit definitions

package czf_tx_pkg;
  import czf_pkg::*;

  // Positions within a line beat, 0 to LINE_W
  localparam int unsigned POS_W = LINE_COUNT_W;

  // Signed line offsets and lengths relative to a beat start
  localparam int unsigned SPAN_W = 16;

  // Piece of a line beat. The systematic bits sit at their line positions. The
  // previous codeword's parity fills [0, sys_lo), or [0, hi) without systematic
  // bits, and this codeword's fills [sys_hi, suf_hi). A second run from run2_lo
  // to the beat end starts the next codeword.
  typedef struct packed {
    logic [CZF_CFG.LINE_W-1:0] data;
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

endpackage
