// Transmit line gearbox

module czf_tx_gearbox
  import czf_pkg::*;
  import czf_tx_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type hdr_t = czf_code_hdr_t,
    parameter type slot_t = czf_tx_slot_t,
    parameter type txc_user_t = czf_txc_user_t,
    parameter int unsigned FIFO_DEPTH = 8,
    parameter int unsigned PRIME_DEPTH = 7
) (
    input logic clk,
    input logic rst_n,

    input hdr_t hdr,

    input  logic  slot_valid,
    output logic  slot_ready,
    input  slot_t slot,

    input  logic [1:0]                                bank_valid,
    input  logic [1:0][CFG.MB_MAX-1:0][CFG.Z_MAX-1:0] bank,
    output logic [1:0]                                bank_release,
    input  logic [1:0]                                bank_fill,

    input  logic                                   short_valid,
    output logic                                   short_ready,
    input  logic [SHORT_ENDS-1:0][SHORT_PAR_W-1:0] short_par,

    input  logic flush,
    output logic busy,

    output logic                       m_axis_txc_tvalid,
    input  logic                       m_axis_txc_tready,
    output logic      [CFG.LINE_W-1:0] m_axis_txc_tdata,
    output txc_user_t                  m_axis_txc_tuser
);

  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned Z_MAX = CFG.Z_MAX;
  localparam int unsigned MB_MAX = CFG.MB_MAX;
  localparam int unsigned PLACERS = 2 * CFG.LANES + 1;
  localparam int unsigned SECOND = CFG.LANES;
  localparam int unsigned MULTIPLES = PLACERS + 1;
  localparam int unsigned BLOCK_INDEX_W = $clog2(MB_MAX + PLACERS + 1);
  localparam int unsigned PLACE_W = LINE_W + Z_MAX;
  localparam int unsigned AMT_W = $clog2(PLACE_W);
  localparam int unsigned QUEUE_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SHORT_PLACE_W = 2 * LINE_W;

  typedef logic [LINE_W-1:0] beat_t;
  typedef logic signed [SPAN_W-1:0] off_t;
  typedef logic [AMT_W-1:0] amt_t;
  typedef logic [BLOCK_INDEX_W-1:0] index_t;

  // Size each placer for the widest block that can reach it. Placer i above 1
  // is used only when (i-1)*Z is below LINE_W, so most placers are narrow. A
  // parity head sharing the cycle with a tail is placed from the last placer
  // down, so the placers from SECOND up take blocks of up to LINE_W/4 bits.
  function automatic int unsigned placer_width(input int unsigned i);
    int unsigned width;
    width = (i < 2) ? Z_MAX : LINE_W / (i - 1) + 1;
    if (i >= SECOND && width < LINE_W / 4) width = LINE_W / 4;
    return (width < Z_MAX) ? width : Z_MAX;
  endfunction

  // Profile constants
  logic [MB_W-1:0] mb_q;
  logic both_ok;
  off_t zmul_q[MULTIPLES];
  off_t znext_q[MULTIPLES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_q <= '0;
      both_ok <= 1'b0;
      for (int i = 0; i < MULTIPLES; i++) begin
        zmul_q[i]  <= '0;
        znext_q[i] <= '0;
      end
    end else begin
      mb_q <= hdr.mb;
      both_ok <= (32'(hdr.z) < LINE_W / 4);
      for (int i = 0; i < MULTIPLES; i++) begin
        zmul_q[i]  <= off_t'(i) * off_t'({1'b0, hdr.z});
        znext_q[i] <= off_t'(i) * off_t'({1'b0, hdr.z}) - off_t'(LINE_W);
      end
    end
  end

  // Slot queue, deep enough to cover the encoder latency
  logic head_valid;
  logic head_ready;
  slot_t head;
  logic [QUEUE_COUNT_W-1:0] fifo_count;

  czf_fifo #(
      .data_t(slot_t),
      .DEPTH (FIFO_DEPTH)
  ) u_slot_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(slot_valid),
      .in_ready(slot_ready),
      .in_data(slot),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data(head),
      .count(fifo_count)
  );

  // Hold a fresh line until the queue covers the encoder latency. The first
  // codeword's parity then arrives in time and the line does not pause at it.
  // A framer that has stopped sends nothing more, so its pieces go at once.
  logic primed;
  logic prime_ok;

  assign prime_ok = primed || flush || (32'(fifo_count) >= PRIME_DEPTH) || (bank_valid != '0) ||
      short_valid;

  // Choose the parity piece and the blocks that fall into it
  logic g_adv;
  logic pre_done;
  index_t cur_block;
  off_t cur_off;
  logic bank_sel;

  logic do_pre;
  logic both;
  logic use_parity;
  logic last_op;
  logic bank_ok;
  logic [1:0] bank_live;
  logic g1_fire;
  off_t piece_hi;
  off_t head_hi;
  index_t base_block;
  off_t base_off;
  off_t pos_mul[MULTIPLES];
  off_t head_mul[MULTIPLES];
  logic head_part[PLACERS];
  logic head_whole[PLACERS];
  logic tail_en[PLACERS];
  logic place_en[PLACERS];
  logic place_whole[PLACERS];
  logic place_bank[PLACERS];
  index_t place_index[PLACERS];
  amt_t place_amt[PLACERS];
  logic cursor_whole[PLACERS];
  logic first_open[PLACERS+1];
  index_t next_block;
  off_t next_off;
  logic [1:0] release_d;

  always_comb begin
    off_t head_pos;
    off_t head_next;
    off_t pos;
    off_t pos_next;
    off_t hi;

    do_pre = head.has_pre && !pre_done;
    use_parity = do_pre || head.has_suf;

    // A parity tail and a parity head share the cycle when each fits its group
    both = do_pre && head.has_suf && head.has_sys && both_ok;
    last_op = !(do_pre && head.has_suf) || both;
    if (do_pre) begin
      piece_hi   = off_t'({1'b0, head.has_sys ? head.sys_lo : head.hi});
      base_block = cur_block;
      base_off   = cur_off;
    end else begin
      piece_hi   = off_t'({1'b0, head.suf_hi});
      base_block = '0;
      base_off   = off_t'({1'b0, head.sys_hi});
    end
    head_hi = off_t'({1'b0, head.suf_hi});
    if (both) bank_ok = bank_live[bank_sel] && bank_live[!bank_sel];
    else bank_ok = bank_live[bank_sel];
    g1_fire = head_valid && prime_ok && g_adv && (!use_parity || bank_ok) &&
        (!head.short_cw || short_valid);

    for (int i = 0; i < MULTIPLES; i++) begin
      pos_mul[i]  = base_off + zmul_q[i];
      head_mul[i] = off_t'({1'b0, head.sys_hi}) + zmul_q[i];
    end

    // The tail takes placers from the first up and the head from the last
    // down. Together they hold at most 17 blocks, so they never meet.
    release_d = '0;
    for (int i = 0; i < PLACERS; i++) begin
      head_pos = head_mul[PLACERS-1-i];
      head_next = head_mul[PLACERS-i];
      head_part[i] = both && (PLACERS - 1 - i < 32'(mb_q)) && (head_pos < head_hi);
      head_whole[i] = head_part[i] && (head_next <= head_hi);
      if (head_part[i]) begin
        place_index[i] = index_t'(PLACERS - 1 - i);
        pos = head_pos;
        pos_next = head_next;
        hi = head_hi;
      end else begin
        place_index[i] = base_block + index_t'(i);
        pos = pos_mul[i];
        pos_next = pos_mul[i+1];
        hi = piece_hi;
      end
      tail_en[i] = use_parity && (base_block + index_t'(i) < index_t'(mb_q)) &&
          (pos_mul[i] < piece_hi);
      place_en[i] = use_parity && (place_index[i] < index_t'(mb_q)) && (pos < hi);
      place_whole[i] = place_en[i] && (pos_next <= hi);
      place_bank[i] = head_part[i] ? !bank_sel : bank_sel;
      place_amt[i] = amt_t'(pos + off_t'(Z_MAX));
      if (place_whole[i] && place_index[i] == index_t'(mb_q) - 1'b1) begin
        release_d[place_bank[i]] = 1'b1;
      end
    end

    // Pick the first block left open, by its one-hot edge, for the next beat
    for (int i = 0; i < PLACERS; i++) begin
      cursor_whole[i] = both ? head_whole[PLACERS-1-i] : place_whole[i];
    end
    next_block = '0;
    next_off   = '0;
    for (int i = 0; i <= PLACERS; i++) begin
      first_open[i] = (i == 0 || cursor_whole[i-1]) && (i == PLACERS || !cursor_whole[i]);
      if (first_open[i]) begin
        next_block = next_block | ((both ? '0 : base_block) + index_t'(i));
        next_off   = next_off | ((both ? off_t'({1'b0, head.sys_hi}) : base_off) + znext_q[i]);
      end
    end
  end

  assign head_ready  = g1_fire && last_op;
  assign short_ready = g1_fire && head.short_cw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) primed <= 1'b0;
    else if (g1_fire) primed <= 1'b1;
    else if (!head_valid && !pre_done) primed <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_done  <= 1'b0;
      cur_block <= '0;
      cur_off   <= '0;
      bank_sel  <= 1'b0;
    end else if (g1_fire) begin
      pre_done <= !last_op;
      if (use_parity) begin
        cur_block <= next_block;
        cur_off   <= next_off;
      end
      if (release_d[0] ^ release_d[1]) bank_sel <= !bank_sel;
    end
  end

  // Place the parity blocks and close the beat
  logic g2_v;
  logic g2_emit;
  logic [1:0] g2_release;
  logic g2_bank[PLACERS];
  beat_t g2_data;
  txc_user_t g2_user;
  logic g2_en[PLACERS];
  index_t g2_index[PLACERS];
  amt_t g2_amt[PLACERS];
  logic g2_short;
  logic [SHORT_ENDS-1:0] g2_short_en;
  logic [SHORT_ENDS-1:0][SHORT_PAR_W-1:0] g2_short_par;
  logic [SHORT_ENDS-1:0][POS_W-1:0] g2_short_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) g2_v <= 1'b0;
    else if (g_adv) g2_v <= g1_fire;
  end

  always_ff @(posedge clk) begin
    if (g_adv) begin
      g2_emit <= last_op && head.beat_end;
      g2_release <= release_d;
      g2_bank <= place_bank;
      g2_data <= last_op ? head.data : '0;
      g2_user <= '0;
      if (last_op && head.sf_start) begin
        g2_user.sf_start  <= 1'b1;
        g2_user.sf_offset <= LINE_OFFSET_W'(head.sf_offset);
      end
      g2_en <= place_en;
      g2_index <= place_index;
      g2_amt <= place_amt;
      g2_short <= head.short_cw;
      g2_short_en <= head.short_cw ? head.end_valid : '0;
      g2_short_par <= short_par;
      g2_short_pos <= head.end_pos;
    end
  end

  beat_t placed[PLACERS];

  for (genvar i = 0; i < PLACERS; i++) begin : g_placer
    localparam int unsigned WIDTH = placer_width(i);
    logic [WIDTH-1:0] block;

    assign block = (32'(g2_index[i]) < MB_MAX) ? bank[g2_bank[i]][g2_index[i]][WIDTH-1:0] : '0;
    assign placed[i] = g2_en[i] ? beat_t'((PLACE_W'(block) << g2_amt[i]) >> Z_MAX) : '0;
  end

  // Place the parity of each short codeword whose run ends in this beat. The
  // part past the beat end goes to the next beat, which is always the next
  // piece, because a short profile gives one piece per beat.
  logic [SHORT_PLACE_W-1:0] short_placed;
  beat_t carry_q;

  always_comb begin
    short_placed = '0;
    for (int u = 0; u < SHORT_ENDS; u++) begin
      if (g2_short_en[u]) short_placed |= SHORT_PLACE_W'(g2_short_par[u]) << g2_short_pos[u];
    end
  end

  beat_t acc;
  txc_user_t acc_user;
  beat_t acc_d;
  txc_user_t acc_user_d;

  always_comb begin
    acc_d = acc | g2_data;
    for (int i = 0; i < PLACERS; i++) acc_d = acc_d | placed[i];
    if (g2_short) acc_d = acc_d | carry_q | short_placed[LINE_W-1:0];
    acc_user_d = acc_user | g2_user;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) carry_q <= '0;
    else if (g2_v && g_adv && g2_short) carry_q <= short_placed[SHORT_PLACE_W-1:LINE_W];
  end

  assign g_adv = !(g2_v && g2_emit && m_axis_txc_tvalid && !m_axis_txc_tready);
  assign bank_release = (g2_v && g_adv) ? g2_release : '0;

  // A bank released by the piece in G2 still shows valid in this cycle. The
  // piece in G1 may take it only if the encoder refills it at the same edge,
  // because G2 would otherwise place the parity of the codeword before.
  assign bank_live = bank_valid & (~(g2_v ? g2_release : 2'b00) | bank_fill);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= '0;
      acc_user <= '0;
      m_axis_txc_tvalid <= 1'b0;
    end else begin
      if (g2_v && g_adv) begin
        acc <= g2_emit ? '0 : acc_d;
        acc_user <= g2_emit ? '0 : acc_user_d;
      end
      if (g2_v && g_adv && g2_emit) m_axis_txc_tvalid <= 1'b1;
      else if (m_axis_txc_tready) m_axis_txc_tvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (g2_v && g_adv && g2_emit) begin
      m_axis_txc_tdata <= acc_d;
      m_axis_txc_tuser <= acc_user_d;
    end
  end

  assign busy = head_valid || pre_done || g2_v || m_axis_txc_tvalid || (carry_q != '0);

  // Fields used by the framer and the encoder only
  logic unused_fields;
  assign unused_fields = ^{hdr.nb, hdr.kb, hdr.iter_limit, hdr.offset, hdr.order, hdr.weight,
                           head.sys_first, head.sys_last, head.run2_lo, head.has_run2,
                           head.end_start};

`ifndef SYNTHESIS
  // Line handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_txc_tvalid && !m_axis_txc_tready |=> m_axis_txc_tvalid)
  else $error("czf_tx_gearbox: line beat dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_txc_tvalid && !m_axis_txc_tready |=> $stable(
      m_axis_txc_tdata
  ) && $stable(
      m_axis_txc_tuser
  ))
  else $error("czf_tx_gearbox: line beat changed while stalled");

  // Queue and parity bank
  assert property (@(posedge clk) disable iff (!rst_n)
      g1_fire && use_parity |-> bank_live[bank_sel] && (!both || bank_live[!bank_sel]))
  else $error("czf_tx_gearbox: parity placed from a stale bank");

  // A bank stays valid while a piece in G2 reads it
  for (genvar i = 0; i < PLACERS; i++) begin : g_check_read
    assert property (@(posedge clk) disable iff (!rst_n) g2_v && g2_en[i] |-> bank_valid[g2_bank[i]])
    else $error("czf_tx_gearbox: placer %0d reads a bank that is not valid", i);
  end

  // A parity tail and a parity head never claim the same placer
  for (genvar i = 0; i < PLACERS; i++) begin : g_check_share
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid && both |-> !(tail_en[i] && head_part[i]))
    else $error("czf_tx_gearbox: parity tail and head meet at placer %0d", i);
  end

  // Priming never waits on a full queue
  assert property (@(posedge clk) disable iff (!rst_n) !prime_ok |-> 32'(fifo_count) < FIFO_DEPTH)
  else $error("czf_tx_gearbox: line held with a full queue");

  // Placed pieces never overlap the systematic bits or each other
  for (genvar i = 0; i < PLACERS; i++) begin : g_check_place
    assert property (@(posedge clk) disable iff (!rst_n)
        g2_v && g2_en[i] |-> 32'(hdr.z) <= placer_width(
        i
    ))
    else $error("czf_tx_gearbox: block wider than placer %0d", i);
  end
  assert property (@(posedge clk) disable iff (!rst_n) g2_v |-> (g2_data & acc) == '0)
  else $error("czf_tx_gearbox: systematic bits land on used line bits");

  // Short parity lands on free line bits and is carried only into a short piece
  assert property (@(posedge clk) disable iff (!rst_n)
      g2_v && g2_short |-> (short_placed[LINE_W-1:0] & (g2_data | carry_q | acc)) == '0)
  else $error("czf_tx_gearbox: short parity lands on used line bits");
  assert property (@(posedge clk) disable iff (!rst_n) g2_v && !g2_short |-> carry_q == '0)
  else $error("czf_tx_gearbox: parity carried into a piece of a long profile");
  assert property (@(posedge clk) disable iff (!rst_n)
      g2_v && g2_short && !g2_emit |-> short_placed[SHORT_PLACE_W-1:LINE_W] == '0)
  else $error("czf_tx_gearbox: parity carried out of a partial beat");
`endif

endmodule
