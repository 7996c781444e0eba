// Transmit encoder for short codewords

module czf_tx_short_encoder
  import czf_pkg::*;
  import czf_tx_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type hdr_t = czf_code_hdr_t,
    parameter type sched_t = czf_sched_entry_t,
    parameter type slot_t = czf_tx_slot_t
) (
    input logic clk,
    input logic rst_n,

    input hdr_t   hdr,
    input logic   sched_valid,
    input sched_t sched_entry,

    input  logic  slot_valid,
    output logic  slot_ready,
    input  slot_t slot,

    output logic                                   par_valid,
    input  logic                                   par_ready,
    output logic [SHORT_ENDS-1:0][SHORT_PAR_W-1:0] par,

    output logic busy
);

  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned WIN_W = 2 * LINE_W;
  localparam int unsigned TABLE_COLS = SHORT_KB + 1;
  localparam int unsigned SHORT_SHIFT_W = $clog2(SHORT_Z);
  localparam int unsigned WRAP_W = $clog2(SHORT_Z + 1);
  localparam int unsigned SYS_AMT_W = $clog2(SHORT_SYS_W);
  localparam int unsigned PAR_AMT_W = $clog2(SHORT_PAR_W);
  localparam int unsigned WIN_AMT_W = $clog2(WIN_W);
  localparam int unsigned STAGES = 6;

  typedef logic [SHORT_Z-1:0] block_t;
  typedef logic [SHORT_SHIFT_W-1:0] shift_t;
  typedef logic [WRAP_W-1:0] wrap_t;

  // Rotate by P^s inside a block of Z bits, with w = Z - s
  function automatic block_t rotate(input block_t u, input shift_t s, input wrap_t w);
    return (u >> s) | (u << w);
  endfunction

  // Profile constants
  logic [WRAP_W-1:0] z_q;
  logic [MB_W-1:0] mb_q;
  logic [NB_W-1:0] kb_q;
  block_t zmask_q;
  logic [SYS_AMT_W-1:0] sys_mul_q[SHORT_KB];
  logic [PAR_AMT_W-1:0] par_mul_q[SHORT_MB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_q <= '0;
      mb_q <= '0;
      kb_q <= '0;
      zmask_q <= '0;
      for (int b = 0; b < SHORT_KB; b++) sys_mul_q[b] <= '0;
      for (int i = 0; i < SHORT_MB; i++) par_mul_q[i] <= '0;
    end else begin
      z_q <= WRAP_W'(hdr.z);
      mb_q <= hdr.mb;
      kb_q <= hdr.kb;
      zmask_q <= block_t'(~({SHORT_Z{1'b1}} << WRAP_W'(hdr.z)));
      for (int b = 0; b < SHORT_KB; b++) sys_mul_q[b] <= SYS_AMT_W'(b * 32'(hdr.z));
      for (int i = 0; i < SHORT_MB; i++) par_mul_q[i] <= PAR_AMT_W'(i * 32'(hdr.z));
    end
  end

  // Build the shift table from the broadcast, one entry per row and column
  logic fresh_q;
  logic [SHORT_MB-1:0][TABLE_COLS-1:0] used_q;
  shift_t shift_q[SHORT_MB][TABLE_COLS];
  logic sched_hit;

  assign sched_hit = (32'(sched_entry.row) < SHORT_MB) && (32'(sched_entry.column) < TABLE_COLS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
      used_q  <= '0;
    end else if (sched_valid) begin
      fresh_q <= sched_entry.last;
      for (int r = 0; r < SHORT_MB; r++) begin
        for (int c = 0; c < TABLE_COLS; c++) begin
          if (sched_hit && ROW_W'(r) == sched_entry.row && COL_W'(c) == sched_entry.column)
            used_q[r][c] <= 1'b1;
          else if (fresh_q) used_q[r][c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_valid && sched_hit)
      shift_q[sched_entry.row[$clog2(
          SHORT_MB
      )-1:0]][sched_entry.column[$clog2(
          TABLE_COLS
      )-1:0]] <= shift_t'(sched_entry.shift);
  end

  // Keep the systematic entries with their wrap amounts, and a and x
  logic sys_used_q[SHORT_MB][SHORT_KB];
  wrap_t wrap_q[SHORT_MB][SHORT_KB];
  shift_t par_a;
  wrap_t par_a_wrap;
  logic [ROW_W-1:0] par_x;
  logic [$clog2(TABLE_COLS)-1:0] kb_col;
  logic [ROW_W-1:0] par_x_d;

  assign kb_col = (32'(kb_q) < TABLE_COLS) ? kb_q[$clog2(TABLE_COLS)-1:0] : '0;

  always_comb begin
    par_x_d = '0;
    for (int r = 1; r < SHORT_MB - 1; r++) begin
      if (used_q[r][kb_col] && MB_W'(r) != mb_q - 1'b1) par_x_d = ROW_W'(r);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_a <= '0;
      par_a_wrap <= '0;
      par_x <= '0;
      for (int r = 0; r < SHORT_MB; r++) begin
        for (int b = 0; b < SHORT_KB; b++) begin
          sys_used_q[r][b] <= 1'b0;
          wrap_q[r][b] <= '0;
        end
      end
    end else begin
      par_a <= shift_q[0][kb_col];
      par_a_wrap <= z_q - wrap_t'(shift_q[0][kb_col]);
      par_x <= par_x_d;
      for (int r = 0; r < SHORT_MB; r++) begin
        for (int b = 0; b < SHORT_KB; b++) begin
          sys_used_q[r][b] <= used_q[r][b] && (32'(b) < 32'(kb_q));
          wrap_q[r][b] <= z_q - wrap_t'(shift_q[r][b]);
        end
      end
    end
  end

  // Move every stage together, held only by an unread result
  logic adv;
  logic [STAGES-1:0] stage_v;

  assign adv = !stage_v[STAGES-1] || par_ready;
  assign slot_ready = adv;
  assign par_valid = stage_v[STAGES-1];
  assign busy = (stage_v != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_v <= '0;
    else if (adv) stage_v <= {stage_v[STAGES-2:0], slot_valid};
  end

  // Capture the beat beside the one before it
  logic [LINE_W-1:0] prev_q;
  logic [WIN_W-1:0] s0_win;
  logic [WIN_AMT_W-1:0] s0_amt[SHORT_ENDS];

  always_ff @(posedge clk) begin
    if (adv && slot_valid) begin
      prev_q <= slot.data;
      s0_win <= {slot.data, prev_q};
      for (int u = 0; u < SHORT_ENDS; u++)
      s0_amt[u] <= WIN_AMT_W'(slot.end_start[u] + SHORT_START_W'(LINE_W));
    end
  end

  // Extract each codeword's systematic bits
  logic [SHORT_SYS_W-1:0] s1_sys[SHORT_ENDS];

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int u = 0; u < SHORT_ENDS; u++) s1_sys[u] <= SHORT_SYS_W'(s0_win >> s0_amt[u]);
    end
  end

  // Cut the blocks
  block_t s2_block[SHORT_ENDS][SHORT_KB];

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int u = 0; u < SHORT_ENDS; u++) begin
        for (int b = 0; b < SHORT_KB; b++)
        s2_block[u][b] <= block_t'(s1_sys[u] >> sys_mul_q[b]) & zmask_q;
      end
    end
  end

  // Rotate every block by its shift in each row and add into the rows
  block_t s3_lambda[SHORT_ENDS][SHORT_MB];
  block_t lambda_d [SHORT_ENDS][SHORT_MB];

  always_comb begin
    for (int u = 0; u < SHORT_ENDS; u++) begin
      for (int r = 0; r < SHORT_MB; r++) begin
        lambda_d[u][r] = '0;
        for (int b = 0; b < SHORT_KB; b++) begin
          if (sys_used_q[r][b])
            lambda_d[u][r] ^= rotate(s2_block[u][b], shift_q[r][b], wrap_q[r][b]);
        end
        lambda_d[u][r] &= zmask_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv) s3_lambda <= lambda_d;
  end

  // Form p and q_i
  block_t s4_block[SHORT_ENDS][SHORT_MB];
  block_t parity_d[SHORT_ENDS][SHORT_MB];

  always_comb begin
    for (int u = 0; u < SHORT_ENDS; u++) begin
      block_t p;
      block_t p_rot;
      block_t prefix;
      p = '0;
      for (int r = 0; r < SHORT_MB; r++) p ^= s3_lambda[u][r];
      p_rot = rotate(p, par_a, par_a_wrap) & zmask_q;
      prefix = '0;
      parity_d[u][0] = p;
      for (int i = 0; i < SHORT_MB - 1; i++) begin
        prefix ^= s3_lambda[u][i];
        parity_d[u][i+1] = prefix ^ p_rot ^ ((ROW_W'(i) >= par_x) ? p : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv) s4_block <= parity_d;
  end

  // Pack the parity blocks in line order
  always_ff @(posedge clk) begin
    if (adv) begin
      for (int u = 0; u < SHORT_ENDS; u++) begin
        logic [SHORT_PAR_W-1:0] packed_bits;
        packed_bits = '0;
        for (int i = 0; i < SHORT_MB; i++) begin
          if (MB_W'(i) < mb_q) packed_bits |= SHORT_PAR_W'(s4_block[u][i]) << par_mul_q[i];
        end
        par[u] <= packed_bits;
      end
    end
  end

  // Fields used by the framer, the gearbox and the full encoder only
  logic unused_fields;
  assign unused_fields = ^{hdr.nb, hdr.iter_limit, hdr.offset, hdr.order, hdr.weight,
                           sched_entry.position, sched_entry.index, slot.end_pos, slot.hi,
                           slot.sys_lo, slot.sys_hi, slot.suf_hi, slot.run2_lo, slot.sf_offset,
                           slot.has_run2, slot.has_sys, slot.sys_first, slot.sys_last, slot.has_pre,
                           slot.has_suf, slot.beat_end, slot.sf_start, slot.short_cw};

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) par_valid && !par_ready |=> par_valid)
  else $error("czf_tx_short_encoder: parity dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) par_ready |-> par_valid)
  else $error("czf_tx_short_encoder: parity read while none is ready");

  // Only profiles of at most one beat use this path
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && slot.end_valid != '0 |-> 32'(z_q) <= SHORT_Z && 32'(kb_q) <= SHORT_KB &&
      32'(mb_q) <= SHORT_MB)
  else $error("czf_tx_short_encoder: profile too large for a short codeword");
`endif

endmodule
