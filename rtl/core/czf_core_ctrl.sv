// Decoder core control

module czf_core_ctrl
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG,
    parameter type desc_t = czf_cw_desc_t,
    parameter type status_t = czf_core_status_t,
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned COLUMN_WORDS = CFG.NB_MAX / LANES,
    localparam int unsigned COLUMN_WORD_W = $clog2(COLUMN_WORDS),
    localparam int unsigned SLOTS = (CFG.ROW_WEIGHT_MAX < COLUMN_WORDS) ? CFG.ROW_WEIGHT_MAX : COLUMN_WORDS,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ENTRY_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned EDGES = COLUMN_WORDS * CFG.COL_WEIGHT_MAX,
    localparam int unsigned EDGE_W = $clog2(EDGES),
    localparam int unsigned ROTATION_W = $clog2(CFG.Z_MAX),
    localparam int unsigned Z_WIDTH = $clog2(CFG.Z_MAX + 1),
    localparam int unsigned LAYERS = CFG.MB_MAX,
    localparam int unsigned LAYER_W = $clog2(LAYERS)
) (
    input logic clk,
    input logic rst_n,

    // Active profile
    input logic [Z_WIDTH-1:0] z,
    input logic [   MB_W-1:0] mb,
    input logic [   NB_W-1:0] nb,
    input logic [ ITER_W-1:0] iter_limit,

    // Schedule store
    output logic                                                           sched_rd_en,
    output logic [      LAYER_W-1:0]                                       sched_rd_position,
    input  logic                                                           sched_valid,
    input  logic [ENTRY_COUNT_W-1:0]                                       row_width,
    input  logic [        LANES-1:0][ENTRY_COUNT_W-1:0]                    row_count,
    input  logic [        LANES-1:0][       EDGE_W-1:0]                    row_edge,
    input  logic [        LANES-1:0][        SLOTS-1:0][COLUMN_WORD_W-1:0] row_word,
    input  logic [        LANES-1:0][        SLOTS-1:0][   ROTATION_W-1:0] row_shift,
    input  logic [        LANES-1:0][ COLUMN_WORDS-1:0][       LAYERS-1:0] column_layers,

    // Dispatcher
    input  logic    ibuf_commit,
    input  desc_t   ibuf_desc,
    output status_t status,

    // Stage I to the datapath
    output logic [  LANES-1:0]                    issue_valid,
    output logic [  LANES-1:0][COLUMN_WORD_W-1:0] issue_word,
    output logic [  LANES-1:0]                    issue_from_app,
    output logic [  LANES-1:0][   ROTATION_W-1:0] issue_rotation,
    output logic [  LANES-1:0][   ROTATION_W-1:0] issue_shift,
    output logic [  LANES-1:0][       SLOT_W-1:0] issue_slot,
    output logic [  LANES-1:0][       EDGE_W-1:0] issue_edge,
    output logic                                  issue_first,
    output logic                                  issue_last,
    output logic                                  issue_message,
    output logic [LAYER_W-1:0]                    issue_position,
    output logic                                  flush,

    // Stages B2 and C
    input  logic                                b2_clean,
    output logic [LANES-1:0]                    c_pop,
    output logic [LANES-1:0]                    c_write,
    input  logic [LANES-1:0][COLUMN_WORD_W-1:0] c_word,
    input  logic [LANES-1:0][   ROTATION_W-1:0] c_shift,
    input  logic [LANES-1:0]                    changed,
    input  logic [LANES-1:0][COLUMN_WORD_W-1:0] changed_word,

    // Unload
    output logic                                      unload_rd_en,
    output logic  [COLUMN_WORD_W-1:0]                 unload_word,
    output logic                                      unload_last,
    output logic  [        LANES-1:0][ROTATION_W-1:0] unload_rotation,
    output logic  [        LANES-1:0]                 unload_written,
    output logic                                      unload_start,
    output desc_t                                     unload_desc,
    output logic  [       ITER_W-1:0]                 unload_iterations,
    output logic                                      unload_check,
    input  logic                                      unload_busy,
    input  logic                                      res_valid,

    output logic iteration_start
);

  localparam int unsigned ITER_COUNT_W = ITER_W - 1;
  localparam int unsigned DISTANCE_W = ENTRY_COUNT_W + 1;
  localparam int unsigned HOLD_DISTANCE = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECODE,
    ST_DONE,
    ST_UNLOAD
  } state_e;

  // Layer tags that travel with each issue group
  typedef struct packed {
    logic valid;
    logic last;
    logic [LAYER_W-1:0] position;
    logic [ITER_COUNT_W-1:0] iteration;
    logic [ENTRY_COUNT_W-1:0] width;
    logic [LANES-1:0][ENTRY_COUNT_W-1:0] count;
  } tag_t;

  state_e state;
  desc_t queued_desc;
  desc_t decode_desc;
  logic queued;
  logic ibuf_free;
  logic primed;
  logic start;

  // Issue state
  logic issuing;
  logic layer_started;
  logic [LAYER_W-1:0] position;
  logic [ITER_COUNT_W-1:0] iteration;
  logic [DISTANCE_W-1:0] cend_distance;
  logic [ENTRY_COUNT_W-1:0] layer_width;
  logic [LANES-1:0][ENTRY_COUNT_W-1:0] layer_count;
  logic [LANES-1:0][EDGE_W-1:0] layer_edge;
  logic [LANES-1:0][SLOTS-1:0][COLUMN_WORD_W-1:0] layer_word;
  logic [LANES-1:0][SLOTS-1:0][ROTATION_W-1:0] layer_shift;
  logic [LANES-1:0][SLOTS-1:0] remaining;

  // Per column state
  logic [LANES-1:0][COLUMN_WORDS-1:0] pending;
  logic [LANES-1:0][COLUMN_WORDS-1:0] written;
  logic [LANES-1:0][COLUMN_WORDS-1:0][ROTATION_W-1:0] rotation;

  // Early stop flags by processing position
  logic [LAYERS-1:0] layer_valid;
  logic [LAYERS-1:0] layer_clear;
  logic [LAYERS-1:0] set_mask;
  logic [LAYERS-1:0] layer_valid_next;
  logic [LAYERS-1:0] layer_mask;

  // Pass two
  logic c_active;
  logic [ENTRY_COUNT_W-1:0] c_index;
  logic [ENTRY_COUNT_W-1:0] c_width;
  logic [LANES-1:0][ENTRY_COUNT_W-1:0] c_count;

  tag_t tag_i;
  tag_t tag_a;
  tag_t tag_b1;
  tag_t tag_b2;
  tag_t tag_c;

  // Result of the decode
  logic [ITER_W-1:0] done_iterations;
  logic done_check;

  // Unload sequencing
  logic [COLUMN_WORD_W-1:0] unload_count;
  logic [COLUMN_WORD_W:0] unload_words;
  logic unload_ready;

  // Issue decisions
  logic [LANES-1:0] lane_issue;
  logic [LANES-1:0][SLOT_W-1:0] pick;
  logic [LANES-1:0][SLOTS-1:0] remaining_after;
  logic [LANES-1:0][COLUMN_WORDS-1:0] c_hit;
  logic [LANES-1:0][SLOTS-1:0] slot_from_app;
  logic [LANES-1:0][SLOTS-1:0][ROTATION_W-1:0] slot_rotation;
  logic would_finish;
  logic hold;
  logic final_issue;
  logic tail_layer;
  logic load_layer;
  logic [LAYER_W-1:0] load_position;
  logic [LAYER_W-1:0] next_position;
  logic [LAYER_W-1:0] after_next_position;

  // Pass one end
  logic b2_last_real;
  logic pass_end;
  logic stop;
  logic drained;

  assign layer_mask   = (LAYERS'(1) << mb) - 1'b1;
  assign unload_words = (COLUMN_WORD_W + 1)'((32'(nb) + LANES - 1) >> LANE_W);

  // Columns that C writes in this cycle count as free
  for (genvar lane = 0; lane < LANES; lane++) begin : g_hit
    for (genvar word = 0; word < COLUMN_WORDS; word++) begin : g_word
      assign c_hit[lane][word] = c_pop[lane] && (c_word[lane] == COLUMN_WORD_W'(word));
    end
  end

  // Pick each lane's first free entry in list order
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SLOTS-1:0] candidate;
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [COLUMN_WORD_W-1:0] word;
        word = layer_word[lane][slot];
        candidate[slot] = remaining[lane][slot] && (!pending[lane][word] || c_hit[lane][word]);
      end
      lane_issue[lane] = (candidate != '0);
      pick[lane] = '0;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (candidate[slot]) pick[lane] = SLOT_W'(slot);
      end
      remaining_after[lane] = remaining[lane];
      if (lane_issue[lane]) remaining_after[lane][pick[lane]] = 1'b0;
    end
  end

  // Hold the last group so that pass two follows the previous layer's
  assign would_finish = (remaining_after == '0);
  assign hold = would_finish && (cend_distance >= DISTANCE_W'(HOLD_DISTANCE));
  assign final_issue = issuing && would_finish && !hold;

  // Find the read rotation of every slot beside the pick, not after it, because the pick
  // and the rotation both wait for the C stage's column and would not fit in series
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [COLUMN_WORD_W-1:0] word;
        logic [ROTATION_W-1:0] stored;
        logic [ROTATION_W-1:0] target;
        word = layer_word[lane][slot];
        target = layer_shift[lane][slot];
        slot_from_app[lane][slot] = written[lane][word] || c_hit[lane][word];
        stored = '0;
        if (c_hit[lane][word]) stored = c_shift[lane];
        else if (written[lane][word]) stored = rotation[lane][word];
        if (target >= stored) slot_rotation[lane][slot] = target - stored;
        else slot_rotation[lane][slot] = ROTATION_W'(Z_WIDTH'(target) + z - Z_WIDTH'(stored));
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      issue_valid[lane] = issuing && lane_issue[lane] && !hold;
      issue_word[lane] = layer_word[lane][pick[lane]];
      issue_shift[lane] = layer_shift[lane][pick[lane]];
      issue_slot[lane] = pick[lane];
      issue_edge[lane] = layer_edge[lane] + EDGE_W'(pick[lane]);
      issue_from_app[lane] = slot_from_app[lane][pick[lane]];
      issue_rotation[lane] = slot_rotation[lane][pick[lane]];
    end
  end

  assign issue_first = !layer_started;
  assign issue_last = final_issue;
  assign issue_message = (state == ST_DECODE) && (iteration != '0);
  assign issue_position = position;
  assign iteration_start = (issue_valid != '0) && !layer_started && (state == ST_DECODE) &&
      (position == '0);

  // Find the next layer in processing order
  assign next_position = (32'(position) + 1 == 32'(mb)) ? '0 : position + 1'b1;
  assign after_next_position = (32'(next_position) + 1 == 32'(mb)) ? '0 : next_position + 1'b1;
  assign tail_layer = (32'(position) + 1 == 32'(mb)) && (32'(iteration) + 1 == 32'(iter_limit));

  // Load layers and prefetch the one after
  always_comb begin
    load_layer = 1'b0;
    load_position = '0;
    sched_rd_en = 1'b1;
    sched_rd_position = '0;
    if (start) begin
      load_layer = 1'b1;
      sched_rd_position = (mb == MB_W'(1)) ? '0 : LAYER_W'(1);
    end else if (final_issue && !tail_layer) begin
      load_layer = 1'b1;
      load_position = next_position;
      sched_rd_position = after_next_position;
    end else if (issuing) begin
      sched_rd_en = 1'b0;
    end
  end

  // Track the layer and its remaining entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_width <= '0;
      layer_count <= '0;
      layer_edge  <= '0;
      layer_word  <= '0;
      layer_shift <= '0;
    end else if (load_layer) begin
      layer_width <= row_width;
      layer_count <= row_count;
      layer_edge  <= row_edge;
      layer_word  <= row_word;
      layer_shift <= row_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      layer_started <= 1'b0;
      position <= '0;
      iteration <= '0;
      remaining <= '0;
      cend_distance <= '0;
    end else if (stop) begin
      issuing <= 1'b0;
      layer_started <= 1'b0;
      remaining <= '0;
      cend_distance <= '0;
    end else begin
      if (issuing && (issue_valid != '0)) layer_started <= 1'b1;
      if (issuing && !hold) remaining <= remaining_after;

      if (final_issue) cend_distance <= DISTANCE_W'(layer_width) + DISTANCE_W'(HOLD_DISTANCE - 2);
      else if (cend_distance != '0) cend_distance <= cend_distance - 1'b1;

      if (final_issue && tail_layer) issuing <= 1'b0;
      if (final_issue && state == ST_DECODE && 32'(position) + 1 == 32'(mb))
        iteration <= iteration + 1'b1;

      if (load_layer) begin
        issuing <= 1'b1;
        layer_started <= 1'b0;
        position <= load_position;
        for (int lane = 0; lane < LANES; lane++) begin
          remaining[lane] <= SLOTS'((SLOTS + 1)'(1) << row_count[lane]) - 1'b1;
        end
      end

      if (start) begin
        iteration <= '0;
        cend_distance <= '0;
      end
    end
  end

  // Carry the layer tags through A, B1, B2 and the first C cycle
  always_comb begin
    tag_i.valid = (issue_valid != '0);
    tag_i.last = final_issue;
    tag_i.position = position;
    tag_i.iteration = iteration;
    tag_i.width = layer_width;
    tag_i.count = layer_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_a  <= '0;
      tag_b1 <= '0;
      tag_b2 <= '0;
      tag_c  <= '0;
    end else if (stop) begin
      tag_a  <= '0;
      tag_b1 <= '0;
      tag_b2 <= '0;
      tag_c  <= '0;
    end else begin
      tag_a <= tag_i;
      tag_b1 <= tag_a;
      tag_b2 <= tag_b1;
      tag_c <= tag_b2;
      tag_c.valid <= b2_last_real;
    end
  end

  // Update the flags at the end of pass one and test for a stop in the cycle after
  assign b2_last_real = tag_b2.valid && tag_b2.last;
  assign pass_end = tag_c.valid;
  assign stop = pass_end && (((layer_valid & ~layer_clear) | ~layer_mask) == '1);
  assign flush = stop;

  always_comb begin
    layer_clear = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (changed[lane]) layer_clear |= column_layers[lane][changed_word[lane]];
    end
    layer_clear &= ~set_mask;
    layer_valid_next = layer_valid & ~layer_clear;
    if (b2_last_real) layer_valid_next[tag_b2.position] = b2_clean;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) layer_valid <= '0;
    else if (start) layer_valid <= '0;
    else layer_valid <= layer_valid_next;
  end

  // Sign changes reach the flags one cycle after their write. A write in the cycle of a
  // layer's pass-one end belongs to an earlier layer, so its clears skip that layer's new flag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_mask <= '0;
    end else begin
      set_mask <= b2_last_real ? (LAYERS'(1) << tag_b2.position) : '0;
    end
  end

  // Open pass two in the cycle after the last group's B2
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      c_pop[lane] = (pass_end && tag_c.count[lane] != '0) || (c_active && c_index < c_count[lane]);
      c_write[lane] = c_pop[lane] && !stop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_active <= 1'b0;
      c_index  <= '0;
      c_width  <= '0;
      c_count  <= '0;
    end else if (stop) begin
      c_active <= 1'b0;
    end else if (pass_end) begin
      c_active <= (tag_c.width > ENTRY_COUNT_W'(1));
      c_index  <= ENTRY_COUNT_W'(1);
      c_width  <= tag_c.width;
      c_count  <= tag_c.count;
    end else if (c_active) begin
      c_index <= c_index + 1'b1;
      if (c_index + 1'b1 == c_width) c_active <= 1'b0;
    end
  end

  // Track claims, writes and committed rotations. A claim in the cycle of a clear wins,
  // because the clear always belongs to an earlier layer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending  <= '0;
      written  <= '0;
      rotation <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (c_write[lane]) begin
          pending[lane][c_word[lane]]  <= 1'b0;
          written[lane][c_word[lane]]  <= 1'b1;
          rotation[lane][c_word[lane]] <= c_shift[lane];
        end
        if (issue_valid[lane]) pending[lane][issue_word[lane]] <= 1'b1;
      end
      if (stop) pending <= '0;
      if (start) begin
        pending <= '0;
        written <= '0;
      end
    end
  end

  // Leave the decode once the last pass two has written. Whether the codeword is
  // uncorrectable is decided by the final check after the unload.
  assign drained = !issuing && !tag_a.valid && !tag_b1.valid && !tag_b2.valid && !tag_c.valid &&
      !c_active;

  // Sequence decode and unload
  assign unload_ready = !res_valid && !unload_busy;
  assign unload_rd_en = (state == ST_DONE && unload_ready) || (state == ST_UNLOAD);
  assign unload_word = (state == ST_UNLOAD) ? unload_count : '0;
  assign unload_last = unload_rd_en && (32'(unload_word) + 1 == 32'(unload_words));
  assign unload_start = (state == ST_DONE) && unload_ready;
  assign unload_desc = decode_desc;
  assign unload_iterations = done_iterations;
  assign unload_check = done_check;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_unload
    assign unload_rotation[lane] = rotation[lane][unload_word];
    assign unload_written[lane]  = written[lane][unload_word];
  end

  assign start = primed && (queued || ibuf_commit) && ((state == ST_IDLE) || unload_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      unload_count <= '0;
      done_iterations <= '0;
      done_check <= 1'b0;
    end else begin
      case (state)
        ST_DECODE: begin
          if (stop) begin
            done_iterations <= ITER_W'(tag_c.iteration) + 1'b1;
            done_check <= 1'b0;
            state <= ST_DONE;
          end else if (drained) begin
            done_iterations <= iter_limit;
            done_check <= 1'b1;
            state <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (unload_ready) begin
            unload_count <= COLUMN_WORD_W'(1);
            if (unload_last) state <= ST_IDLE;
            else state <= ST_UNLOAD;
          end
        end
        ST_UNLOAD: begin
          unload_count <= unload_count + 1'b1;
          if (unload_last) state <= ST_IDLE;
        end
        default: ;
      endcase
      if (start) state <= ST_DECODE;
    end
  end

  // Track the queued codeword and the input buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= 1'b0;
      queued_desc <= '0;
      decode_desc <= '0;
      ibuf_free <= 1'b1;
      primed <= 1'b0;
    end else begin
      primed <= sched_rd_en && (sched_rd_position == '0) && !sched_valid;
      if (start) begin
        decode_desc <= queued ? queued_desc : ibuf_desc;
        queued <= 1'b0;
      end else if (ibuf_commit) begin
        queued <= 1'b1;
        queued_desc <= ibuf_desc;
      end

      if (ibuf_commit) ibuf_free <= 1'b0;
      else if (final_issue && state == ST_DECODE && iteration == '0 && 32'(position) + 1 == 32'(mb))
        ibuf_free <= 1'b1;
    end
  end

  always_comb begin
    status = '0;
    status.ibuf_free = ibuf_free;
    status.idle = (state == ST_IDLE) && !queued && !unload_busy;
    status.decode_tag = (state != ST_IDLE || (unload_busy && !queued)) ? decode_desc.tag
                                                                       : queued_desc.tag;
  end

`ifndef SYNTHESIS
  // Reads never pass a write in flight
  for (genvar lane = 0; lane < LANES; lane++) begin : g_assert_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[lane] |-> !pending[lane][issue_word[lane]] || c_hit[lane][issue_word[lane]])
    else $error("czf_core_ctrl: lane %0d read a column with a write in flight", lane);
  end

  // Scoreboard empty at unload
  assert property (@(posedge clk) disable iff (!rst_n) unload_rd_en |-> (pending == '0))
  else $error("czf_core_ctrl: scoreboard not empty at unload");

  // Pass two follows the last group of a real layer
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_end |-> tag_c.last && (32'(tag_c.position) < 32'(mb)))
  else $error("czf_core_ctrl: pass two without a finished pass one");

  // Pass two windows never overlap
  assert property (@(posedge clk) disable iff (!rst_n) pass_end |-> !c_active)
  else $error("czf_core_ctrl: pass two of two layers at once");

  // One codeword queued at a time
  assert property (@(posedge clk) disable iff (!rst_n) ibuf_commit |-> !queued)
  else $error("czf_core_ctrl: commit while a codeword is queued");

  // Schedule broadcast only while idle
  assert property (@(posedge clk) disable iff (!rst_n) sched_valid |-> (state == ST_IDLE) && !queued)
  else $error("czf_core_ctrl: schedule broadcast while decoding");
`endif

endmodule
