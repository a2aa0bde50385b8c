`include "hl_defs.vh"

module hl_mshr_prove (
    input wire clk,
    input wire rst_n,
    input wire mq_valid,
    input wire mq_write,
    input wire [`HL_LINE_ADDR_W-1:0] mq_line_addr,
    input wire [`HL_MASK_W-1:0] mq_wmask,
    input wire mq_no_alloc,
    input wire mq_comp,
    input wire mq_zdet,
    input wire mq_extract,
    input wire mq_extract_read,
    input wire mq_poison,
    input wire ext_valid,
    input wire [`HL_MSHR_ID_W-1:0] ext_mshr,
    input wire ext_error,
    input wire sv_rsp_ready,
    input wire fill_take,
    input wire fill_done_valid,
    input wire fill_done_id,
    input wire fill_done_placed,
    input wire mem_rd_ready,
    input wire mem_rsp_valid,
    input wire [`HL_MSHR_ID_W-1:0] mem_rsp_mshr,
    input wire mem_rsp_error,
    input wire wbq_ready
);
  localparam NUM_MSHRS = 2;
  localparam FILL_ENTRIES = 2;
  localparam NUM_TARGETS = 4;

  wire [1:0] mshr_free;
  wire [2:0] target_free;
  wire fill_valid;
  wire fill_id;

  hl_mshr #(
      .NUM_MSHRS(NUM_MSHRS),
      .FILL_ENTRIES(FILL_ENTRIES),
      .NUM_TARGETS(NUM_TARGETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .mq_valid(mq_valid),
      .mq_write(mq_write),
      .mq_line_addr(mq_line_addr),
      .mq_port(2'd0),
      .mq_index(7'd0),
      .mq_signature(16'd0),
      .mq_wdata({`HL_LINE_W{1'b0}}),
      .mq_wmask(mq_wmask),
      .mq_no_alloc(mq_no_alloc),
      .mq_comp(mq_comp),
      .mq_zdet(mq_zdet),
      .mq_extract(mq_extract),
      .mq_extract_read(mq_extract_read),
      .mq_poison(mq_poison),
      .mq_alloc_id(),
      .ext_valid(ext_valid),
      .ext_mshr(ext_mshr),
      .ext_data({`HL_LINE_W{1'b0}}),
      .ext_error(ext_error),
      .mp_rsp_valid(),
      .mp_rsp_port(),
      .mp_rsp_index(),
      .mp_rsp_data(),
      .mp_rsp_error(),
      .sv_rsp_valid(),
      .sv_rsp_ready(sv_rsp_ready),
      .sv_rsp_port(),
      .sv_rsp_index(),
      .sv_rsp_data(),
      .sv_rsp_error(),
      .mshr_free(mshr_free),
      .target_free(target_free),
      .probe_line_addr({(`HL_NUM_PORTS * `HL_LINE_ADDR_W) {1'b0}}),
      .probe_hit(),
      .next_probe_line_addr({(3 * `HL_NUM_PORTS * `HL_LINE_ADDR_W) {1'b0}}),
      .next_probe_hit(),
      .mnt_probe_line_addr({`HL_LINE_ADDR_W{1'b0}}),
      .mnt_probe_mask({`HL_LINE_ADDR_W{1'b0}}),
      .mnt_probe_hit(),
      .fill_valid(fill_valid),
      .fill_take(fill_take),
      .fill_id(fill_id),
      .fill_line_addr(),
      .fill_data(),
      .fill_dirty(),
      .fill_poison(),
      .fill_comp(),
      .fill_class(),
      .fill_zdet(),
      .fill_port(),
      .fill_signature(),
      .fill_done_valid(fill_done_valid),
      .fill_done_id(fill_done_id),
      .fill_done_placed(fill_done_placed),
      .mem_rd_valid(),
      .mem_rd_ready(mem_rd_ready),
      .mem_rd_line_addr(),
      .mem_rd_mshr(),
      .mem_rsp_valid(mem_rsp_valid),
      .mem_rsp_mshr(mem_rsp_mshr),
      .mem_rsp_data({`HL_LINE_W{1'b0}}),
      .mem_rsp_error(mem_rsp_error),
      .wbq_valid(),
      .wbq_ready(wbq_ready),
      .wbq_line_addr(),
      .wbq_data(),
      .wbq_poison()
  );

  // held lines
  wire [NUM_MSHRS-1:0] valid = dut.valid_reg;
  wire [NUM_MSHRS-1:0] issued = dut.issued_reg;
  wire [NUM_MSHRS-1:0] arrived = dut.arrived_reg;
  wire [NUM_MSHRS-1:0] extract = dut.extract_reg;
  wire [`HL_LINE_ADDR_W-1:0] line0 = dut.line_reg[0];
  wire [`HL_LINE_ADDR_W-1:0] line1 = dut.line_reg[1];
  wire [2:0] fb_state0 = dut.u_fill.state_reg[0];
  wire [2:0] fb_state1 = dut.u_fill.state_reg[1];
  wire [`HL_LINE_ADDR_W-1:0] fb_line0 = dut.u_fill.line_reg[0];
  wire [`HL_LINE_ADDR_W-1:0] fb_line1 = dut.u_fill.line_reg[1];

  wire mshr_holds = valid[0] && line0 == mq_line_addr || valid[1] && line1 == mq_line_addr;
  wire fb_holds = fb_state0 != 3'd0 && fb_line0 == mq_line_addr ||
      fb_state1 != 3'd0 && fb_line1 == mq_line_addr;
  wire fb_late = fb_state0 > 3'd1 && fb_line0 == mq_line_addr ||
      fb_state1 > 3'd1 && fb_line1 == mq_line_addr;

`ifdef COVER
  wire same_superblock = line0[`HL_LINE_ADDR_W-1:`HL_LINE_IDX_W] ==
      line1[`HL_LINE_ADDR_W-1:`HL_LINE_IDX_W];
`endif

  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  always @* begin
    if (!started_reg) assume (!rst_n);

    // admission reserves an MSHR five cycles ahead, so one is free at the MSHR stage even
    // while mshr_free counts a line in the move stage that leaves in this cycle
    if (mq_valid) assume (valid != {NUM_MSHRS{1'b1}} && target_free != 0);
    if (mq_valid && mq_extract) assume (!mshr_holds && !fb_holds);
    if (mq_valid) assume (!fb_late);

    // memory and extraction responses
    if (mem_rsp_valid)
      assume (mem_rsp_mshr < NUM_MSHRS && valid[mem_rsp_mshr[0]] && issued[mem_rsp_mshr[0]] &&
              !arrived[mem_rsp_mshr[0]]);
    if (ext_valid)
      assume (ext_mshr < NUM_MSHRS && valid[ext_mshr[0]] && extract[ext_mshr[0]] &&
              !arrived[ext_mshr[0]]);
    if (mem_rsp_valid && ext_valid) assume (mem_rsp_mshr != ext_mshr);

    // fills
    if (fill_take) assume (fill_valid);
    if (fill_done_valid) assume ((fill_done_id ? fb_state1 : fb_state0) == 3'd3);

`ifdef COVER
    if (rst_n && started_reg) begin
      c_superblock_pair : cover (valid == 2'b11 && same_superblock);
      c_superblock_pair_data : cover (valid == 2'b11 && same_superblock && arrived == 2'b11);
    end
`else
    if (rst_n && started_reg) begin
      a_mshr_unique : assert (!(valid[0] && valid[1] && line0 == line1));
      h_drain : assert (!dut.drain_valid_reg || valid[dut.drain_id_reg] && dut.draining_reg[dut.drain_id_reg]);
      h_drain_data : assert (!dut.drain_valid_reg || dut.arrived_reg[dut.drain_id_reg] ||
                             !issued[dut.drain_id_reg] && dut.full_reg[dut.drain_id_reg]);
      h_arrived : assert ((arrived & ~issued & ~dut.full_reg & valid) == 2'b00);
      h_extract : assert ((extract & ~issued & valid) == 2'b00);
      h_pick : assert (!dut.pick_valid_reg || dut.complete[dut.pick_id_reg] && dut.pick_reg == (dut.pick_id_reg ? 2'b10 : 2'b01));
      h_pick_empty : assert (dut.pick_valid_reg || dut.pick_reg == 2'b00);
      h_draining : assert (dut.draining_reg == (dut.drain_valid_reg ? (dut.drain_id_reg ? 2'b10 : 2'b01) : 2'b00));
      a_full : assert (dut.full_reg == {&dut.wmask_reg[1], &dut.wmask_reg[0]});
      a_offer : assert (dut.read_valid_reg == |(dut.read_hot_reg & valid & ~issued &
                        ~{&dut.wmask_reg[1], &dut.wmask_reg[0]}));
      a_choice : assert (dut.read_hot_reg == 2'b00 || dut.read_hot_reg == (dut.read_id_reg ? 2'b10 : 2'b01));
    end
`endif
  end

endmodule
