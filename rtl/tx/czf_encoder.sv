// Transmit encoder

module czf_encoder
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

    output logic [1:0]                                bank_valid,
    output logic [1:0][CFG.MB_MAX-1:0][CFG.Z_MAX-1:0] bank,
    input  logic [1:0]                                bank_release,
    output logic [1:0]                                bank_fill,

    output logic busy
);

  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned Z_MAX = CFG.Z_MAX;
  localparam int unsigned SEGS = 4;
  localparam int unsigned SEG_W = Z_MAX / SEGS;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned UNITS = SEGS * LANES;
  localparam int unsigned MB_MAX = CFG.MB_MAX;
  localparam int unsigned NB_MAX = CFG.NB_MAX;
  localparam int unsigned WEIGHT = CFG.COL_WEIGHT_MAX;
  localparam int unsigned LANE_WORDS = NB_MAX / LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned UNIT_W = $clog2(UNITS);
  localparam int unsigned LANE_WORD_W = $clog2(LANE_WORDS);
  localparam int unsigned FILL_W = $clog2(WEIGHT + 1);
  localparam int unsigned SLOT_INDEX_W = $clog2(WEIGHT);
  localparam int unsigned MULTIPLES = UNITS + 2;
  localparam int unsigned EXT_W = 2 * LINE_W + Z_MAX;
  localparam int unsigned AMT_W = $clog2(EXT_W);

  typedef logic [LINE_W-1:0] beat_t;
  typedef logic [Z_MAX-1:0] block_t;
  typedef logic [SEG_W-1:0] seg_t;
  typedef logic signed [SPAN_W-1:0] off_t;
  typedef logic [AMT_W-1:0] amt_t;

  typedef logic [SEGS-1:0][SHIFT_W-1:0] seg_shift_t;

  typedef struct packed {
    logic [ROW_W-1:0]   row;
    logic [SHIFT_W-1:0] shift;
  } entry_t;

  typedef block_t [SEGS-1:0] seg_table_t;
  typedef block_t [SHIFT_W-1:0] cross_table_t;

  // Bits of a block register that belong to each segment
  function automatic seg_table_t segment_masks();
    seg_table_t masks;
    masks = '0;
    for (int q = 0; q < int'(SEGS); q++) masks[q][q*SEG_W+:SEG_W] = '1;
    return masks;
  endfunction

  // Bits that a shift by 2^b moves across the edge of a part of the given
  // width, to the right (down) or to the left (up)
  function automatic cross_table_t cross_masks(input int width, input logic up);
    cross_table_t masks;
    for (int b = 0; b < int'(SHIFT_W); b++) begin
      for (int bit_index = 0; bit_index < int'(Z_MAX); bit_index++) begin
        if (up) masks[b][bit_index] = (bit_index % width) < (1 << b);
        else masks[b][bit_index] = (bit_index % width) >= width - (1 << b);
      end
    end
    return masks;
  endfunction

  localparam seg_table_t SEG_MASK = segment_masks();
  localparam cross_table_t DOWN_QUARTER = cross_masks(SEG_W, 1'b0);
  localparam cross_table_t UP_QUARTER = cross_masks(SEG_W, 1'b1);
  localparam cross_table_t DOWN_HALF = cross_masks(2 * SEG_W, 1'b0);
  localparam cross_table_t UP_HALF = cross_masks(2 * SEG_W, 1'b1);

  // Rotate by P^s, each part on its own when a lane holds two or four blocks.
  // Shifts and wrap amounts come per segment, equal within a part.
  function automatic block_t rotate(input block_t u, input seg_shift_t s, input seg_shift_t c,
                                    input logic split, input logic quad);
    block_t right;
    block_t left;
    block_t shifted;
    block_t select;
    block_t keep;
    right = u;
    left  = u;
    for (int b = 0; b < SHIFT_W; b++) begin
      for (int q = 0; q < int'(SEGS); q++) select[q*SEG_W+:SEG_W] = {SEG_W{s[q][b]}};
      shifted = right >> (1 << b);
      if (quad) shifted = shifted & ~DOWN_QUARTER[b];
      else if (split) shifted = shifted & ~DOWN_HALF[b];
      right = (right & ~select) | (shifted & select);

      for (int q = 0; q < int'(SEGS); q++) select[q*SEG_W+:SEG_W] = {SEG_W{c[q][b]}};
      shifted = left << (1 << b);
      if (quad) shifted = shifted & ~UP_QUARTER[b];
      else if (split) shifted = shifted & ~UP_HALF[b];
      left = (left & ~select) | (shifted & select);
    end
    // A zero shift has no wrapped part
    for (int q = 0; q < int'(SEGS); q++) keep[q*SEG_W+:SEG_W] = {SEG_W{s[q] != '0}};
    return right | (left & keep);
  endfunction

  // Block slot of a lane and bit offset within the block for segment q
  function automatic int slot_of(input int q, input logic split, input logic quad);
    return quad ? q : (split ? q / 2 : 0);
  endfunction

  function automatic int seg_offset(input int q, input logic split, input logic quad);
    return quad ? 0 : (split ? (q % 2) * SEG_W : q * SEG_W);
  endfunction

  // Profile constants. A lane register holds four blocks when Z is at most a
  // quarter of Z_MAX and two when at most half.
  logic [Z_W-1:0] z_q;
  logic [MB_W-1:0] mb_q;
  logic split_q;
  logic quad_q;
  block_t zmask_q;
  block_t smask_q;
  off_t zmul_q[MULTIPLES];
  off_t zwin_q[SEGS][MULTIPLES];
  off_t znext_q[MULTIPLES];
  logic split_d;
  logic quad_d;

  assign split_d = (32'(hdr.z) <= 2 * SEG_W);
  assign quad_d  = (32'(hdr.z) <= SEG_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_q <= '0;
      mb_q <= '0;
      split_q <= 1'b0;
      quad_q <= 1'b0;
      zmask_q <= '0;
      smask_q <= '0;
      for (int i = 0; i < MULTIPLES; i++) begin
        zmul_q[i] <= '0;
        for (int q = 0; q < int'(SEGS); q++) zwin_q[q][i] <= '0;
        znext_q[i] <= '0;
      end
    end else begin
      z_q <= hdr.z;
      mb_q <= hdr.mb;
      split_q <= split_d;
      quad_q <= quad_d;
      zmask_q <= ~({Z_MAX{1'b1}} << hdr.z);
      for (int q = 0; q < int'(SEGS); q++) begin
        if (quad_d) smask_q[q*SEG_W+:SEG_W] <= ~({SEG_W{1'b1}} << hdr.z);
        else
          smask_q[q*SEG_W+:SEG_W] <= seg_t'(block_t'(~({Z_MAX{1'b1}} << hdr.z)) >> seg_offset(
              q, split_d, quad_d
          ));
      end
      // Fold the window base and the beat step into the multiples of Z
      for (int i = 0; i < MULTIPLES; i++) begin
        zmul_q[i] <= off_t'(i) * off_t'({1'b0, hdr.z});
        for (int q = 0; q < int'(SEGS); q++) begin
          zwin_q[q][i] <= off_t'(i) * off_t'({1'b0, hdr.z}) + off_t'(LINE_W) +
              off_t'(seg_offset(q, split_d, quad_d));
        end
        znext_q[i] <= off_t'(i) * off_t'({1'b0, hdr.z}) - off_t'(LINE_W);
      end
    end
  end

  // Build the column table from the broadcast
  logic [FILL_W-1:0] count_q[NB_MAX];
  logic fresh_q;
  logic [FILL_W-1:0] sched_index;
  logic [LANE_W-1:0] sched_lane;
  logic [LANE_WORD_W-1:0] sched_word;

  assign sched_index = fresh_q ? '0 : count_q[sched_entry.column];
  assign sched_lane  = sched_entry.column[LANE_W-1:0];
  assign sched_word  = LANE_WORD_W'(sched_entry.column >> LANE_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
      for (int c = 0; c < NB_MAX; c++) count_q[c] <= '0;
    end else if (sched_valid) begin
      fresh_q <= sched_entry.last;
      for (int c = 0; c < NB_MAX; c++) begin
        if (COL_W'(c) == sched_entry.column) begin
          if (32'(sched_index) < WEIGHT) count_q[c] <= sched_index + 1'b1;
          else count_q[c] <= sched_index;
        end else if (fresh_q) begin
          count_q[c] <= '0;
        end
      end
    end
  end

  // Read the lane tables
  logic [LANE_WORD_W-1:0] read_word[LANES][SEGS];
  entry_t read_entry[LANES][SEGS][WEIGHT];
  logic read_valid[LANES][SEGS][WEIGHT];
  entry_t kb_entry[LANES][WEIGHT];
  logic [LANE_WORD_W-1:0] kb_word;

  assign kb_word = LANE_WORD_W'(hdr.kb >> LANE_W);

  for (genvar l = 0; l < LANES; l++) begin : g_table
    entry_t lane_table[LANE_WORDS][WEIGHT];

    always_ff @(posedge clk) begin
      if (sched_valid && sched_lane == LANE_W'(l) && 32'(sched_index) < WEIGHT) begin
        lane_table[sched_word][sched_index[SLOT_INDEX_W-1:0]] <= '{
            row: sched_entry.row,
            shift: sched_entry.shift
        };
      end
    end

    for (genvar g = 0; g < SEGS; g++) begin : g_slot
      logic [FILL_W-1:0] column_count;
      assign column_count = count_q[{read_word[l][g], LANE_W'(l)}];
      for (genvar e = 0; e < WEIGHT; e++) begin : g_entry
        assign read_entry[l][g][e] = lane_table[read_word[l][g]][e];
        assign read_valid[l][g][e] = (32'(column_count) > e);
      end
    end

    for (genvar e = 0; e < WEIGHT; e++) begin : g_kb
      assign kb_entry[l][e] = lane_table[kb_word][e];
    end
  end

  // Find a and x among the entries of column kb
  logic [SHIFT_W-1:0] par_a;
  logic [ROW_W-1:0] par_x;
  logic [SHIFT_W-1:0] par_a_d;
  logic [ROW_W-1:0] par_x_d;
  logic [FILL_W-1:0] kb_count;
  entry_t kb_pick;

  assign kb_count = count_q[hdr.kb[COL_W-1:0]];

  always_comb begin
    par_a_d = '0;
    par_x_d = '0;
    for (int e = 0; e < WEIGHT; e++) begin
      kb_pick = kb_entry[hdr.kb[LANE_W-1:0]][e];
      if (32'(kb_count) > e) begin
        if (kb_pick.row == '0) par_a_d = kb_pick.shift;
        else if (MB_W'(kb_pick.row) != hdr.mb - 1'b1) par_x_d = kb_pick.row;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_a <= '0;
      par_x <= '0;
    end else begin
      par_a <= par_a_d;
      par_x <= par_x_d;
    end
  end

  // Hold the pipeline while a finished codeword waits for capture
  logic adv;
  logic e0_v;
  logic e1_v;
  logic e2_v;
  logic e3_v;
  logic pend;
  logic capture;
  logic p1_v;
  logic p1_move;

  // Cut the slot into column blocks
  slot_t e0;
  logic [NB_W-1:0] cur_j;
  off_t cur_off;
  logic [NB_W-1:0] base_j;
  off_t base_off;
  off_t pos_mul[MULTIPLES];
  logic touch[UNITS+1];
  logic whole[UNITS+1];
  logic first_open[UNITS+1];
  logic [NB_W-1:0] next_j;
  off_t next_off;
  logic [UNIT_W-1:0] slot_index[LANES][SEGS];
  logic [UNIT_W-1:0] unit_index[LANES][SEGS];
  amt_t unit_amt[LANES][SEGS];
  logic unit_zero[LANES][SEGS];
  logic unit_whole[LANES][SEGS];
  logic unit_store[LANES][SEGS];
  logic [LANE_WORD_W-1:0] unit_word[LANES][SEGS];
  logic [UNIT_W:0] unit_count;
  logic [UNIT_W:0] extra_index;
  amt_t extra_amt[SEGS];
  logic extra_zero[SEGS];
  logic extra_store;
  off_t span_sys_hi;

  assign slot_ready = !e0_v || adv;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e0_v <= 1'b0;
    else if (slot_ready) e0_v <= slot_valid;
  end

  always_ff @(posedge clk) begin
    if (slot_ready && slot_valid) e0 <= slot;
  end

  function automatic void place_window(input off_t shifted, output amt_t amt, output logic zero);
    zero = (shifted < 0) || (shifted >= off_t'(2 * LINE_W));
    amt  = amt_t'(shifted);
  endfunction

  always_comb begin
    off_t pos;
    logic [NB_W-1:0] column;
    base_j = e0.sys_first ? '0 : cur_j;
    base_off = e0.sys_first ? off_t'({1'b0, e0.sys_lo}) : cur_off;
    span_sys_hi = off_t'({1'b0, e0.sys_hi});
    for (int i = 0; i < MULTIPLES; i++) pos_mul[i] = base_off + zmul_q[i];
    for (int i = 0; i <= UNITS; i++) begin
      touch[i] = e0.has_sys && (pos_mul[i] < span_sys_hi);
      whole[i] = e0.has_sys && (pos_mul[i+1] <= span_sys_hi);
    end

    // Pick the first block left open, by its one-hot edge, for the next slot
    unit_count = quad_q ? (UNIT_W + 1)'(UNITS) : (UNIT_W + 1)'((split_q ? 2 : 1) * LANES);
    next_j = '0;
    next_off = '0;
    for (int i = 0; i <= UNITS; i++) begin
      first_open[i] = (i == 0 || whole[i-1]) && !(whole[i] && (UNIT_W + 1)'(i) < unit_count);
      if ((UNIT_W + 1)'(i) > unit_count) first_open[i] = 1'b0;
      if (first_open[i]) begin
        next_j   = next_j | (base_j + NB_W'(i));
        next_off = next_off | (base_off + znext_q[i]);
      end
    end

    // Give each block slot of a lane its unit, counted from the first block
    for (int l = 0; l < LANES; l++) begin
      for (int g = 0; g < int'(SEGS); g++) begin
        logic [LANE_W+1:0] quad_index;
        logic [  LANE_W:0] half_index;
        logic [LANE_W-1:0] lane_index;
        quad_index = (LANE_W + 2)'(LANES * g + l) - base_j[LANE_W+1:0];
        half_index = (LANE_W + 1)'(LANES * (g % 2) + l) - base_j[LANE_W:0];
        lane_index = LANE_W'(l) - base_j[LANE_W-1:0];
        if (quad_q) slot_index[l][g] = UNIT_W'(quad_index);
        else if (split_q) slot_index[l][g] = UNIT_W'(half_index);
        else slot_index[l][g] = UNIT_W'(lane_index);
        column = base_j + NB_W'(slot_index[l][g]);
        unit_word[l][g] = LANE_WORD_W'(column >> LANE_W);
      end
    end

    // Give each segment of a lane its part of a block
    for (int l = 0; l < LANES; l++) begin
      for (int q = 0; q < int'(SEGS); q++) begin
        unit_index[l][q] = slot_index[l][slot_of(q, split_q, quad_q)];
        unit_whole[l][q] = whole[(UNIT_W+1)'(unit_index[l][q])];
        unit_store[l][q] = touch[(UNIT_W+1)'(unit_index[l][q])] &&
            !whole[(UNIT_W+1)'(unit_index[l][q])];
        pos = base_off + zwin_q[q][(UNIT_W+1)'(unit_index[l][q])];
        place_window(pos, unit_amt[l][q], unit_zero[l][q]);
      end
    end

    // The block after the last unit may start here and finish in the next slot
    extra_index = unit_count;
    extra_store = touch[extra_index];
    for (int q = 0; q < int'(SEGS); q++) begin
      pos = base_off + zwin_q[q][extra_index];
      place_window(pos, extra_amt[q], extra_zero[q]);
    end
  end

  // Keep the next codeword's first run for the next slot when two runs share a beat
  beat_t carry_q;
  logic  carry_v;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_j   <= '0;
      cur_off <= '0;
      carry_v <= 1'b0;
    end else if (adv && e0_v) begin
      carry_v <= e0.has_run2;
      if (e0.has_run2) begin
        cur_j   <= '0;
        cur_off <= off_t'({1'b0, e0.run2_lo}) - off_t'(LINE_W);
      end else if (e0.has_sys) begin
        cur_j   <= next_j;
        cur_off <= next_off;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv && e0_v && e0.has_run2)
      carry_q <= e0.data & ~({LINE_W{1'b1}} >> (LINE_W - 32'(e0.run2_lo)));
  end

  // Extract the blocks and join parts split over two slots
  beat_t e1_data;
  beat_t e1_carry;
  logic e1_end;
  amt_t e1_amt[LANES][SEGS];
  logic e1_zero[LANES][SEGS];
  logic e1_whole[LANES][SEGS];
  logic e1_store[LANES][SEGS];
  amt_t e1_extra_amt[SEGS];
  logic e1_extra_zero[SEGS];
  logic e1_extra_store;
  logic [UNIT_W-1:0] e1_extra_unit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e1_v <= 1'b0;
    else if (adv) e1_v <= e0_v && e0.has_sys;
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      e1_data <= e0.data;
      e1_carry <= carry_v ? carry_q : '0;
      e1_end <= e0.sys_last;
      e1_amt <= unit_amt;
      e1_zero <= unit_zero;
      e1_whole <= unit_whole;
      e1_store <= unit_store;
      read_word <= unit_word;
      e1_extra_amt <= extra_amt;
      e1_extra_zero <= extra_zero;
      e1_extra_store <= extra_store;
      e1_extra_unit <= base_j[UNIT_W-1:0];
    end
  end

  logic [EXT_W-1:0] e1_ext;
  seg_t extracted[LANES][SEGS];
  seg_t extra_part[SEGS];
  seg_t assembly[LANES][SEGS];
  block_t joined[LANES];
  int extra_slot;

  assign e1_ext = {{Z_MAX{1'b0}}, e1_data, e1_carry};

  always_comb begin
    for (int q = 0; q < int'(SEGS); q++) begin
      extra_part[q] = e1_extra_zero[q] ? '0 :
          seg_t'(e1_ext >> e1_extra_amt[q]) & smask_q[q*SEG_W+:SEG_W];
      for (int l = 0; l < LANES; l++) begin
        extracted[l][q] = e1_zero[l][q] ? '0 :
            seg_t'(e1_ext >> e1_amt[l][q]) & smask_q[q*SEG_W+:SEG_W];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      for (int q = 0; q < int'(SEGS); q++)
      joined[l][q*SEG_W+:SEG_W] = assembly[l][q] | extracted[l][q];
    end
    extra_slot = quad_q ? int'(e1_extra_unit[LANE_W+:2]) : (split_q ? int'(e1_extra_unit[LANE_W]) : 0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        for (int q = 0; q < int'(SEGS); q++) assembly[l][q] <= '0;
      end
    end else if (adv && e1_v) begin
      for (int l = 0; l < LANES; l++) begin
        for (int q = 0; q < int'(SEGS); q++) begin
          if (e1_whole[l][q]) begin
            if (e1_extra_store && LANE_W'(l) == e1_extra_unit[LANE_W-1:0] && slot_of(
                    q, split_q, quad_q
                ) == extra_slot)
              assembly[l][q] <= extra_part[q];
            else assembly[l][q] <= '0;
          end else if (e1_store[l][q]) begin
            assembly[l][q] <= assembly[l][q] | extracted[l][q];
          end
        end
      end
    end
  end

  // Rotate each block by every shift of its column
  logic e2_end;
  block_t e2_block[LANES];
  logic e2_whole[LANES][SEGS];
  entry_t e2_entry[LANES][SEGS][WEIGHT];
  logic e2_used[LANES][SEGS][WEIGHT];
  logic [SHIFT_W-1:0] e2_wrap[LANES][SEGS][WEIGHT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e2_v <= 1'b0;
    else if (adv) e2_v <= e1_v;
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      e2_end   <= e1_end;
      e2_block <= joined;
      e2_whole <= e1_whole;
      for (int l = 0; l < LANES; l++) begin
        for (int q = 0; q < int'(SEGS); q++) begin
          for (int e = 0; e < WEIGHT; e++) begin
            e2_entry[l][q][e] <= read_entry[l][slot_of(q, split_q, quad_q)][e];
            e2_used[l][q][e] <= read_valid[l][slot_of(q, split_q, quad_q)][e];
            e2_wrap[l][q][e] <= SHIFT_W'(z_q - Z_W'(read_entry[l][slot_of(
                q, split_q, quad_q
            )][e].shift));
          end
        end
      end
    end
  end

  block_t rotated[LANES][WEIGHT];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int e = 0; e < WEIGHT; e++) begin
        seg_shift_t shifts;
        seg_shift_t wraps;
        for (int q = 0; q < int'(SEGS); q++) begin
          shifts[q] = e2_entry[l][q][e].shift;
          wraps[q]  = e2_wrap[l][q][e];
        end
        rotated[l][e] = rotate(e2_block[l], shifts, wraps, split_q, quad_q) & smask_q;
      end
    end
  end

  // Add the rotated blocks into the row accumulators
  logic e3_end;
  block_t e3_rot[LANES][WEIGHT];
  logic [ROW_W-1:0] e3_row[LANES][WEIGHT][SEGS];
  logic e3_take[LANES][WEIGHT][SEGS];
  logic e3_whole[LANES][SEGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e3_v <= 1'b0;
    else if (adv) e3_v <= e2_v;
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      e3_end   <= e2_end;
      e3_rot   <= rotated;
      e3_whole <= e2_whole;
      for (int l = 0; l < LANES; l++) begin
        for (int e = 0; e < WEIGHT; e++) begin
          for (int q = 0; q < int'(SEGS); q++) begin
            e3_row[l][e][q]  <= e2_entry[l][q][e].row;
            e3_take[l][e][q] <= e2_v && e2_whole[l][q] && e2_used[l][q][e];
          end
        end
      end
    end
  end

  block_t contrib[MB_MAX];
  block_t lambda [MB_MAX];

  always_comb begin
    for (int i = 0; i < MB_MAX; i++) begin
      contrib[i] = '0;
      for (int l = 0; l < LANES; l++) begin
        for (int e = 0; e < WEIGHT; e++) begin
          for (int q = 0; q < int'(SEGS); q++) begin
            if (e3_take[l][e][q] && e3_row[l][e][q] == ROW_W'(i))
              contrib[i] = contrib[i] ^ (e3_rot[l][e] & SEG_MASK[q]);
          end
        end
      end
    end
  end

  assign capture = pend && (!p1_v || p1_move);
  assign adv = !(e3_v && pend && !capture);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend <= 1'b0;
      for (int i = 0; i < MB_MAX; i++) lambda[i] <= '0;
    end else begin
      if (adv && e3_v && e3_end) pend <= 1'b1;
      else if (capture) pend <= 1'b0;
      for (int i = 0; i < MB_MAX; i++) begin
        lambda[i] <= (capture ? '0 : lambda[i]) ^ ((adv && e3_v) ? contrib[i] : '0);
      end
    end
  end

  // Fold the parts and form p and the row prefixes
  block_t folded[MB_MAX];
  block_t prefix_d[MB_MAX];
  block_t p1_p;
  block_t p1_prefix[MB_MAX-1];
  block_t prefix_last[MB_MAX];

  always_comb begin
    for (int i = 0; i < MB_MAX; i++) begin
      folded[i] = '0;
      if (quad_q) begin
        for (int q = 0; q < int'(SEGS); q++) folded[i][SEG_W-1:0] ^= lambda[i][q*SEG_W+:SEG_W];
      end else if (split_q) begin
        folded[i][2*SEG_W-1:0] = lambda[i][2*SEG_W-1:0] ^ lambda[i][Z_MAX-1:2*SEG_W];
      end else begin
        folded[i] = lambda[i];
      end
    end
    // Prefix XOR in log depth
    prefix_d = folded;
    for (int step = 1; step < MB_MAX; step = step * 2) begin
      prefix_last = prefix_d;
      for (int i = step; i < MB_MAX; i++) prefix_d[i] = prefix_last[i] ^ prefix_last[i-step];
    end
  end

  // Fill the two banks in turn, so one is placed while the next is written
  logic bank_sel;
  logic bank_free;

  assign bank_free = !bank_valid[bank_sel] || bank_release[bank_sel];
  assign p1_move   = p1_v && bank_free;

  // Name the bank that the waiting parity goes to next
  assign bank_fill = {p1_v && bank_sel, p1_v && !bank_sel};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) p1_v <= 1'b0;
    else if (capture) p1_v <= 1'b1;
    else if (p1_move) p1_v <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      p1_p <= prefix_d[MB_MAX-1];
      for (int i = 0; i < MB_MAX - 1; i++) p1_prefix[i] <= prefix_d[i];
    end
  end

  // Form q_i from the prefix, P^a(p) and p from row x on
  block_t p_rot;

  assign p_rot = rotate(
      p1_p, {SEGS{par_a}}, {SEGS{SHIFT_W'(z_q - Z_W'(par_a))}}, 1'b0, 1'b0
  ) & zmask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid <= '0;
      bank_sel   <= 1'b0;
    end else begin
      if (bank_release[0]) bank_valid[0] <= 1'b0;
      if (bank_release[1]) bank_valid[1] <= 1'b0;
      if (p1_move) begin
        bank_valid[bank_sel] <= 1'b1;
        bank_sel <= !bank_sel;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p1_move) begin
      bank[bank_sel][0] <= p1_p;
      for (int i = 0; i < MB_MAX - 1; i++) begin
        bank[bank_sel][i+1] <= p1_prefix[i] ^ p_rot ^ ((ROW_W'(i) >= par_x) ? p1_p : '0);
      end
    end
  end

  assign busy = e0_v || e1_v || e2_v || e3_v || pend || p1_v || (bank_valid != '0);

  // Fields used by the framer and the gearbox only
  logic unused_fields;
  assign unused_fields = ^{hdr.nb, hdr.iter_limit, hdr.offset, hdr.order, hdr.weight,
                           sched_entry.position, sched_entry.index, e0.hi, e0.has_pre, e0.has_suf,
                           e0.suf_hi, e0.sf_offset,
                           e0.beat_end, e0.sf_start, e0.short_cw, e0.end_valid, e0.end_start,
                           e0.end_pos};

`ifndef SYNTHESIS
  // Input handshake
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid && !slot_ready |=> slot_valid)
  else $error("czf_encoder: slot dropped while stalled");

  // Every whole block of a slot fits in one pass
  assert property (@(posedge clk) disable iff (!rst_n) e0_v && e0.has_sys |-> !whole[extra_index])
  else $error("czf_encoder: more whole blocks in a slot than lanes");
  assert property (@(posedge clk) disable iff (!rst_n) e0_v && extra_store |-> whole[0])
  else $error("czf_encoder: extra block stored while the first block is open");

  // The run held over from a shared beat continues in the next slot
  assert property (@(posedge clk) disable iff (!rst_n)
      e0_v && carry_v |-> e0.has_sys && !e0.sys_first)
  else $error("czf_encoder: held-over run not continued by the next slot");

  // Accumulators take only whole blocks, at most one per row from each segment
  for (genvar l = 0; l < LANES; l++) begin : g_check_lane
    for (genvar h = 0; h < SEGS; h++) begin : g_check_segment
      for (genvar e = 0; e < WEIGHT; e++) begin : g_check_entry
        assert property (@(posedge clk) disable iff (!rst_n)
            e3_v && e3_take[l][e][h] |-> e3_whole[l][h])
        else $error("czf_encoder: lane %0d took a block that is not whole", l);
      end
      for (genvar i = 0; i < MB_MAX; i++) begin : g_check_row
        logic [WEIGHT-1:0] hits;
        for (genvar e = 0; e < WEIGHT; e++) begin : g_hit
          assign hits[e] = e3_take[l][e][h] && (e3_row[l][e][h] == ROW_W'(i));
        end
        assert property (@(posedge clk) disable iff (!rst_n) e3_v |-> $onehot0(hits))
        else $error("czf_encoder: lane %0d adds two blocks into row %0d", l, i);
      end
    end
  end

  // Rows past mb stay empty
  for (genvar i = 0; i < MB_MAX; i++) begin : g_check_empty
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(i) >= 32'(mb_q)) && !e3_v |-> lambda[i] == '0)
    else $error("czf_encoder: row %0d past mb accumulated data", i);
  end

  // A bank is written only when it is free or being released
  assert property (@(posedge clk) disable iff (!rst_n) p1_move |-> bank_free);
  assert property (@(posedge clk) disable iff (!rst_n) (bank_release & ~bank_valid) == '0)
  else $error("czf_encoder: release of an empty bank");
  assert property (@(posedge clk) disable iff (!rst_n) (bank_release & bank_fill) != '0 |-> p1_move)
  else $error("czf_encoder: bank named for the waiting parity released but not refilled");
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> 32'(z_q) <= Z_MAX)
  else $error("czf_encoder: Z above Z_MAX");
  assert property (@(posedge clk) disable iff (!rst_n) sched_valid |-> 32'(sched_index) < WEIGHT)
  else $error("czf_encoder: column with more than COL_WEIGHT_MAX entries");
`endif

endmodule
