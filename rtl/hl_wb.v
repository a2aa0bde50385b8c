`include "hl_defs.vh"

module hl_wb #(
    parameter MASTER_ID  = 0,
    parameter VB_ENTRIES = 16,
    parameter NUM_MSHRS  = 32
) (
    input wire clk,
    input wire rst_n,

    // two banks, local bank 0 in the low field
    input wire [1:0] mem_rd_valid,
    output wire [1:0] mem_rd_ready,
    input wire [2*`HL_LINE_ADDR_W-1:0] mem_rd_line_addr,
    input wire [2*`HL_MSHR_ID_W-1:0] mem_rd_mshr,
    output wire [1:0] mem_rsp_valid,
    output wire [`HL_MSHR_ID_W-1:0] mem_rsp_mshr,
    output wire [`HL_LINE_W-1:0] mem_rsp_data,
    output wire mem_rsp_error,

    // up to four victims of one fill per bank, data later in the same order
    input wire [1:0] vic_alloc_valid,
    input wire [2*3-1:0] vic_alloc_count,
    input wire [2*`HL_LINES_PER_SB*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr,
    input wire [1:0] vic_data_valid,
    input wire [2*`HL_LINE_W-1:0] vic_data,
    input wire [1:0] vic_data_poison,
    input wire [2*`HL_CLASS_W-1:0] vic_data_class,

    input wire [1:0] wbq_valid,
    output wire [1:0] wbq_ready,
    input wire [2*`HL_LINE_ADDR_W-1:0] wbq_line_addr,
    input wire [2*`HL_LINE_W-1:0] wbq_data,
    input wire [1:0] wbq_poison,

    output wire [1:0] vb_release,
    output wire [1:0] ev_writeback,

    // slots holding a write-back without its B, and slots freed, local bank 0 in the low half
    output wire [2*VB_ENTRIES-1:0] wb_busy,
    output wire [2*VB_ENTRIES-1:0] wb_freed,

    // memory errors for the log
    output wire err_valid,
    output wire [`HL_ERR_TYPE_W-1:0] err_type,
    output wire [`HL_ADDR_W-1:0] err_addr,

    // AXI4 master
    output wire [`HL_M_ID_W-1:0] m_axi_awid,
    output wire [`HL_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`HL_M_DATA_W-1:0] m_axi_wdata,
    output wire [`HL_M_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wuser,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`HL_M_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`HL_M_ID_W-1:0] m_axi_arid,
    output wire [`HL_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`HL_M_ID_W-1:0] m_axi_rid,
    input wire [`HL_M_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready
);

  localparam unused_master_id = MASTER_ID;
  localparam ENTRY_W = (VB_ENTRIES > 1) ? $clog2(VB_ENTRIES) : 1;
  localparam ENTRIES = 2 * VB_ENTRIES;
  localparam MSHR_W = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1;
  localparam LINE_ADDR_W = `HL_LINE_ADDR_W;
  localparam VB_W = `HL_LINE_W + 1;
  localparam LINES = `HL_LINES_PER_SB;
  localparam FREE_W = $clog2(VB_ENTRIES + 1);
  localparam DCMP_TAG_W = 1 + ENTRY_W + 1;
  localparam ERR_DEPTH = 4;
  localparam ERR_CNT_W = $clog2(ERR_DEPTH + 1);
  localparam [ERR_CNT_W-1:0] ERR_LIMIT = ERR_DEPTH[ERR_CNT_W-1:0];
  localparam [7:0] AXI_LEN = 8'd0;
  localparam [2:0] AXI_SIZE = 3'd6;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'd0;
  localparam [`HL_OFFSET_W-1:0] LINE_OFFSET = {`HL_OFFSET_W{1'b0}};

  integer u;
  integer k;

  // victim-buffer entries, bank 0 first
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] loaded_reg;
  reg [ENTRIES-1:0] issued_reg;
  reg [ENTRIES-1:0] tail_reg;
  reg [ENTRIES-1:0] pred_valid_reg;
  reg [ENTRY_W-1:0] pred_reg[0:ENTRIES-1];
  reg [LINE_ADDR_W-1:0] line_reg[0:ENTRIES-1];

  // write response stage
  reg b_valid_reg;
  reg b_bank_reg;
  reg [ENTRY_W-1:0] b_entry_reg;

  // per-bank entry search, victims take the lowest free entries and a queued line the highest
  reg [ENTRY_W-1:0] alloc_id[0:2*LINES-1];
  reg [LINE_ADDR_W-1:0] alloc_line[0:2*LINES-1];
  reg [2*LINES-1:0] alloc;
  reg [2*LINES-1:0] vic_prior;
  reg [ENTRY_W-1:0] vic_prior_id[0:2*LINES-1];
  reg [ENTRY_W-1:0] wbq_id[0:1];
  reg [FREE_W-1:0] free_count[0:1];
  reg [FREE_W-1:0] found;
  reg [1:0] wbq_prior;
  reg [ENTRY_W-1:0] wbq_prior_id[0:1];
  reg [1:0] wbq_after_vic;
  reg [ENTRY_W-1:0] wbq_after_id[0:1];
  reg [1:0] held_read;
  reg [ENTRIES-1:0] eligible;
  reg [ENTRIES-1:0] freeing;
  reg [ENTRIES-1:0] comp_reg;
  reg dcmp_busy_reg;
  reg dcmp_done_reg;
  reg [ENTRIES-1:0] dcmp_turn;

  wire [1:0] wbq_fire = wbq_valid & wbq_ready;
  integer j;

  always @* begin
    for (u = 0; u < ENTRIES; u = u + 1) begin
      freeing[u] = b_valid_reg && {b_bank_reg, b_entry_reg} == u[ENTRY_W:0];
    end
    for (k = 0; k < 2; k = k + 1) begin
      wbq_id[k] = {ENTRY_W{1'b0}};
      wbq_prior_id[k] = {ENTRY_W{1'b0}};
      wbq_after_id[k] = {ENTRY_W{1'b0}};
      found = {FREE_W{1'b0}};
      wbq_prior[k] = 1'b0;
      wbq_after_vic[k] = 1'b0;
      held_read[k] = 1'b0;
      for (j = 0; j < LINES; j = j + 1) begin
        alloc_id[k*LINES+j] = {ENTRY_W{1'b0}};
        alloc_line[k*LINES+j] = vic_alloc_line_addr[(k*LINES+j)*LINE_ADDR_W+:LINE_ADDR_W];
        alloc[k*LINES+j] = vic_alloc_valid[k] && j < vic_alloc_count[k*3+:3];
        vic_prior[k*LINES+j] = 1'b0;
        vic_prior_id[k*LINES+j] = {ENTRY_W{1'b0}};
      end
      for (u = 0; u < VB_ENTRIES; u = u + 1) begin
        if (!valid_reg[k*VB_ENTRIES+u]) begin
          for (j = 0; j < LINES; j = j + 1) begin
            if (found == j[FREE_W-1:0]) alloc_id[k*LINES+j] = u[ENTRY_W-1:0];
          end
          found = found + 1'b1;
          wbq_id[k] = u[ENTRY_W-1:0];
        end

        // an entry freed in this cycle can no longer be waited on
        if (valid_reg[k*VB_ENTRIES+u] && tail_reg[k*VB_ENTRIES+u] && !freeing[k*VB_ENTRIES+u]) begin
          for (j = 0; j < LINES; j = j + 1) begin
            if (line_reg[k*VB_ENTRIES+u] == alloc_line[k*LINES+j]) begin
              vic_prior[k*LINES+j] = 1'b1;
              vic_prior_id[k*LINES+j] = u[ENTRY_W-1:0];
            end
          end
          if (line_reg[k*VB_ENTRIES+u] == wbq_line_addr[k*LINE_ADDR_W+:LINE_ADDR_W]) begin
            wbq_prior[k] = 1'b1;
            wbq_prior_id[k] = u[ENTRY_W-1:0];
          end
        end
        if (valid_reg[k*VB_ENTRIES+u] &&
            line_reg[k*VB_ENTRIES+u] == mem_rd_line_addr[k*LINE_ADDR_W+:LINE_ADDR_W])
          held_read[k] = 1'b1;
      end

      free_count[k] = found;

      // lines entering in this cycle hold reads as well, and a victim of the same cycle is
      // older than the queued line
      for (j = 0; j < LINES; j = j + 1) begin
        if (alloc[k*LINES+j] &&
            alloc_line[k*LINES+j] == mem_rd_line_addr[k*LINE_ADDR_W+:LINE_ADDR_W])
          held_read[k] = 1'b1;
        if (alloc[k*LINES+j] && alloc_line[k*LINES+j] == wbq_line_addr[k*LINE_ADDR_W+:LINE_ADDR_W])
        begin
          wbq_after_vic[k] = 1'b1;
          wbq_after_id[k]  = alloc_id[k*LINES+j];
        end
      end
    end

    // A compressed entry waits for its turn at the head of the decompressor queue and while the
    // decompressor works on another line. It may be picked once that line is done, so that it
    // can be issued in the cycle after the line leaves.
    for (u = 0; u < ENTRIES; u = u + 1)
    eligible[u] = valid_reg[u] && loaded_reg[u] && !issued_reg[u] && !pred_valid_reg[u]
        && !(comp_reg[u] && (dcmp_busy_reg && !dcmp_done_reg || !dcmp_turn[u]));
  end

  // a queued line entering in this cycle holds a read of it too
  wire [1:0] hazard;
  assign hazard[0] = held_read[0] || wbq_fire[0] && wbq_line_addr[0+:LINE_ADDR_W] ==
      mem_rd_line_addr[0+:LINE_ADDR_W];
  assign hazard[1] = held_read[1] || wbq_fire[1] && wbq_line_addr[LINE_ADDR_W+:LINE_ADDR_W] ==
      mem_rd_line_addr[LINE_ADDR_W+:LINE_ADDR_W];

  // victim data has no ready, so a queued line waits while victim data of its bank arrives
  assign wbq_ready[0] = rst_n && !vic_data_valid[0] && free_count[0] > {
    {(FREE_W - 3) {1'b0}}, vic_alloc_valid[0] ? vic_alloc_count[0+:3] : 3'd0
  };
  assign wbq_ready[1] = rst_n && !vic_data_valid[1] && free_count[1] > {
    {(FREE_W - 3) {1'b0}}, vic_alloc_valid[1] ? vic_alloc_count[3+:3] : 3'd0
  };

  // victim data in allocation order
  wire [ENTRY_W-1:0] data_id[0:1];
  wire [VB_W-1:0] vb_rdata[0:1];

  // compressed victims in the order of their data, bank 0 first within a cycle
  wire [1:0] data_comp;
  wire [1:0] dcmp_push = vic_data_valid & data_comp;
  wire dcmp_pop;
  wire [ENTRY_W:0] dcmp_head;
  wire dcmp_order_empty;
  wire [$clog2(ENTRIES+1)-1:0] unused_dcmp_count;
  wire unused_dcmp_overflow;

  assign data_comp[0] = vic_data_class[0+:`HL_CLASS_W] == `HL_CLASS_32 ||
      vic_data_class[0+:`HL_CLASS_W] == `HL_CLASS_16;
  assign data_comp[1] = vic_data_class[`HL_CLASS_W+:`HL_CLASS_W] == `HL_CLASS_32 ||
      vic_data_class[`HL_CLASS_W+:`HL_CLASS_W] == `HL_CLASS_16;

  hl_bank_mpq #(
      .WIDTH(ENTRY_W + 1),
      .DEPTH(ENTRIES),
      .PUSHES(2),
      .HEAD_REG(1)
  ) u_dcmp_order (
      .clk(clk),
      .rst_n(rst_n),
      .push(dcmp_push),
      .push_data({1'b1, data_id[1], 1'b0, data_id[0]}),
      .pop(dcmp_pop),
      .head(dcmp_head),
      .empty(dcmp_order_empty),
      .count(unused_dcmp_count),
      .overflow(unused_dcmp_overflow)
  );

  always @* begin
    for (u = 0; u < ENTRIES; u = u + 1)
    dcmp_turn[u] = !dcmp_order_empty && dcmp_head == u[ENTRY_W:0];
  end

  // write issue
  // The entry choice loads one pick register per bank a cycle ahead of the issue. A pick is
  // usable unless it is compressed while the decompressor is busy, and that flag is registered
  // from the next-cycle values, so the busy register does not reach the issue.
  wire [1:0] pick_comp;
  wire [ENTRY_W-1:0] pick[0:1];
  wire [1:0] usable;
  wire dcmp_busy_next;
  wire [1:0] bank_grant;
  wire [VB_ENTRIES-1:0] entry_grant[0:1];
  reg [ENTRY_W-1:0] pick_entry[0:1];
  wire [1:0] taken;
  wire [1:0] keep;
  wire select;
  wire select_bank = bank_grant[1];
  wire unused_grant = bank_grant[0];
  wire [ENTRY_W-1:0] select_entry = pick[select_bank];
  wire select_comp = pick_comp[select_bank];

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_bank
      wire unused_empty;
      wire unused_overflow;
      wire [$clog2(VB_ENTRIES+1)-1:0] order_count;

      hl_bank_mpq #(
          .WIDTH (ENTRY_W),
          .DEPTH (VB_ENTRIES),
          .PUSHES(LINES)
      ) u_order (
          .clk(clk),
          .rst_n(rst_n),
          .push(alloc[g*LINES+:LINES]),
          .push_data({
            alloc_id[g*LINES+3], alloc_id[g*LINES+2], alloc_id[g*LINES+1], alloc_id[g*LINES]
          }),
          .pop(vic_data_valid[g]),
          .head(data_id[g]),
          .empty(unused_empty),
          .count(order_count),
          .overflow(unused_overflow)
      );

      hl_ram_1r1w #(
          .DEPTH(VB_ENTRIES),
          .WIDTH(VB_W)
      ) u_data (
          .clk(clk),
          .rd_en(select && select_bank == g),
          .rd_addr(select_entry),
          .rd_data(vb_rdata[g]),
          .wr_en(vic_data_valid[g] || wbq_fire[g]),
          .wr_addr(vic_data_valid[g] ? data_id[g] : wbq_id[g]),
          .wr_data(vic_data_valid[g] ? {vic_data_poison[g], vic_data[g*`HL_LINE_W+:`HL_LINE_W]} :
                                       {wbq_poison[g], wbq_data[g*`HL_LINE_W+:`HL_LINE_W]}),
          .sleep(1'b0)
      );

      reg pick_valid_reg;
      reg pick_comp_reg;
      reg usable_reg;
      reg [ENTRY_W-1:0] pick_reg;

      // the entry in the pick register may be issued now, so the choice leaves it out
      wire [VB_ENTRIES-1:0] picked = {{(VB_ENTRIES - 1) {1'b0}}, pick_valid_reg} << pick_reg;

      // A compressed victim whose data arrives now may be picked at once when the decompressor
      // queue is empty and no victim of bank 0 enters it in the same cycle, because it is then
      // the next head.
      wire arriving_comp = data_comp[g];
      wire arriving_turn = dcmp_order_empty && (g == 0 || !dcmp_push[0]);
      wire arriving_ok = vic_data_valid[g] && valid_reg[g*VB_ENTRIES+data_id[g]]
          && !issued_reg[g*VB_ENTRIES+data_id[g]] && !pred_valid_reg[g*VB_ENTRIES+data_id[g]]
          && !(arriving_comp && (dcmp_busy_reg && !dcmp_done_reg || !arriving_turn));
      reg [VB_ENTRIES-1:0] arriving;
      reg [VB_ENTRIES-1:0] comp_now;
      integer e;
      always @* begin
        for (e = 0; e < VB_ENTRIES; e = e + 1) begin
          arriving[e] = arriving_ok && data_id[g] == e[ENTRY_W-1:0];
          comp_now[e] = arriving[e] ? arriving_comp : comp_reg[g*VB_ENTRIES+e];
        end
      end
      wire [VB_ENTRIES-1:0] choice = (eligible[g*VB_ENTRIES+:VB_ENTRIES] | arriving) & ~picked;

      // The head of the decompressor queue takes the pick ahead of the round robin, which then
      // holds its place, so that each compressed line waits for at most one pick of its bank.
      wire head_first = |(choice & comp_now);
      wire [ENTRY_W-1:0] head_entry = arriving_ok && arriving_comp ? data_id[g] :
          dcmp_head[ENTRY_W-1:0];

      hl_arb_rr #(
          .N(VB_ENTRIES)
      ) u_entry_arb (
          .clk(clk),
          .rst_n(rst_n),
          .request(choice & ~comp_now),
          .advance(!keep[g] && !head_first),
          .grant(entry_grant[g])
      );

      assign taken[g] = select && select_bank == g;
      assign keep[g] = pick_valid_reg && !taken[g]
          && !(pick_comp_reg && dcmp_busy_reg && !dcmp_done_reg);

      wire pick_valid_next = keep[g] ? pick_valid_reg : |choice;
      wire pick_comp_next = keep[g] ? pick_comp_reg : head_first;

      always @(posedge clk) begin
        if (!rst_n) begin
          pick_valid_reg <= 1'b0;
          pick_comp_reg <= 1'b0;
          usable_reg <= 1'b0;
          pick_reg <= {ENTRY_W{1'b0}};
        end else begin
          pick_valid_reg <= pick_valid_next;
          pick_comp_reg <= pick_comp_next;
          usable_reg <= pick_valid_next && !(pick_comp_next && dcmp_busy_next);
          if (!keep[g]) pick_reg <= head_first ? head_entry : pick_entry[g];
        end
      end

      assign usable[g] = usable_reg;
      assign pick_comp[g] = pick_comp_reg;
      assign pick[g] = pick_reg;
      wire unused_order = ^{order_count, unused_empty, unused_overflow};
    end
  endgenerate

  always @* begin
    for (k = 0; k < 2; k = k + 1) begin
      pick_entry[k] = {ENTRY_W{1'b0}};
      for (u = 0; u < VB_ENTRIES; u = u + 1) if (entry_grant[k][u]) pick_entry[k] = u[ENTRY_W-1:0];
    end
  end

  hl_arb_rr #(
      .N(2)
  ) u_bank_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(usable),
      .advance(select),
      .grant(bank_grant)
  );

  // output stages: read data arrives a cycle after the select and waits in the hold
  // register while AW or W is stalled; a compressed line goes through the decompressor
  // instead and waits in its own register, which drains first
  reg read_valid_reg;
  reg read_comp_reg;
  reg read_bank_reg;
  reg [ENTRY_W-1:0] read_entry_reg;
  reg hold_valid_reg;
  reg hold_bank_reg;
  reg [ENTRY_W-1:0] hold_entry_reg;
  reg [VB_W-1:0] hold_data_reg;
  reg dcmp_bank_reg;
  reg [ENTRY_W-1:0] dcmp_entry_reg;
  reg [VB_W-1:0] dcmp_data_reg;
  reg aw_valid_reg;
  reg w_valid_reg;
  reg out_bank_reg;
  reg [ENTRY_W-1:0] out_entry_reg;
  reg [LINE_ADDR_W-1:0] out_line_reg;
  reg [VB_W-1:0] out_data_reg;

  wire out_busy = aw_valid_reg || w_valid_reg;
  wire out_free = (!aw_valid_reg || m_axi_awready) && (!w_valid_reg || m_axi_wready);
  wire out_done = out_busy && out_free;
  wire read_raw = read_valid_reg && !read_comp_reg;
  wire [1:0] pending = {1'b0, read_raw} + {1'b0, hold_valid_reg};
  wire dcmp_slot = out_free && dcmp_done_reg;
  assign dcmp_busy_next = select && select_comp || dcmp_busy_reg && !dcmp_slot;
  assign dcmp_pop = select && select_comp;
  wire drain_slot = out_free && !dcmp_done_reg && pending != 2'd0;
  assign select = |usable && (pending == 2'd0 || (drain_slot && pending == 2'd1));

  wire [VB_W-1:0] read_data = vb_rdata[read_bank_reg];
  wire next_bank = hold_valid_reg ? hold_bank_reg : read_bank_reg;
  wire [ENTRY_W-1:0] next_entry = hold_valid_reg ? hold_entry_reg : read_entry_reg;

  wire dcmp_out_valid;
  wire [`HL_LINE_W-1:0] dcmp_out_line;
  wire [DCMP_TAG_W-1:0] dcmp_out_tag;

  hl_dcmp #(
      .TAG_W(DCMP_TAG_W)
  ) u_dcmp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_valid_reg && read_comp_reg),
      .in_payload(read_data[0+:2*`HL_MACRO_DATA_W]),
      .in_tag({read_bank_reg, read_entry_reg, read_data[`HL_LINE_W]}),
      .out_valid(dcmp_out_valid),
      .out_line(dcmp_out_line),
      .out_tag(dcmp_out_tag)
  );

  wire unused_read_data = ^read_data[`HL_LINE_W-1:2*`HL_MACRO_DATA_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      read_comp_reg <= 1'b0;
      hold_valid_reg <= 1'b0;
      dcmp_done_reg <= 1'b0;
      dcmp_busy_reg <= 1'b0;
      aw_valid_reg <= 1'b0;
      w_valid_reg <= 1'b0;
      read_bank_reg <= 1'b0;
      hold_bank_reg <= 1'b0;
      out_bank_reg <= 1'b0;
    end else begin
      read_valid_reg <= select;
      if (select) begin
        read_bank_reg  <= select_bank;
        read_entry_reg <= select_entry;
        read_comp_reg  <= select_comp;
      end

      dcmp_busy_reg <= dcmp_busy_next;

      if (dcmp_out_valid) begin
        dcmp_done_reg <= 1'b1;
        {dcmp_bank_reg, dcmp_entry_reg} <= dcmp_out_tag[DCMP_TAG_W-1:1];
        dcmp_data_reg <= {dcmp_out_tag[0], dcmp_out_line};
      end else if (dcmp_slot) begin
        dcmp_done_reg <= 1'b0;
      end

      if (m_axi_awready) aw_valid_reg <= 1'b0;
      if (m_axi_wready) w_valid_reg <= 1'b0;

      if (dcmp_slot) begin
        aw_valid_reg  <= 1'b1;
        w_valid_reg   <= 1'b1;
        out_bank_reg  <= dcmp_bank_reg;
        out_entry_reg <= dcmp_entry_reg;
        out_line_reg  <= line_reg[{dcmp_bank_reg, dcmp_entry_reg}];
        out_data_reg  <= dcmp_data_reg;
      end else if (drain_slot) begin
        aw_valid_reg  <= 1'b1;
        w_valid_reg   <= 1'b1;
        out_bank_reg  <= next_bank;
        out_entry_reg <= next_entry;
        out_line_reg  <= line_reg[{next_bank, next_entry}];
        out_data_reg  <= hold_valid_reg ? hold_data_reg : read_data;
      end

      if (drain_slot) hold_valid_reg <= hold_valid_reg && read_raw;
      else if (read_raw) hold_valid_reg <= 1'b1;
      if (read_raw && (hold_valid_reg || !drain_slot)) begin
        hold_bank_reg  <= read_bank_reg;
        hold_entry_reg <= read_entry_reg;
        hold_data_reg  <= read_data;
      end
    end
  end

  assign m_axi_awid = {1'b1, out_bank_reg, {(6 - ENTRY_W) {1'b0}}, out_entry_reg};
  assign m_axi_awaddr = {out_line_reg, LINE_OFFSET};
  assign m_axi_awlen = AXI_LEN;
  assign m_axi_awsize = AXI_SIZE;
  assign m_axi_awburst = `HL_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot = AXI_PROT;
  assign m_axi_awvalid = rst_n && aw_valid_reg;
  assign m_axi_wdata = out_data_reg[`HL_LINE_W-1:0];
  assign m_axi_wstrb = {`HL_M_STRB_W{1'b1}};
  assign m_axi_wuser = out_data_reg[`HL_LINE_W];
  assign m_axi_wlast = 1'b1;
  assign m_axi_wvalid = rst_n && w_valid_reg;

  // write responses
  reg b_error_reg;
  reg [1:0] release_reg;
  reg [1:0] writeback_reg;
  wire [ERR_CNT_W-1:0] write_err_count;
  wire [ERR_CNT_W-1:0] read_err_count;
  wire [`HL_M_ID_W-1:0] unused_bid = m_axi_bid;
  wire unused_bresp = m_axi_bresp[0];

  assign m_axi_bready = rst_n && ({1'b0, write_err_count} + {{ERR_CNT_W{1'b0}}, b_valid_reg && b_error_reg} <
                                  {1'b0, ERR_LIMIT});

  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire [ENTRY_W:0] b_slot = {b_bank_reg, b_entry_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg   <= 1'b0;
      release_reg   <= 2'b00;
      writeback_reg <= 2'b00;
    end else begin
      b_valid_reg <= b_fire;
      if (b_fire) begin
        b_bank_reg  <= m_axi_bid[6];
        b_entry_reg <= m_axi_bid[ENTRY_W-1:0];
        b_error_reg <= m_axi_bresp[1];
      end
      release_reg   <= {b_valid_reg && b_bank_reg, b_valid_reg && !b_bank_reg};
      writeback_reg <= {out_done && out_bank_reg, out_done && !out_bank_reg};
    end
  end

  assign vb_release   = release_reg;
  assign ev_writeback = writeback_reg;

  // write-back tracking for maintenance commands
  reg [ENTRIES-1:0] freed_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      freed_reg <= {ENTRIES{1'b0}};
    end else begin
      freed_reg <= freeing;
    end
  end

  assign wb_busy  = valid_reg;
  assign wb_freed = freed_reg;

  // entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      loaded_reg <= {ENTRIES{1'b0}};
      issued_reg <= {ENTRIES{1'b0}};
      tail_reg <= {ENTRIES{1'b0}};
      pred_valid_reg <= {ENTRIES{1'b0}};
      comp_reg <= {ENTRIES{1'b0}};
    end else begin
      if (b_valid_reg) begin
        valid_reg[b_slot] <= 1'b0;
        tail_reg[b_slot]  <= 1'b0;
        for (k = 0; k < 2; k = k + 1) begin
          for (u = 0; u < VB_ENTRIES; u = u + 1) begin
            if (b_bank_reg == k[0] && pred_reg[k*VB_ENTRIES+u] == b_entry_reg)
              pred_valid_reg[k*VB_ENTRIES+u] <= 1'b0;
          end
        end
      end

      if (select) issued_reg[{select_bank, select_entry}] <= 1'b1;

      for (k = 0; k < 2; k = k + 1) begin
        for (j = 0; j < LINES; j = j + 1) begin
          if (alloc[k*LINES+j]) begin
            valid_reg[{k[0], alloc_id[k*LINES+j]}] <= 1'b1;
            loaded_reg[{k[0], alloc_id[k*LINES+j]}] <= 1'b0;
            issued_reg[{k[0], alloc_id[k*LINES+j]}] <= 1'b0;
            tail_reg[{
              k[0], alloc_id[k*LINES+j]
            }] <= !(wbq_fire[k] && wbq_after_vic[k] && wbq_after_id[k] == alloc_id[k*LINES+j]);
            pred_valid_reg[{k[0], alloc_id[k*LINES+j]}] <= vic_prior[k*LINES+j];
            pred_reg[{k[0], alloc_id[k*LINES+j]}] <= vic_prior_id[k*LINES+j];
            if (vic_prior[k*LINES+j]) tail_reg[{k[0], vic_prior_id[k*LINES+j]}] <= 1'b0;
          end
        end
        if (vic_data_valid[k]) begin
          loaded_reg[{k[0], data_id[k]}] <= 1'b1;
          comp_reg[{k[0], data_id[k]}]   <= data_comp[k];
        end
        if (wbq_fire[k]) begin
          valid_reg[{k[0], wbq_id[k]}]  <= 1'b1;
          loaded_reg[{k[0], wbq_id[k]}] <= 1'b1;
          comp_reg[{k[0], wbq_id[k]}]   <= 1'b0;
          issued_reg[{k[0], wbq_id[k]}] <= 1'b0;
          tail_reg[{k[0], wbq_id[k]}]   <= 1'b1;
          if (wbq_after_vic[k]) begin
            pred_valid_reg[{k[0], wbq_id[k]}] <= 1'b1;
            pred_reg[{k[0], wbq_id[k]}] <= wbq_after_id[k];
          end else begin
            pred_valid_reg[{k[0], wbq_id[k]}] <= wbq_prior[k];
            pred_reg[{k[0], wbq_id[k]}] <= wbq_prior_id[k];
            if (wbq_prior[k]) tail_reg[{k[0], wbq_prior_id[k]}] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < 2; k = k + 1) begin
      for (j = 0; j < LINES; j = j + 1) begin
        if (alloc[k*LINES+j]) line_reg[{k[0], alloc_id[k*LINES+j]}] <= alloc_line[k*LINES+j];
      end
      if (wbq_fire[k]) line_reg[{k[0], wbq_id[k]}] <= wbq_line_addr[k*LINE_ADDR_W+:LINE_ADDR_W];
    end
  end

  // memory reads
  wire [1:0] read_request = mem_rd_valid & ~hazard;
  wire [1:0] read_grant;
  reg ar_valid_reg;
  reg [`HL_M_ID_W-1:0] ar_id_reg;
  reg [LINE_ADDR_W-1:0] ar_line_reg;
  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire read_take = ar_free && |read_request;
  wire read_bank = read_grant[1];
  wire [LINE_ADDR_W-1:0] read_line = mem_rd_line_addr[read_bank*LINE_ADDR_W+:LINE_ADDR_W];
  wire [`HL_MSHR_ID_W-1:0] read_mshr = mem_rd_mshr[read_bank*`HL_MSHR_ID_W+:`HL_MSHR_ID_W];

  hl_arb_rr #(
      .N(2)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(read_request),
      .advance(read_take),
      .grant(read_grant)
  );

  assign mem_rd_ready = {2{rst_n && ar_free}} & read_grant & ~hazard;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else begin
      if (m_axi_arready) ar_valid_reg <= 1'b0;
      if (read_take) begin
        ar_valid_reg <= 1'b1;
        ar_id_reg <= {1'b0, read_bank, read_mshr};
        ar_line_reg <= read_line;
      end
    end
  end

  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = {ar_line_reg, LINE_OFFSET};
  assign m_axi_arlen = AXI_LEN;
  assign m_axi_arsize = AXI_SIZE;
  assign m_axi_arburst = `HL_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot = AXI_PROT;
  assign m_axi_arvalid = rst_n && ar_valid_reg;

  // read data, routed by ID
  reg r_valid_reg;
  reg r_bank_reg;
  reg [`HL_MSHR_ID_W-1:0] r_mshr_reg;
  reg [`HL_LINE_W-1:0] r_data_reg;
  reg r_error_reg;
  wire [LINE_ADDR_W-1:0] r_line;
  wire unused_rlast = m_axi_rlast;
  wire unused_rresp = m_axi_rresp[0];
  wire unused_rid = m_axi_rid[7];

  assign m_axi_rready = rst_n && ({1'b0, read_err_count} + {{ERR_CNT_W{1'b0}}, r_valid_reg && r_error_reg} <
                                  {1'b0, ERR_LIMIT});

  wire r_fire = m_axi_rvalid && m_axi_rready;

  // read addresses, kept for the error log
  hl_ram_1r1w #(
      .DEPTH(2 * NUM_MSHRS),
      .WIDTH(LINE_ADDR_W)
  ) u_read_addr (
      .clk(clk),
      .rd_en(r_fire),
      .rd_addr({m_axi_rid[6], m_axi_rid[MSHR_W-1:0]}),
      .rd_data(r_line),
      .wr_en(read_take),
      .wr_addr({read_bank, read_mshr[MSHR_W-1:0]}),
      .wr_data(read_line),
      .sleep(1'b0)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= r_fire;
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      r_bank_reg  <= m_axi_rid[6];
      r_mshr_reg  <= m_axi_rid[`HL_MSHR_ID_W-1:0];
      r_data_reg  <= m_axi_rdata;
      r_error_reg <= m_axi_rresp[1];
    end
  end

  assign mem_rsp_valid = {r_valid_reg && r_bank_reg, r_valid_reg && !r_bank_reg};
  assign mem_rsp_mshr  = r_mshr_reg;
  assign mem_rsp_data  = r_data_reg;
  assign mem_rsp_error = r_error_reg;

  // error log queues, one per channel so that coinciding errors are both kept
  wire [`HL_ADDR_W-1:0] read_err_addr;
  wire [`HL_ADDR_W-1:0] write_err_addr;
  wire read_err_empty;
  wire unused_read_full;
  wire unused_write_full;
  wire write_err_empty;
  wire [1:0] err_grant;
  wire err_pop_read = err_grant[0];
  wire err_pop_write = err_grant[1];

  hl_fifo #(
      .WIDTH(`HL_ADDR_W),
      .DEPTH(ERR_DEPTH)
  ) u_read_err (
      .clk(clk),
      .rst_n(rst_n),
      .push(r_valid_reg && r_error_reg),
      .push_data({r_line, LINE_OFFSET}),
      .pop(err_pop_read),
      .pop_data(read_err_addr),
      .full(unused_read_full),
      .empty(read_err_empty),
      .count(read_err_count)
  );

  hl_fifo #(
      .WIDTH(`HL_ADDR_W),
      .DEPTH(ERR_DEPTH)
  ) u_write_err (
      .clk(clk),
      .rst_n(rst_n),
      .push(b_valid_reg && b_error_reg),
      .push_data({line_reg[b_slot], LINE_OFFSET}),
      .pop(err_pop_write),
      .pop_data(write_err_addr),
      .full(unused_write_full),
      .empty(write_err_empty),
      .count(write_err_count)
  );

  hl_arb_rr #(
      .N(2)
  ) u_err_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request({!write_err_empty, !read_err_empty}),
      .advance(1'b1),
      .grant(err_grant)
  );

  assign err_valid = !read_err_empty || !write_err_empty;
  assign err_type  = err_pop_write ? `HL_ERR_MEM_WRITE : `HL_ERR_MEM_READ;
  assign err_addr  = err_pop_write ? write_err_addr : read_err_addr;

endmodule
