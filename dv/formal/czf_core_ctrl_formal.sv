// Core scoreboard proof harness

module czf_core_ctrl_formal
  import czf_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned COLUMN_WORDS = 4,
    parameter int unsigned Z_MAX = 16,
    parameter int unsigned MB_MAX = 4,
    parameter bit CHECK_READS = 1'b1,
    parameter bit CHECK_DRAIN = 1'b1,
    parameter bit CHECK_QUEUE = 1'b1,
    localparam czf_cfg_t CFG = '{
        NUM_CORES: 1,
        Z_MAX: Z_MAX,
        LANES: LANES,
        NB_MAX: LANES * COLUMN_WORDS,
        MB_MAX: MB_MAX,
        ROW_WEIGHT_MAX: COLUMN_WORDS,
        COL_WEIGHT_MAX: MB_MAX,
        NUM_PROFILES: 4,
        LLR_W: 5,
        MSG_W: 6,
        APP_W: 8,
        LINE_W: 256,
        TAG_W: 5
    },
    localparam int unsigned SLOTS = COLUMN_WORDS,
    localparam int unsigned WORD_W = $clog2(COLUMN_WORDS),
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ENTRY_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned EDGE_W = $clog2(COLUMN_WORDS * MB_MAX),
    localparam int unsigned ROTATION_W = $clog2(Z_MAX),
    localparam int unsigned Z_WIDTH = $clog2(Z_MAX + 1)
) (
    input logic                                                    clk,
    input logic                                                    reset_request,
    input logic [      Z_WIDTH-1:0]                                z,
    input logic [         MB_W-1:0]                                mb,
    input logic [         NB_W-1:0]                                nb,
    input logic [       ITER_W-1:0]                                iter_limit,
    input logic                                                    sched_valid,
    input logic [ENTRY_COUNT_W-1:0]                                row_width,
    input logic [        LANES-1:0][ENTRY_COUNT_W-1:0]             row_count,
    input logic [        LANES-1:0][       EDGE_W-1:0]             row_edge,
    input logic [        LANES-1:0][        SLOTS-1:0][WORD_W-1:0] row_word,
    input logic [        LANES-1:0][        SLOTS-1:0][ROTATION_W-1:0] row_shift,
    input logic [        LANES-1:0][ COLUMN_WORDS-1:0][MB_MAX-1:0] column_layers,
    input logic                                                    ibuf_commit,
    input czf_cw_desc_t                                            ibuf_desc,
    input logic                                                    b2_clean,
    input logic [        LANES-1:0][       WORD_W-1:0]             c_word,
    input logic [        LANES-1:0]                                changed,
    input logic [        LANES-1:0][       WORD_W-1:0]             changed_word,
    input logic                                                    unload_busy,
    input logic                                                    res_valid
);

  logic rst_n;
  logic started = 1'b0;

  czf_core_status_t status;
  logic [LANES-1:0] issue_valid;
  logic [LANES-1:0][WORD_W-1:0] issue_word;
  logic [LANES-1:0] issue_from_app;
  logic [LANES-1:0][ROTATION_W-1:0] issue_rotation;
  logic [LANES-1:0][ROTATION_W-1:0] issue_shift;
  logic [LANES-1:0][SLOT_W-1:0] issue_slot;
  logic [LANES-1:0][EDGE_W-1:0] issue_edge;
  logic issue_first;
  logic issue_last;
  logic issue_message;
  logic [$clog2(MB_MAX)-1:0] issue_position;
  logic flush;
  logic [LANES-1:0] c_pop;
  logic [LANES-1:0] c_write;
  logic [LANES-1:0][ROTATION_W-1:0] c_shift;
  logic sched_rd_en;
  logic [$clog2(MB_MAX)-1:0] sched_rd_position;
  logic unload_rd_en;
  logic [WORD_W-1:0] unload_word;
  logic unload_last;
  logic [LANES-1:0][ROTATION_W-1:0] unload_rotation;
  logic [LANES-1:0] unload_written;
  logic unload_start;
  czf_cw_desc_t unload_desc;
  logic [ITER_W-1:0] unload_iterations;
  logic unload_check;
  logic iteration_start;

  typedef struct packed {
    logic [LANES-1:0] enable;
    logic [LANES-1:0][WORD_W-1:0] address;
    logic [LANES-1:0][Z_MAX-1:0][CFG.LLR_W-1:0] llr;
  } ibuf_wr_t;

  // Hold reset in the first cycle, then let it come at any time
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && reset_request;

  czf_core_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .z(z),
      .mb(mb),
      .nb(nb),
      .iter_limit(iter_limit),
      .sched_rd_en(sched_rd_en),
      .sched_rd_position(sched_rd_position),
      .sched_valid(sched_valid),
      .row_width(row_width),
      .row_count(row_count),
      .row_edge(row_edge),
      .row_word(row_word),
      .row_shift(row_shift),
      .column_layers(column_layers),
      .ibuf_commit(ibuf_commit),
      .ibuf_desc(ibuf_desc),
      .status(status),
      .issue_valid(issue_valid),
      .issue_word(issue_word),
      .issue_from_app(issue_from_app),
      .issue_rotation(issue_rotation),
      .issue_shift(issue_shift),
      .issue_slot(issue_slot),
      .issue_edge(issue_edge),
      .issue_first(issue_first),
      .issue_last(issue_last),
      .issue_message(issue_message),
      .issue_position(issue_position),
      .flush(flush),
      .b2_clean(b2_clean),
      .c_pop(c_pop),
      .c_write(c_write),
      .c_word(c_word),
      .c_shift(c_shift),
      .changed(changed),
      .changed_word(changed_word),
      .unload_rd_en(unload_rd_en),
      .unload_word(unload_word),
      .unload_last(unload_last),
      .unload_rotation(unload_rotation),
      .unload_written(unload_written),
      .unload_start(unload_start),
      .unload_desc(unload_desc),
      .unload_iterations(unload_iterations),
      .unload_check(unload_check),
      .unload_busy(unload_busy),
      .res_valid(res_valid),
      .iteration_start(iteration_start)
  );

  // Run the real datapath for its Q buffer control. Its column words, shifts and sign changes
  // stay unconnected, so the harness still picks the word that pass two writes back.
  czf_core_dp #(
      .CFG(CFG),
      .ibuf_wr_t(ibuf_wr_t)
  ) u_dp (
      .clk(clk),
      .rst_n(rst_n),
      .z(z),
      .offset('0),
      .ibuf_wr_valid(1'b0),
      .ibuf_wr('0),
      .issue_valid(issue_valid),
      .issue_word(issue_word),
      .issue_from_app(issue_from_app),
      .issue_rotation(issue_rotation),
      .issue_shift(issue_shift),
      .issue_slot(issue_slot),
      .issue_edge(issue_edge),
      .issue_first(issue_first),
      .issue_last(issue_last),
      .issue_message(issue_message),
      .issue_position(issue_position),
      .flush(flush),
      .b2_clean(),
      .c_pop(c_pop),
      .c_write(c_write),
      .c_word(),
      .c_shift(),
      .changed(),
      .changed_word(),
      .unload_rd_en(unload_rd_en),
      .unload_word(unload_word),
      .unload_hard(),
      .unload_channel()
  );

  // Keep a valid profile, fixed after reset
  logic [Z_WIDTH-1:0] z_before;
  logic [MB_W-1:0] mb_before;
  logic [NB_W-1:0] nb_before;
  logic [ITER_W-1:0] iter_limit_before;

  always_ff @(posedge clk) begin
    z_before <= z;
    mb_before <= mb;
    nb_before <= nb;
    iter_limit_before <= iter_limit;
  end

  assume property (@(posedge clk) z >= Z_WIDTH'(2) && 32'(z) <= Z_MAX && mb != '0
      && 32'(mb) <= MB_MAX && nb != '0 && 32'(nb) <= LANES * COLUMN_WORDS
      && iter_limit != '0 && 32'(iter_limit) <= 16);
  assume property (@(posedge clk) !started || (z == z_before && mb == mb_before
      && nb == nb_before && iter_limit == iter_limit_before));

  // Commit only into a free input buffer, as the dispatcher does
  assume property (@(posedge clk) !ibuf_commit || status.ibuf_free);

  // Give every layer a width equal to its longest lane, with counts up to SLOTS and shifts below z
  logic [ENTRY_COUNT_W-1:0] widest;

  always_comb begin
    widest = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (row_count[lane] > widest) widest = row_count[lane];
    end
  end

  assume property (@(posedge clk) row_width == widest && widest != '0);
  for (genvar lane = 0; lane < LANES; lane++) begin : g_row
    assume property (@(posedge clk) 32'(row_count[lane]) <= SLOTS);
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assume property (@(posedge clk) 32'(row_shift[lane][slot]) < 32'(z));
    end
  end

  // Model the datapath of each lane as a set of reads whose writes are in flight. Pass two may
  // write them back in any order, each with the shift of its read.
  logic [LANES-1:0][COLUMN_WORDS-1:0] in_flight;
  logic [LANES-1:0][COLUMN_WORDS-1:0][ROTATION_W-1:0] flight_shift;
  logic [LANES-1:0][COLUMN_WORDS-1:0] written;
  logic [LANES-1:0][COLUMN_WORDS-1:0][ROTATION_W-1:0] written_shift;
  logic [LANES-1:0] hit;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign c_shift[lane] = flight_shift[lane][c_word[lane]];
    assume property (@(posedge clk) in_flight[lane] == '0 || in_flight[lane][c_word[lane]]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      flight_shift <= '0;
      written <= '0;
      written_shift <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (c_write[lane]) begin
          in_flight[lane][c_word[lane]] <= 1'b0;
          written[lane][c_word[lane]] <= 1'b1;
          written_shift[lane][c_word[lane]] <= c_shift[lane];
        end
        if (issue_valid[lane]) begin
          in_flight[lane][issue_word[lane]] <= 1'b1;
          flight_shift[lane][issue_word[lane]] <= issue_shift[lane];
        end
      end
      if (flush) in_flight <= '0;
      if (u_ctrl.start) begin
        in_flight <= '0;
        written   <= '0;
      end
    end
  end

  // Expected read source and rotation, with the write of this cycle bypassed
  logic [LANES-1:0] expect_from_app;
  logic [LANES-1:0][ROTATION_W-1:0] expect_rotation;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ROTATION_W-1:0] stored;
      hit[lane] = c_pop[lane] && (c_word[lane] == issue_word[lane]);
      expect_from_app[lane] = hit[lane] || written[lane][issue_word[lane]];
      stored = hit[lane] ? c_shift[lane] : written[lane][issue_word[lane]]
          ? written_shift[lane][issue_word[lane]] : '0;
      if (issue_shift[lane] >= stored) expect_rotation[lane] = issue_shift[lane] - stored;
      else expect_rotation[lane] = ROTATION_W'(Z_WIDTH'(issue_shift[lane]) + z - Z_WIDTH'(stored));
    end
  end

  if (CHECK_READS) begin : g_reads
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      // Read a column only when no write to it is in flight, or when its write lands in this cycle
      assert property (@(posedge clk) !rst_n || !issue_valid[lane] || flush
          || !in_flight[lane][issue_word[lane]] || (c_write[lane] && hit[lane]));

      // Take the bypassed or stored value with its rotation
      assert property (@(posedge clk) !rst_n || !issue_valid[lane] || flush
          || (issue_from_app[lane] == expect_from_app[lane]
          && (!expect_from_app[lane] || issue_rotation[lane] == expect_rotation[lane])));

      // Invariants, proved with the properties: the scoreboard holds exactly the writes in flight,
      // and the written flags and rotations match the model
      assert property (@(posedge clk) !rst_n || u_ctrl.pending[lane] == in_flight[lane]);
      assert property (@(posedge clk) !rst_n || u_ctrl.written[lane] == written[lane]);
      for (genvar word = 0; word < COLUMN_WORDS; word++) begin : g_word
        assert property (@(posedge clk) !rst_n || !written[lane][word]
            || u_ctrl.rotation[lane][word] == written_shift[lane][word]);
        assert property (@(posedge clk) !rst_n || 32'(flight_shift[lane][word]) < 32'(z));
        assert property (@(posedge clk) !rst_n || 32'(written_shift[lane][word]) < 32'(z));
      end
      for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
        assert property (@(posedge clk) !rst_n
            || 32'(u_ctrl.layer_shift[lane][slot]) < 32'(z));
      end
    end
  end

  if (CHECK_DRAIN) begin : g_drain
    // Write back only what was read
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assert property (@(posedge clk) !rst_n || !c_write[lane] || in_flight[lane] != '0);
    end

    // Invariants, proved with the properties: every read in flight is owed a pass-two write by the
    // layer being issued, a layer tag in the pipeline or the pass two under way
    localparam logic [2:0] STATE_DECODE = 3'd1;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_owed
      logic [ENTRY_COUNT_W+2:0] owed;
      logic [ENTRY_COUNT_W+2:0] flying;
      logic [ENTRY_COUNT_W+2:0] left;

      always_comb begin
        flying = '0;
        left = '0;
        for (int word = 0; word < COLUMN_WORDS; word++) flying += (ENTRY_COUNT_W + 3)'(in_flight[lane][word]);
        for (int slot = 0; slot < SLOTS; slot++) left += (ENTRY_COUNT_W + 3)'(u_ctrl.remaining[lane][slot]);
        owed = '0;
        if (u_ctrl.issuing) owed += (ENTRY_COUNT_W + 3)'(u_ctrl.layer_count[lane]) - left;
        if (u_ctrl.tag_a.valid && u_ctrl.tag_a.last) owed += (ENTRY_COUNT_W + 3)'(u_ctrl.tag_a.count[lane]);
        if (u_ctrl.tag_b1.valid && u_ctrl.tag_b1.last) owed += (ENTRY_COUNT_W + 3)'(u_ctrl.tag_b1.count[lane]);
        if (u_ctrl.tag_b2.valid && u_ctrl.tag_b2.last) owed += (ENTRY_COUNT_W + 3)'(u_ctrl.tag_b2.count[lane]);
        if (u_ctrl.tag_c.valid) owed += (ENTRY_COUNT_W + 3)'(u_ctrl.tag_c.count[lane]);
        if (u_ctrl.c_active && u_ctrl.c_count[lane] > u_ctrl.c_index)
          owed += (ENTRY_COUNT_W + 3)'(u_ctrl.c_count[lane] - u_ctrl.c_index);
      end

      assert property (@(posedge clk) !rst_n || flying == owed);
      assert property (@(posedge clk) !rst_n || u_ctrl.layer_count[lane] <= u_ctrl.layer_width);
      assert property (@(posedge clk) !rst_n || u_ctrl.c_count[lane] <= u_ctrl.c_width);
      assert property (@(posedge clk) !rst_n || u_ctrl.tag_a.count[lane] <= u_ctrl.tag_a.width);
      assert property (@(posedge clk) !rst_n || u_ctrl.tag_b1.count[lane] <= u_ctrl.tag_b1.width);
      assert property (@(posedge clk) !rst_n || u_ctrl.tag_b2.count[lane] <= u_ctrl.tag_b2.width);
      assert property (@(posedge clk) !rst_n || u_ctrl.tag_c.count[lane] <= u_ctrl.tag_c.width);
      assert property (@(posedge clk) !rst_n || (u_ctrl.remaining[lane]
          & ~(SLOTS'(((SLOTS + 1)'(1) << u_ctrl.layer_count[lane]) - 1'b1))) == '0);
    end
    assert property (@(posedge clk) !rst_n || !(u_ctrl.pass_end && u_ctrl.c_active));

    // The hold distance counts down from the youngest layer end still in the pipeline
    logic a_end;
    logic b1_end;
    logic b2_end;
    logic [ENTRY_COUNT_W+1:0] distance;

    assign a_end  = u_ctrl.tag_a.valid && u_ctrl.tag_a.last;
    assign b1_end = u_ctrl.tag_b1.valid && u_ctrl.tag_b1.last;
    assign b2_end = u_ctrl.tag_b2.valid && u_ctrl.tag_b2.last;
    assign distance = (ENTRY_COUNT_W + 2)'(u_ctrl.cend_distance);

    assert property (@(posedge clk) !rst_n || !a_end
        || distance == (ENTRY_COUNT_W + 2)'(u_ctrl.tag_a.width) + 2'd2);
    assert property (@(posedge clk) !rst_n || a_end || !b1_end
        || distance == (ENTRY_COUNT_W + 2)'(u_ctrl.tag_b1.width) + 2'd1);
    assert property (@(posedge clk) !rst_n || a_end || b1_end || !b2_end
        || distance == (ENTRY_COUNT_W + 2)'(u_ctrl.tag_b2.width));
    assert property (@(posedge clk) !rst_n || a_end || b1_end || b2_end || !u_ctrl.tag_c.valid
        || (u_ctrl.tag_c.width != '0
        && distance == (ENTRY_COUNT_W + 2)'(u_ctrl.tag_c.width) - 2'd1));
    assert property (@(posedge clk) !rst_n || a_end || b1_end || b2_end || u_ctrl.tag_c.valid
        || !u_ctrl.c_active || distance == (ENTRY_COUNT_W + 2)'(u_ctrl.c_width)
        - (ENTRY_COUNT_W + 2)'(u_ctrl.c_index) - 2'd1);
    assert property (@(posedge clk) !rst_n || a_end || b1_end || b2_end || u_ctrl.tag_c.valid
        || u_ctrl.c_active || distance == '0);
    assert property (@(posedge clk) !rst_n || (32'(u_ctrl.layer_width) <= SLOTS
        && 32'(u_ctrl.c_width) <= SLOTS && 32'(u_ctrl.tag_a.width) <= SLOTS
        && 32'(u_ctrl.tag_b1.width) <= SLOTS && 32'(u_ctrl.tag_b2.width) <= SLOTS
        && 32'(u_ctrl.tag_c.width) <= SLOTS));
    assert property (@(posedge clk) !rst_n || !u_ctrl.c_active
        || (u_ctrl.c_index != '0 && u_ctrl.c_index < u_ctrl.c_width));
    assert property (@(posedge clk) !rst_n || 3'(u_ctrl.state) == STATE_DECODE
        || (!u_ctrl.issuing && !u_ctrl.tag_a.valid && !u_ctrl.tag_b1.valid && !u_ctrl.tag_b2.valid
        && !u_ctrl.tag_c.valid && !u_ctrl.c_active));

    // Start a codeword and unload only with nothing in flight
    assert property (@(posedge clk) !rst_n || !u_ctrl.start || in_flight == '0 || flush);
    assert property (@(posedge clk) !rst_n || !unload_rd_en || in_flight == '0);
  end

  if (CHECK_QUEUE) begin : g_queue
    localparam int unsigned QUEUE_DEPTH = COLUMN_WORDS;
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [ENTRY_COUNT_W+2:0] flying;
      logic [COUNT_W-1:0] count;

      always_comb begin
        flying = '0;
        for (int word = 0; word < COLUMN_WORDS; word++) flying += (ENTRY_COUNT_W + 3)'(in_flight[lane][word]);
      end

      assign count = u_dp.queue_count[lane];

      // Hold one Q entry per column word with a write in flight, less the reads still in A and B1
      assert property (@(posedge clk) !rst_n || (ENTRY_COUNT_W + 3)'(count)
          + (ENTRY_COUNT_W + 3)'(u_dp.a_valid[lane]) + (ENTRY_COUNT_W + 3)'(u_dp.b1_valid[lane]) == flying);

      // Never hold more entries than the buffer has, and pop only a held entry
      assert property (@(posedge clk) !rst_n || 32'(count) <= QUEUE_DEPTH);
      assert property (@(posedge clk) !rst_n || !c_pop[lane] || count != '0);

      // Invariant, proved with the properties: the pointers are the count apart
      assert property (@(posedge clk) !rst_n || 32'(u_dp.queue_wr_ptr[lane])
          == (32'(u_dp.queue_rd_ptr[lane]) + 32'(count)) % QUEUE_DEPTH);
    end
  end

  // Reach the end of a full decode of two layers and two iterations, and a second codeword
  cover property (@(posedge clk) rst_n && 3'(u_ctrl.state) == 3'd1 && u_ctrl.drained
      && !u_ctrl.stop && mb == MB_W'(2) && iter_limit == ITER_W'(2));
  cover property (@(posedge clk) rst_n && u_ctrl.start && unload_last && mb == MB_W'(2)
      && iter_limit == ITER_W'(2));

  // Fill a lane of the Q buffer
  cover property (@(posedge clk) rst_n && 32'(u_dp.queue_count[0]) == COLUMN_WORDS);

  logic unused_outputs;
  assign unused_outputs = ^{status, issue_slot, issue_edge, issue_first, issue_last, issue_message,
                            issue_position, sched_rd_en, sched_rd_position, unload_word,
                            unload_rotation, unload_written, unload_start, unload_desc,
                            unload_iterations, unload_check, iteration_start};

endmodule
