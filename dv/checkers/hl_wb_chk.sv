`include "hl_defs.vh"

module hl_wb_chk #(
    parameter VB_ENTRIES = 16,
    parameter ENTRY_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] mem_rd_valid,
    input logic [1:0] mem_rd_ready,
    input logic [2*`HL_LINE_ADDR_W-1:0] mem_rd_line_addr,
    input logic [1:0] vic_alloc_valid,
    input logic [2*3-1:0] vic_alloc_count,
    input logic [2*`HL_LINES_PER_SB*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr,
    input logic [1:0] vic_data_valid,
    input logic [1:0] wbq_valid,
    input logic [1:0] wbq_ready,
    input logic [2*`HL_LINE_ADDR_W-1:0] wbq_line_addr,
    input logic [1:0] vb_release,
    input logic [1:0] ev_writeback,
    input logic [1:0] mem_rsp_valid,
    input logic err_valid,

    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`HL_M_ID_W-1:0] m_axi_awid,
    input logic [`HL_ADDR_W-1:0] m_axi_awaddr,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [`HL_M_DATA_W-1:0] m_axi_wdata,
    input logic m_axi_wuser,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [`HL_M_ID_W-1:0] m_axi_bid,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [`HL_M_ID_W-1:0] m_axi_arid,
    input logic [`HL_ADDR_W-1:0] m_axi_araddr,
    input logic m_axi_rready,

    input logic [2*VB_ENTRIES-1:0] wb_busy,
    input logic [2*VB_ENTRIES-1:0] wb_freed,

    input logic [2*VB_ENTRIES-1:0] valid,
    input logic [2*VB_ENTRIES-1:0] issued,
    input logic [`HL_LINE_ADDR_W-1:0] line[2*VB_ENTRIES],
    input logic select,
    input logic select_bank,
    input logic [ENTRY_W-1:0] select_entry,
    input logic b_valid,
    input logic b_bank,
    input logic [ENTRY_W-1:0] b_entry,
    input logic read_valid,
    input logic read_comp,
    input logic read_bank,
    input logic [ENTRY_W-1:0] read_entry,
    input logic hold_valid,
    input logic hold_bank,
    input logic [ENTRY_W-1:0] hold_entry,
    input logic dcmp_out_valid,
    input logic [ENTRY_W:0] dcmp_out_slot,
    input logic dcmp_done,
    input logic dcmp_bank,
    input logic [ENTRY_W-1:0] dcmp_entry,
    input logic dcmp_busy,
    input logic select_comp,
    input logic [2*VB_ENTRIES-1:0] comp,
    input logic [2*VB_ENTRIES-1:0] eligible,
    input logic [1:0] usable,
    input logic [1:0] pick_valid,
    input logic [1:0] pick_comp,
    input logic [ENTRY_W-1:0] pick[2],
    input logic [2*VB_ENTRIES-1:0] loaded,
    input logic [2*VB_ENTRIES-1:0] pred_valid,
    input logic [ENTRY_W:0] dcmp_head,
    input logic dcmp_order_empty
);

  localparam ENTRIES = 2 * VB_ENTRIES;

  // hazard: no read of a line with a write-back awaiting B
  logic [1:0] read_hazard;
  logic order_broken;
  logic [ENTRY_W:0] select_slot;
  logic [ENTRY_W:0] bid_slot;

  assign select_slot = {select_bank, select_entry};
  assign bid_slot = {m_axi_bid[6], m_axi_bid[ENTRY_W-1:0]};

  always_comb begin
    read_hazard  = 2'b00;
    order_broken = 1'b0;
    for (int b = 0; b < 2; b++)
    for (int e = 0; e < VB_ENTRIES; e++)
    if (valid[b*VB_ENTRIES+e] &&
            line[b*VB_ENTRIES+e] == mem_rd_line_addr[b*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W])
      read_hazard[b] = 1'b1;
    for (int u = 0; u < ENTRIES; u++)
    if (select && u != int'(select_slot) && valid[u] && issued[u] && line[u] == line[select_slot])
      order_broken = 1'b1;
  end

  a_read_after_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(mem_rd_valid & mem_rd_ready & read_hazard)))
  else $error("read issued while its line awaits a write-back B");

  a_writeback_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_broken)
  else $error("write-back issued before the earlier one of its line has its B");

  // pick registers
  logic [1:0] pick_stale;
  always_comb begin
    for (int b = 0; b < 2; b++)
    pick_stale[b] = pick_valid[b] && (pick_comp[b] != comp[b*VB_ENTRIES+int'(pick[b])] ||
                                      !(eligible[b*VB_ENTRIES+int'(pick[b])] ||
                                        pick_comp[b] && dcmp_busy));
  end

  a_pick_current :
  assert property (@(posedge clk) disable iff (!rst_n) pick_stale == 2'b00)
  else $error("a pick register holds an entry that may not leave");

  a_pick_usable :
  assert property (@(posedge clk) disable iff (!rst_n)
    usable == (pick_valid & ~(pick_comp & {2{dcmp_busy}})))
  else $error("registered usable flag differs from the pick registers");

  a_one_compressed_line :
  assert property (@(posedge clk) disable iff (!rst_n) select && select_comp |-> !dcmp_busy)
  else $error("compressed victim issued while the decompressor is busy");

  // decompressor order and wait
  // A wait is timed only while the master port has taken every AW and W at once and no head of
  // the queue has waited for an older write of its line, because the bound holds only then.
  localparam int DCMP_WAIT_LIMIT = 30 * VB_ENTRIES - 11;
  logic [2*VB_ENTRIES-1:0] loaded_last;
  longint unsigned cycle;
  longint unsigned arrival_reg[ENTRIES];
  longint unsigned arrival[ENTRIES];
  int dcmp_wait_reg[ENTRIES];
  int dcmp_wait[ENTRIES];
  logic [ENTRIES-1:0] wait_clean_reg;
  logic [ENTRIES-1:0] wait_clean;
  logic [ENTRIES-1:0] arriving;
  logic [ENTRIES-1:0] comp_waiting;
  logic dcmp_overtaken;
  logic port_stall;
  logic head_held;

  assign port_stall = m_axi_awvalid && !m_axi_awready || m_axi_wvalid && !m_axi_wready;
  assign head_held  = !dcmp_order_empty && pred_valid[dcmp_head];

  // a victim may be issued in the cycle in which its loaded bit rises
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      arriving[e] = loaded[e] && !loaded_last[e];
      arrival[e] = arriving[e] ? 2 * cycle + longint'(e / VB_ENTRIES) : arrival_reg[e];
      dcmp_wait[e] = arriving[e] ? 0 : dcmp_wait_reg[e];
      wait_clean[e] = arriving[e] || wait_clean_reg[e];
    end
  end

  always_comb begin
    dcmp_overtaken = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      comp_waiting[e] = valid[e] && loaded[e] && comp[e] && !issued[e];
      if (select && select_comp && e != int'(select_slot) && comp_waiting[e] &&
          arrival[e] < arrival[select_slot])
        dcmp_overtaken = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      loaded_last <= '0;
      wait_clean_reg <= '0;
    end else begin
      cycle <= cycle + 1;
      loaded_last <= loaded;
      for (int e = 0; e < ENTRIES; e++) begin
        arrival_reg[e] <= arrival[e];
        dcmp_wait_reg[e] <= comp_waiting[e] ? dcmp_wait[e] + 1 : dcmp_wait[e];
        wait_clean_reg[e] <= wait_clean[e] && !(comp_waiting[e] && (port_stall || head_held));
      end
    end
  end

  int dcmp_issued;
  int dcmp_timed;
  int dcmp_wait_max;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dcmp_issued <= 0;
      dcmp_timed <= 0;
      dcmp_wait_max <= 0;
    end else if (select && select_comp) begin
      dcmp_issued <= dcmp_issued + 1;
      if (wait_clean[select_slot]) begin
        dcmp_timed <= dcmp_timed + 1;
        if (dcmp_wait[select_slot] > dcmp_wait_max) dcmp_wait_max <= dcmp_wait[select_slot];
      end
    end
  end

  final
    if (dcmp_issued > 0)
      $display(
          "decompressor wait %m: %0d compressed victims, %0d timed, at most %0d of %0d cycles",
          dcmp_issued,
          dcmp_timed,
          dcmp_wait_max,
          DCMP_WAIT_LIMIT
      );

  a_dcmp_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    select && select_comp |-> !dcmp_order_empty && dcmp_head == select_slot)
  else $error("compressed victim issued that is not the head of the decompressor queue");

  a_dcmp_order :
  assert property (@(posedge clk) disable iff (!rst_n) !dcmp_overtaken)
  else $error("compressed victim issued ahead of one whose data arrived earlier");

  a_dcmp_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    select && select_comp && wait_clean[select_slot] |-> dcmp_wait[select_slot] <= DCMP_WAIT_LIMIT)
  else $error("compressed victim waited %0d cycles for the decompressor", dcmp_wait[select_slot]);

  // lines with a write on the master port awaiting its B, by write ID
  logic [ENTRIES-1:0] write_open;
  logic [`HL_LINE_ADDR_W-1:0] write_line[ENTRIES];
  logic line_open;
  logic [ENTRY_W:0] aw_slot;

  assign aw_slot = {m_axi_awid[6], m_axi_awid[ENTRY_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= '0;
    end else begin
      if (m_axi_bvalid && m_axi_bready) write_open[bid_slot] <= 1'b0;
      if (m_axi_awvalid && m_axi_awready) begin
        write_open[aw_slot] <= 1'b1;
        write_line[aw_slot] <= m_axi_awaddr[`HL_ADDR_W-1:`HL_OFFSET_W];
      end
    end
  end

  always_comb begin
    line_open = 1'b0;
    for (int u = 0; u < ENTRIES; u++)
    if (write_open[u] && write_line[u] == m_axi_awaddr[`HL_ADDR_W-1:`HL_OFFSET_W]) line_open = 1'b1;
  end

  a_one_write_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !line_open)
  else $error("second write-back of a line on the master port before the B of the first");

  // every entry is freed exactly once
  a_b_for_issued_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && m_axi_bready |-> m_axi_bid[7] && valid[bid_slot] && issued[bid_slot] &&
        !(b_valid && {b_bank, b_entry} == bid_slot))
  else $error("B response for an entry not awaiting one");

  // every line taken in as a victim or a queued line leaves by one write on the master port
  int waiting[logic [`HL_LINE_ADDR_W-1:0]];
  int waiting_total;
  logic [`HL_LINE_ADDR_W-1:0] aw_line;
  logic writeback_spare;

  assign aw_line = m_axi_awaddr[`HL_ADDR_W-1:`HL_OFFSET_W];

  always_comb begin
    writeback_spare = m_axi_awvalid && m_axi_awready &&
        !(waiting.exists(aw_line) && waiting[aw_line] > 0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
      waiting_total <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready && !writeback_spare) waiting[aw_line]--;
      for (int b = 0; b < 2; b++) begin
        if (wbq_valid[b] && wbq_ready[b])
          waiting[wbq_line_addr[b*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W]]++;
        for (int l = 0; l < `HL_LINES_PER_SB; l++) begin
          if (vic_alloc_valid[b] && l < int'(vic_alloc_count[b*3+:3]))
            waiting[vic_alloc_line_addr[(b*`HL_LINES_PER_SB+l)*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W]]++;
        end
      end
      waiting_total <= waiting_total - int'(m_axi_awvalid && m_axi_awready && !writeback_spare) +
          int'(wbq_valid[0] && wbq_ready[0]) + int'(wbq_valid[1] && wbq_ready[1]) +
          (vic_alloc_valid[0] ? int'(vic_alloc_count[0+:3]) : 0) +
          (vic_alloc_valid[1] ? int'(vic_alloc_count[3+:3]) : 0);
    end
  end

  a_writeback_once :
  assert property (@(posedge clk) disable iff (!rst_n) !writeback_spare)
  else $error("write-back of a line that no victim or queued line is waiting for");


  // invariants that close the induction of a_writeback_once in dv/formal

  // entries whose AW has left, until they are freed
  logic [ENTRIES-1:0] sent;
  always_ff @(posedge clk) begin
    if (!rst_n) sent <= '0;
    else
      for (int e = 0; e < ENTRIES; e++)
      sent[e] <= valid[e] && (sent[e] || m_axi_awvalid && m_axi_awready && int'(aw_slot) == e);
  end

  // the one compressed line between the read stage and the decompressor output
  logic in_dcmp;
  logic [ENTRY_W:0] in_dcmp_slot;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_dcmp <= 1'b0;
    end else begin
      if (dcmp_out_valid) in_dcmp <= 1'b0;
      if (read_valid && read_comp) begin
        in_dcmp <= 1'b1;
        in_dcmp_slot <= {read_bank, read_entry};
      end
    end
  end

  a_dcmp_single :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && read_comp |-> !in_dcmp)
  else $error("second compressed victim entered the decompressor");

  a_dcmp_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      dcmp_out_valid |-> in_dcmp && dcmp_out_slot == in_dcmp_slot)
  else $error("decompressor returned an entry it was not given");

  localparam STAGES = 5;
  logic [STAGES-1:0] stage_on;
  logic [ENTRY_W:0] stage_slot[STAGES];
  logic stages_fresh;
  logic stages_apart;
  logic sent_issued;
  logic open_sent;
  logic waiting_match;
  int unsent_total;
  int same_line;

  always_comb begin
    stage_on = {m_axi_awvalid, dcmp_done, in_dcmp, hold_valid, read_valid};
    stage_slot[0] = {read_bank, read_entry};
    stage_slot[1] = {hold_bank, hold_entry};
    stage_slot[2] = in_dcmp_slot;
    stage_slot[3] = {dcmp_bank, dcmp_entry};
    stage_slot[4] = aw_slot;
    stages_fresh = 1'b1;
    stages_apart = 1'b1;
    for (int t = 0; t < STAGES; t++) begin
      if (stage_on[t] && !(valid[stage_slot[t]] && issued[stage_slot[t]] && !sent[stage_slot[t]]))
        stages_fresh = 1'b0;
      for (int v = t + 1; v < STAGES; v++)
      if (stage_on[t] && stage_on[v] && stage_slot[t] == stage_slot[v]) stages_apart = 1'b0;
    end

    sent_issued = 1'b1;
    open_sent = 1'b1;
    waiting_match = 1'b1;
    unsent_total = 0;
    same_line = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid[e] && sent[e] && !issued[e]) sent_issued = 1'b0;
      if (write_open[e] && !(valid[e] && sent[e])) open_sent = 1'b0;
      if (valid[e] && !sent[e]) begin
        same_line = 0;
        for (int f = 0; f < ENTRIES; f++)
        if (valid[f] && !sent[f] && line[f] == line[e]) same_line++;
        if (!waiting.exists(line[e]) || waiting[line[e]] != same_line) waiting_match = 1'b0;
        unsent_total++;
      end
    end
    if (waiting_total != unsent_total) waiting_match = 1'b0;
  end

  a_waiting_entries :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_match)
  else $error("write-backs owed per line differ from the entries without an AW");

  a_stages_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) stages_fresh)
  else $error("entry on its way to the AW is free, not issued or already sent");

  a_stages_apart :
  assert property (@(posedge clk) disable iff (!rst_n) stages_apart)
  else $error("one entry in two stages on its way to the AW");

  a_out_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awaddr[`HL_ADDR_W-1:`HL_OFFSET_W] == line[aw_slot])
  else $error("AW address differs from its entry's line");

  a_sent_issued :
  assert property (@(posedge clk) disable iff (!rst_n) sent_issued)
  else $error("entry with its AW sent is not marked issued");

  a_open_sent :
  assert property (@(posedge clk) disable iff (!rst_n) open_sent)
  else $error("write awaiting B belongs to no sent entry");

  a_b_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> valid[{b_bank, b_entry}] && sent[{b_bank, b_entry}] &&
      !write_open[{b_bank, b_entry}])
  else $error("B stage names an entry not awaiting its release");

  int allocated[2];
  int released [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '{0, 0};
      released  <= '{0, 0};
    end else begin
      for (int b = 0; b < 2; b++) begin
        allocated[b] <= allocated[b] + (vic_alloc_valid[b] ? int'(vic_alloc_count[b*3+:3]) : 0) +
            int'(wbq_valid[b] && wbq_ready[b]);
        released[b] <= released[b] + int'(vb_release[b]);
      end
    end
  end

  a_credit_count :
  assert property (@(posedge clk) disable iff (!rst_n) allocated[0] - released[0] == $countones(
      valid[0+:VB_ENTRIES]
  ) + int'(vb_release[0]) && allocated[1] - released[1] == $countones(
      valid[VB_ENTRIES+:VB_ENTRIES]
  ) + int'(vb_release[1]))
  else $error("victim-buffer credit differs from the entries held");

  a_release_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    released[0] <= allocated[0] && released[1] <= allocated[1] &&
        allocated[0] - released[0] <= VB_ENTRIES && allocated[1] - released[1] <= VB_ENTRIES)
  else $error("victim-buffer count out of range");

  a_wbq_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(wbq_ready[0] && &valid[0+:VB_ENTRIES]) && !(wbq_ready[1] && &valid[VB_ENTRIES+:VB_ENTRIES]))
  else $error("wbq accepted with no free entry");

  a_vic_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(vic_alloc_valid[0] &&
        VB_ENTRIES - $countones(
      valid[0+:VB_ENTRIES]
  ) < int'(vic_alloc_count[0+:3])) && !(vic_alloc_valid[1] && VB_ENTRIES - $countones(
      valid[VB_ENTRIES+:VB_ENTRIES]
  ) < int'(vic_alloc_count[3+:3])))
  else $error("victims with too few free entries");

  // AXI handshakes hold
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ))
  else $error("AW changed before its handshake");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wuser
  ))
  else $error("W changed before its handshake");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ))
  else $error("AR changed before its handshake");

  // write-back tracking: a slot is freed exactly when it stops being busy, and becomes busy
  // only in the cycle after a victim or whole-line write-back of its bank is taken
  logic [2*VB_ENTRIES-1:0] busy_last;
  logic [1:0] taken_last;
  logic rst_n_last;
  always_ff @(posedge clk) begin
    busy_last  <= wb_busy;
    taken_last <= vic_alloc_valid | (wbq_valid & wbq_ready);
    rst_n_last <= rst_n;
  end

  a_wb_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_last |-> wb_freed == (busy_last & ~wb_busy))
  else $error("wb_freed differs from the slots that stopped being busy");

  for (genvar k = 0; k < 2; k++) begin : g_busy
    a_wb_busy_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_last && |(wb_busy[k*VB_ENTRIES+:VB_ENTRIES] & ~busy_last[k*VB_ENTRIES+:VB_ENTRIES])
        |-> taken_last[k])
    else $error("slot busy without a write-back taken");
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready &&
      mem_rsp_valid == 2'b00 && mem_rd_ready == 2'b00 && wbq_ready == 2'b00 &&
      vb_release == 2'b00 && ev_writeback == 2'b00 && !err_valid)
  else $error("valid or ready output during reset");

