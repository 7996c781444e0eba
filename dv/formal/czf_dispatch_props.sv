// Dispatcher ownership assertions for simulation

module czf_dispatch_props
  import czf_pkg::*;
#(
    parameter czf_cfg_t CFG = CZF_CFG
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input czf_code_hdr_t                        rx_hdr,
    input logic             [CFG.NUM_CORES-1:0] ibuf_wr_valid,
    input czf_ibuf_wr_t                         ibuf_wr,
    input logic             [CFG.NUM_CORES-1:0] ibuf_commit,
    input czf_cw_desc_t                         ibuf_desc,
    input czf_core_status_t [CFG.NUM_CORES-1:0] core_status
);

  localparam int unsigned CORES = CFG.NUM_CORES;
  localparam int unsigned CORE_W = (CORES > 1) ? $clog2(CORES) : 1;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TAG_W = CFG.TAG_W;
  localparam int unsigned STEP_W = $clog2(LANES + 1);

  logic open;
  logic [CORE_W-1:0] owner;
  logic [NB_W-1:0] next_block;
  logic [TAG_W-1:0] commit_count;
  logic [CORES-1:0] free_before;
  logic [CORES-1:0] loaded;
  logic write;
  logic commit;
  logic [CORE_W-1:0] write_core;
  logic [STEP_W-1:0] write_blocks;
  logic [LANES-1:0] expect_enable;
  logic in_order;
  logic [CORES-1:0] ibuf_free;

  assign write  = (ibuf_wr_valid != '0);
  assign commit = (ibuf_commit != '0);

  always_comb begin
    write_core = '0;
    for (int core = CORES - 1; core >= 0; core--) begin
      if (ibuf_wr_valid[core]) write_core = CORE_W'(core);
    end
    for (int core = 0; core < CORES; core++) ibuf_free[core] = core_status[core].ibuf_free;
    write_blocks = '0;
    for (int lane = 0; lane < LANES; lane++)
    write_blocks = write_blocks + STEP_W'(ibuf_wr.enable[lane]);
  end

  // Expect the next blocks of the codeword, block 8*address+lane on each lane
  always_comb begin
    in_order = (write_blocks != '0);
    expect_enable = '0;
    for (int step = 0; step < LANES; step++) begin
      logic [NB_W:0] block;
      logic [LANE_W-1:0] lane;
      block = (NB_W + 1)'(next_block) + (NB_W + 1)'(step);
      lane  = block[LANE_W-1:0];
      if (STEP_W'(step) < write_blocks) begin
        expect_enable[lane] = 1'b1;
        if ((NB_W + 1)'(ibuf_wr.address[lane]) != (block >> LANE_W)) in_order = 1'b0;
      end
    end
    if (ibuf_wr.enable != expect_enable) in_order = 1'b0;
  end

  // Track the open codeword, its owner and the buffers holding a committed codeword
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      owner <= '0;
      next_block <= '0;
      commit_count <= '0;
      free_before <= '0;
      loaded <= '0;
    end else begin
      if (write && !open) owner <= write_core;
      if (commit) begin
        open <= 1'b0;
        next_block <= '0;
        commit_count <= commit_count + 1'b1;
      end else if (write) begin
        open <= 1'b1;
        next_block <= next_block + NB_W'(write_blocks);
      end
      free_before <= ibuf_free;
      loaded <= (loaded & ~ibuf_free) | ibuf_commit;
    end
  end

  // Fields the checks do not use
  logic unused_fields;
  assign unused_fields = ^{rx_hdr, ibuf_wr.llr, ibuf_desc, core_status};

  // Keep a codeword's writes and commit on its owner
  assert property (@(posedge clk) disable iff (!rst_n) open && write |-> write_core == owner)
  else $error("czf_dispatch_props: codeword written to a second core");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> (open && ibuf_commit == (CORES'(1) << owner))
      || (!open && ibuf_commit == ibuf_wr_valid))
  else $error("czf_dispatch_props: commit to a core that does not own the codeword");

  // Start only on a free buffer, and never write a buffer holding a committed codeword
  assert property (@(posedge clk) disable iff (!rst_n) write && !open |-> free_before[write_core])
  else $error("czf_dispatch_props: codeword started on a core without a free buffer");

  assert property (@(posedge clk) disable iff (!rst_n) (ibuf_wr_valid & loaded) == '0)
  else $error("czf_dispatch_props: write into a buffer holding a committed codeword");

  // Tag commits in delivery order from zero, with the active profile
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> ibuf_desc.tag == commit_count)
  else $error("czf_dispatch_props: tag out of delivery order");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> ibuf_desc.z == rx_hdr.z && ibuf_desc.nb == rx_hdr.nb && ibuf_desc.kb == rx_hdr.kb)
  else $error("czf_dispatch_props: descriptor does not carry the active profile");

  // Write every block of a codeword once, in order, then commit
  assert property (@(posedge clk) disable iff (!rst_n) write |-> in_order)
  else $error("czf_dispatch_props: blocks written out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> 32'(next_block) + 32'(write_blocks) <= 32'(rx_hdr.nb))
  else $error("czf_dispatch_props: codeword written past its last block");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> (open || write)
      && 32'(next_block) + 32'(write ? write_blocks : '0) == 32'(rx_hdr.nb))
  else $error("czf_dispatch_props: commit before every block was written");

endmodule

bind czf_dispatch czf_dispatch_props #(
    .CFG(CFG)
) u_dispatch_props (
    .clk(clk),
    .rst_n(rst_n),
    .rx_hdr(rx_hdr),
    .ibuf_wr_valid(ibuf_wr_valid),
    .ibuf_wr(ibuf_wr),
    .ibuf_commit(ibuf_commit),
    .ibuf_desc(ibuf_desc),
    .core_status(core_status)
);
