`include "hl_defs.vh"

module hl_wb_prove #(
    parameter VB_ENTRIES = 4,
    parameter LINE_LOW_W = 4,
    parameter B_LIMIT = 4,
    parameter PASS_LIMIT = 10
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] vic_alloc_valid,
    input wire [2*3-1:0] vic_alloc_count,
    input wire [2*`HL_LINES_PER_SB*LINE_LOW_W-1:0] vic_alloc_line_low,
    input wire [1:0] vic_data_valid,
    input wire [1:0] vic_data_poison,
    input wire [2*`HL_CLASS_W-1:0] vic_data_class,
    input wire [1:0] wbq_valid,
    input wire [2*LINE_LOW_W-1:0] wbq_line_low,
    input wire [1:0] wbq_poison,
    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire [`HL_M_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    input wire m_axi_arready,

    // watched line and drain mode, held constant
    input wire [LINE_LOW_W-1:0] watch_low,
    input wire drain
);
  localparam LINES = `HL_LINES_PER_SB;
  localparam ENTRIES = 2 * VB_ENTRIES;
  localparam ENTRY_W = $clog2(VB_ENTRIES);

  // a window of lines keeps lines colliding
  reg [2*LINES*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr;
  reg [2*`HL_LINE_ADDR_W-1:0] wbq_line_addr;
  always @* begin
    for (int n = 0; n < 2 * LINES; n = n + 1)
    vic_alloc_line_addr[n*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] = {
      {(`HL_LINE_ADDR_W - LINE_LOW_W) {1'b0}}, vic_alloc_line_low[n*LINE_LOW_W+:LINE_LOW_W]
    };
    for (int n = 0; n < 2; n = n + 1)
    wbq_line_addr[n*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] = {
      {(`HL_LINE_ADDR_W - LINE_LOW_W) {1'b0}}, wbq_line_low[n*LINE_LOW_W+:LINE_LOW_W]
    };
  end
  wire [`HL_LINE_ADDR_W-1:0] watch_line = {{(`HL_LINE_ADDR_W - LINE_LOW_W) {1'b0}}, watch_low};

  wire [1:0] wbq_ready;
  wire [1:0] vb_release;
  wire [`HL_M_ID_W-1:0] m_axi_awid;
  wire [`HL_ADDR_W-1:0] m_axi_awaddr;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;

  hl_wb #(
      .MASTER_ID (0),
      .VB_ENTRIES(VB_ENTRIES),
      .NUM_MSHRS (2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .mem_rd_valid(2'b00),
      .mem_rd_ready(),
      .mem_rd_line_addr({(2 * `HL_LINE_ADDR_W) {1'b0}}),
      .mem_rd_mshr({(2 * `HL_MSHR_ID_W) {1'b0}}),
      .mem_rsp_valid(),
      .mem_rsp_mshr(),
      .mem_rsp_data(),
      .mem_rsp_error(),
      .vic_alloc_valid(vic_alloc_valid),
      .vic_alloc_count(vic_alloc_count),
      .vic_alloc_line_addr(vic_alloc_line_addr),
      .vic_data_valid(vic_data_valid),
      .vic_data({(2 * `HL_LINE_W) {1'b0}}),
      .vic_data_poison(vic_data_poison),
      .vic_data_class(vic_data_class),
      .wbq_valid(wbq_valid),
      .wbq_ready(wbq_ready),
      .wbq_line_addr(wbq_line_addr),
      .wbq_data({(2 * `HL_LINE_W) {1'b0}}),
      .wbq_poison(wbq_poison),
      .vb_release(vb_release),
      .ev_writeback(),
      .wb_busy(),
      .wb_freed(),
      .err_valid(),
      .err_type(),
      .err_addr(),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(),
      .m_axi_wstrb(),
      .m_axi_wuser(),
      .m_axi_wlast(),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(),
      .m_axi_araddr(),
      .m_axi_arlen(),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arvalid(),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid({`HL_M_ID_W{1'b0}}),
      .m_axi_rdata({`HL_M_DATA_W{1'b0}}),
      .m_axi_rresp(2'b00),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready()
  );

  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  // victim-buffer credit and victim data owed, per bank
  reg [3:0] held_reg[0:1];
  reg [3:0] owed_reg[0:1];
  reg [2:0] entering[0:1];
  always @* begin
    for (int k = 0; k < 2; k = k + 1)
    entering[k] = vic_alloc_valid[k] ? vic_alloc_count[k*3+:3] : 3'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 2; k = k + 1) begin
        held_reg[k] <= 4'd0;
        owed_reg[k] <= 4'd0;
      end
    end else begin
      for (int k = 0; k < 2; k = k + 1) begin
        held_reg[k] <= held_reg[k] + entering[k] + (wbq_valid[k] && wbq_ready[k]) - vb_release[k];
        owed_reg[k] <= owed_reg[k] + entering[k] - vic_data_valid[k];
      end
    end
  end

  // memory: one B for every write, within B_LIMIT cycles in drain mode
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire [2:0] aw_slot = {m_axi_awid[6], m_axi_awid[ENTRY_W-1:0]};
  wire [2:0] b_slot = {m_axi_bid[6], m_axi_bid[ENTRY_W-1:0]};
  reg [ENTRIES-1:0] open_reg;
  reg [3:0] age_reg[0:ENTRIES-1];
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= {ENTRIES{1'b0}};
    end else begin
      for (int k = 0; k < ENTRIES; k = k + 1) if (open_reg[k]) age_reg[k] <= age_reg[k] + 1'b1;
      if (b_fire) open_reg[b_slot] <= 1'b0;
      if (aw_fire) begin
        open_reg[aw_slot] <= 1'b1;
        age_reg[aw_slot]  <= 4'd0;
      end
    end
  end

  // write-backs of the watched line
  reg [3:0] watch_in;
  always @* begin
    watch_in = 4'd0;
    for (int k = 0; k < 2 * LINES; k = k + 1)
    if (vic_alloc_valid[k/LINES] && k % LINES < vic_alloc_count[(k/LINES)*3+:3] &&
        vic_alloc_line_addr[k*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] == watch_line)
      watch_in = watch_in + 1'b1;
    for (int k = 0; k < 2; k = k + 1)
    if (wbq_valid[k] && wbq_ready[k] &&
        wbq_line_addr[k*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] == watch_line)
      watch_in = watch_in + 1'b1;
  end
  wire watch_out = aw_fire && m_axi_awaddr[`HL_ADDR_W-1:`HL_OFFSET_W] == watch_line;

  reg [3:0] watch_held_reg;
  always @(posedge clk) begin
    if (!rst_n) watch_held_reg <= 4'd0;
    else watch_held_reg <= watch_held_reg + watch_in - watch_out;
  end

`ifdef COVER
  // the AW now offered came through the decompressor
  reg out_decompressed_reg;
  always @(posedge clk) begin
    if (!rst_n) out_decompressed_reg <= 1'b0;
    else if (dut.dcmp_slot) out_decompressed_reg <= 1'b1;
    else if (dut.drain_slot) out_decompressed_reg <= 1'b0;
  end
`endif

  // entries whose AW has left, until they are freed
  wire [2:0] out_slot = {dut.out_bank_reg, dut.out_entry_reg};
  reg [ENTRIES-1:0] sent_reg;
  always @(posedge clk) begin
    if (!rst_n) sent_reg <= {ENTRIES{1'b0}};
    else
      for (int e = 0; e < ENTRIES; e = e + 1)
      sent_reg[e] <= dut.valid_reg[e] && (sent_reg[e] || aw_fire && out_slot == e);
  end

  // entries on their way from the select to the AW
  localparam STAGES = 12;
  localparam DCMP_STAGES = 8;
  reg [STAGES-1:0] stage_on;
  reg [2:0] stage_slot[0:STAGES-1];
  always @* begin
    stage_on[0]   = dut.read_valid_reg;
    stage_slot[0] = {dut.read_bank_reg, dut.read_entry_reg};
    stage_on[1]   = dut.hold_valid_reg;
    stage_slot[1] = {dut.hold_bank_reg, dut.hold_entry_reg};
    stage_on[2]   = dut.dcmp_done_reg;
    stage_slot[2] = {dut.dcmp_bank_reg, dut.dcmp_entry_reg};
    stage_on[3]   = dut.aw_valid_reg;
    stage_slot[3] = out_slot;
    for (int d = 0; d < DCMP_STAGES; d = d + 1) begin
      stage_on[4+d]   = dut.u_dcmp.valid_reg[d];
      stage_slot[4+d] = dut.u_dcmp.tag_reg[d][ENTRY_W+1:1];
    end
  end

  // helper invariants for the induction
  reg [3:0] watch_count;
  reg [3:0] valid_count[0:1];
  reg stages_fresh;
  reg stages_apart;
  reg sent_issued;
  reg b_sent;
  reg open_sent;
  reg picks_ready;
  reg [2:0] pick_slot[0:1];
  wire [1:0] pick_valid = {dut.g_bank[1].pick_valid_reg, dut.g_bank[0].pick_valid_reg};
  always @* begin
    watch_count = 4'd0;
    for (int e = 0; e < ENTRIES; e = e + 1)
    if (dut.valid_reg[e] && !sent_reg[e] && dut.line_reg[e] == watch_line)
      watch_count = watch_count + 1'b1;

    for (int k = 0; k < 2; k = k + 1) begin
      valid_count[k] = {3'd0, dut.release_reg[k]};
      for (int e = 0; e < VB_ENTRIES; e = e + 1)
      valid_count[k] = valid_count[k] + dut.valid_reg[k*VB_ENTRIES+e];
    end

    stages_fresh = 1'b1;
    stages_apart = 1'b1;
    for (int t = 0; t < STAGES; t = t + 1) begin
      if (stage_on[t] && !(dut.valid_reg[stage_slot[t]] && dut.issued_reg[stage_slot[t]] &&
                           !sent_reg[stage_slot[t]]))
        stages_fresh = 1'b0;
      for (int v = t + 1; v < STAGES; v = v + 1)
      if (stage_on[t] && stage_on[v] && stage_slot[t] == stage_slot[v]) stages_apart = 1'b0;
    end

    sent_issued = 1'b1;
    open_sent   = 1'b1;
    for (int e = 0; e < ENTRIES; e = e + 1) begin
      if (dut.valid_reg[e] && sent_reg[e] && !dut.issued_reg[e]) sent_issued = 1'b0;
      if (open_reg[e] && !(dut.valid_reg[e] && sent_reg[e])) open_sent = 1'b0;
    end

    picks_ready = 1'b1;
    for (int k = 0; k < 2; k = k + 1) begin
      pick_slot[k] = {k[0], dut.pick[k]};
      if (dut.usable[k] != (pick_valid[k] && !(dut.pick_comp[k] && dut.dcmp_busy_reg)))
        picks_ready = 1'b0;
      if (pick_valid[k] && !(dut.valid_reg[pick_slot[k]] && dut.loaded_reg[pick_slot[k]] &&
                             !dut.issued_reg[pick_slot[k]] && !dut.pred_valid_reg[pick_slot[k]]))
        picks_ready = 1'b0;
    end

    b_sent = !dut.b_valid_reg ||
        dut.valid_reg[{dut.b_bank_reg, dut.b_entry_reg}] &&
        sent_reg[{dut.b_bank_reg, dut.b_entry_reg}] && !open_reg[{dut.b_bank_reg, dut.b_entry_reg}];
  end

  // cycles of one line in the decompressor
  reg [7:0] pass_reg;
  always @(posedge clk) begin
    if (!rst_n) pass_reg <= 8'd0;
    else pass_reg <= dut.dcmp_busy_reg ? pass_reg + 1'b1 : 8'd0;
  end

  reg drain_reg;
  reg [LINE_LOW_W-1:0] watch_low_reg;
  always @(posedge clk) begin
    drain_reg <= drain;
    watch_low_reg <= watch_low;
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
    if (started_reg) assume (drain == drain_reg && watch_low == watch_low_reg);

    // the bank sends victims only into room, and their data later in order
    for (int k = 0; k < 2; k = k + 1) begin
      assume (entering[k] <= LINES);
      assume ({1'b0, held_reg[k]} + entering[k] <= VB_ENTRIES);
      if (vic_data_valid[k]) assume (owed_reg[k] != 0);
    end

    // the victims of one fill are lines of one superblock
    for (int k = 0; k < 2; k = k + 1)
    for (int i = 0; i < LINES; i = i + 1)
    for (int j = i + 1; j < LINES; j = j + 1)
    if (vic_alloc_valid[k] && j < entering[k])
      assume (vic_alloc_line_addr[(k*LINES+i)*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] !=
              vic_alloc_line_addr[(k*LINES+j)*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W]);

    // memory answers open writes only
    if (m_axi_bvalid) assume (m_axi_bid[7] && open_reg[b_slot]);

    if (drain) begin
      assume (m_axi_awready && m_axi_wready && m_axi_bresp == `HL_RESP_OKAY);
      for (int k = 0; k < 2; k = k + 1) assume (vic_data_valid[k] == (owed_reg[k] != 0));
      for (int k = 0; k < ENTRIES; k = k + 1) if (open_reg[k]) assume (age_reg[k] < B_LIMIT);
    end

`ifdef COVER
    if (rst_n && started_reg) begin
      c_writeback : cover (watch_out);
      c_writeback_decompressed : cover (watch_out && out_decompressed_reg);
    end
`elsif WRITEBACK_BOUND
    if (rst_n && started_reg && drain) a_dcmp_pass : assert (pass_reg <= PASS_LIMIT);
`else
    if (rst_n && started_reg) begin
      a_writeback_once : assert (!(watch_out && watch_held_reg == 0));
      a_watch_count : assert (watch_held_reg == watch_count);
      a_credit_count : assert (held_reg[0] == valid_count[0] && held_reg[1] == valid_count[1]);
      a_stages_fresh : assert (stages_fresh);
      a_stages_apart : assert (stages_apart);
      a_out_line : assert (!dut.aw_valid_reg || dut.out_line_reg == dut.line_reg[out_slot]);
      a_sent_issued : assert (sent_issued);
      a_open_sent : assert (open_sent);
      a_b_sent : assert (b_sent);
      a_picks_ready : assert (picks_ready);
    end
`endif
  end

endmodule