endmodule

bind hl_wb hl_wb_chk #(
    .VB_ENTRIES(VB_ENTRIES),
    .ENTRY_W(ENTRY_W)
) u_hl_wb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mem_rd_valid(mem_rd_valid),
    .mem_rd_ready(mem_rd_ready),
    .mem_rd_line_addr(mem_rd_line_addr),
    .vic_alloc_valid(vic_alloc_valid),
    .vic_alloc_count(vic_alloc_count),
    .vic_alloc_line_addr(vic_alloc_line_addr),
    .vic_data_valid(vic_data_valid),
    .wbq_valid(wbq_valid),
    .wbq_ready(wbq_ready),
    .wbq_line_addr(wbq_line_addr),
    .vb_release(vb_release),
    .ev_writeback(ev_writeback),
    .mem_rsp_valid(mem_rsp_valid),
    .err_valid(err_valid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wuser(m_axi_wuser),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_rready(m_axi_rready),
    .wb_busy(wb_busy),
    .wb_freed(wb_freed),
    .valid(valid_reg),
    .issued(issued_reg),
    .line(line_reg),
    .select(select),
    .select_bank(select_bank),
    .select_entry(select_entry),
    .b_valid(b_valid_reg),
    .b_bank(b_bank_reg),
    .b_entry(b_entry_reg),
    .read_valid(read_valid_reg),
    .read_comp(read_comp_reg),
    .read_bank(read_bank_reg),
    .read_entry(read_entry_reg),
    .hold_valid(hold_valid_reg),
    .hold_bank(hold_bank_reg),
    .hold_entry(hold_entry_reg),
    .dcmp_out_valid(dcmp_out_valid),
    .dcmp_out_slot(dcmp_out_tag[DCMP_TAG_W-1:1]),
    .dcmp_done(dcmp_done_reg),
    .dcmp_bank(dcmp_bank_reg),
    .dcmp_entry(dcmp_entry_reg),
    .dcmp_busy(dcmp_busy_reg),
    .select_comp(select_comp),
    .comp(comp_reg),
    .eligible(eligible),
    .usable(usable),
    .pick_valid({g_bank[1].pick_valid_reg, g_bank[0].pick_valid_reg}),
    .pick_comp(pick_comp),
    .pick(pick),
    .loaded(loaded_reg),
    .pred_valid(pred_valid_reg),
    .dcmp_head(dcmp_head),
    .dcmp_order_empty(dcmp_order_empty)
);
