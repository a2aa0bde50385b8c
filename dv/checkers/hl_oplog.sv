`include "hl_defs.vh"

// verilator lint_off DECLFILENAME
package hl_oplog_pkg;

  // one file for every bank, opened by the first logger that asks
  int log_fd = 0;
  bit log_checked = 1'b0;

  // within a bank and cycle, counter writes come before the op records, the operation way's
  // ahead of the fill way's, and dueling decisions after them
  localparam int ORDERS = 4;
  localparam int ORDER_PRED = 0;
  localparam int ORDER_OP = 1;
  localparam int ORDER_FILL = 2;
  localparam int ORDER_DUEL = 3;

  // records are held a few cycles and written in cycle and bank order, so both simulators give
  // the same file and a miss record can take its join flag from the MSHR stage a cycle later
  localparam longint unsigned HOLD_CYCLES = 8;

  typedef struct {
    longint unsigned cycle;
    int bank;
    int order;
    string text;
    bit awaits_join;
    longint unsigned line;
  } held_t;

  longint unsigned held_cycle = 0;
  held_t held[$];

  function automatic int open_log();
    string path;
    if (!log_checked) begin
      log_checked = 1'b1;
      if ($value$plusargs("oplog=%s", path)) begin
        log_fd = $fopen(path, "w");
        if (log_fd == 0) $error("oplog: cannot open %s", path);
      end
    end
    return log_fd;
  endfunction

  function automatic void flush_before(longint unsigned limit);
    longint unsigned first;
    int count;
    while (held.size() != 0 && held[0].cycle < limit) begin
      first = held[0].cycle;
      count = 0;
      while (count < held.size() && held[count].cycle == first) count++;
      for (int bank = 0; bank < `HL_NUM_BANKS; bank++) begin
        for (int order = 0; order < ORDERS; order++) begin
          for (int i = 0; i < count; i++) begin
            if (held[i].bank == bank && held[i].order == order)
              $fwrite(log_fd, "%s\n", held[i].text);
          end
        end
      end
      repeat (count) void'(held.pop_front());
    end
  endfunction

  function automatic void flush();
    flush_before(64'hFFFF_FFFF_FFFF_FFFF);
  endfunction

  function automatic void write(longint unsigned cycle, bit [`HL_BANK_W-1:0] bank, string text,
                                int order = ORDER_OP, bit awaits_join = 1'b0,
                                longint unsigned line = 0);
    held_t entry;
    if (log_fd == 0) return;
    if (cycle >= HOLD_CYCLES) flush_before(cycle - HOLD_CYCLES);
    held_cycle = cycle;
    entry.cycle = cycle;
    entry.bank = int'(bank);
    entry.order = order;
    entry.text = text;
    entry.awaits_join = awaits_join;
    entry.line = line;
    held.push_back(entry);
  endfunction

  // The admission bound of the interface depends on two memory terms, M (MSHR stage of a miss to
  // its memory response) and V (write-back of a bank's lines by its master port). Both are taken
  // as the most cycles seen so far, from a read miss record to the R of its line and from a dirty
  // victim record to the B of its write-back, and include the age of those still open. Poison,
  // scrub and maintenance operations, which the bound leaves out, are counted so that a checker
  // can leave out the periods they fall in.
  localparam int FILL_WAIT_LIMIT = 8;
  localparam int MAINT_WAIT_LIMIT = 7;
  localparam int HOLD_CLEAR_CYCLES = 64;

  int num_mshrs = 32;
  int fill_entries = 8;
  int num_targets = 64;
  int rspq_depth = 16;
  int qos_wait_limit = 32;

  longint unsigned now = 0;
  longint unsigned memory_most = 0;
  longint unsigned victim_most = 0;
  longint unsigned miss_open[longint unsigned][$];
  longint unsigned victim_open[longint unsigned][$];
  int outside_ops = 0;

  function automatic void clear_memory_terms();
    miss_open.delete();
    victim_open.delete();
  endfunction

  function automatic longint unsigned oldest_age(longint unsigned open[longint unsigned][$]);
    longint unsigned most;
    most = 0;
    foreach (open[line])
    if (open[line].size() != 0 && now - open[line][0] > most) most = now - open[line][0];
    return most;
  endfunction

  function automatic longint unsigned memory_term();
    longint unsigned age;
    age = oldest_age(miss_open);
    return age > memory_most ? age : memory_most;
  endfunction

  function automatic longint unsigned victim_term();
    longint unsigned age;
    age = oldest_age(victim_open);
    return age > victim_most ? age : victim_most;
  endfunction

  // W_F, W_O, W_M, W_P and L of the interface for the memory terms m and v
  function automatic longint fill_bound(longint v);
    return FILL_WAIT_LIMIT + 5 * HOLD_CLEAR_CYCLES + 5 * v + 44;
  endfunction

  function automatic longint target_bound();
    return 52 + 4 * num_targets;
  endfunction

  function automatic longint maint_bound(longint m, longint v);
    longint pass;
    pass = MAINT_WAIT_LIMIT + HOLD_CLEAR_CYCLES + v + 1;
    return 325 + m + (num_mshrs + fill_entries) * (fill_bound(v) + 1) + 4 * pass + 18;
  endfunction

  function automatic longint port_bound(longint m, longint v);
    longint fills;
    longint fill;
    longint maint;
    fills = num_mshrs + fill_entries + 3;
    fill  = fill_bound(v);
    maint = maint_bound(m, v);
    return qos_wait_limit + 3 + fills * (fill + 1) + maint + (fills + 8) * HOLD_CLEAR_CYCLES +
        4 * (num_targets + 3) + 52 + 4 * (m + fill + 327) + 4 * (11 + 2 * (fill_entries - 1) + 6);
  endfunction

  function automatic longint answer_bound(longint m, longint v);
    return 4 * port_bound(m, v) + m + 15 + 2 * target_bound() + 4 * rspq_depth +
        num_mshrs * (fill_bound(v) + 6);
  endfunction

  function automatic longint answer_limit();
    return answer_bound(longint'(memory_term()), longint'(victim_term()));
  endfunction

  // misses reach the MSHR stage in tag-pipeline order, so the oldest waiting record of the line
  // is the one
  function automatic bit mark_join(longint unsigned line, bit joined);
    if (log_fd == 0) return 1'b1;
    foreach (held[i]) begin
      if (held[i].awaits_join && held[i].line == line) begin
        held[i].text = {held[i].text, $sformatf(" join=%0d", joined)};
        held[i].awaits_join = 1'b0;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endpackage
// verilator lint_on DECLFILENAME

module hl_oplog #(
    parameter BANK_ID  = 0,
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter ORDER = hl_oplog_pkg::ORDER_OP,
    parameter RESET_RECORD = 1
) (
    input logic clk,
    input logic rst_n,

    input logic log_valid,
    input logic [`HL_OP_W-1:0] log_op,
    input logic [`HL_LINE_ADDR_W-1:0] log_line_addr,
    input logic [`HL_PORT_W-1:0] log_port,
    input logic [`HL_IDX_W-1:0] log_index,
    input logic [`HL_RESULT_W-1:0] log_result,
    input logic [3:0] log_way,
    input logic log_placed,
    input logic [`HL_WAY_MASK_W-1:0] log_alloc_mask,
    input logic log_victim_valid,
    input logic [`HL_SB_ADDR_W-1:0] log_victim_sb,
    input logic [`HL_LINES_PER_SB-1:0] log_victim_lines,
    input logic [`HL_LINES_PER_SB-1:0] log_victim_dirty,
    input logic [`HL_WAY_MASK_W-1:0] log_invalidate_ways,
    input logic log_fill_dirty,
    input logic log_fill_poison,
    input logic log_fill_comp,
    input logic log_fill_zdet,
    input logic [`HL_CLASS_W-1:0] log_class,
    input logic [`HL_SLOT_W-1:0] log_slot,
    input logic log_zero,
    input logic log_extract,
    input logic [`HL_LINES_PER_SB-1:0] log_victim_zero,
    input logic [`HL_LINES_PER_SB*`HL_SLOT_W-1:0] log_victim_slots,
    input logic [`HL_MASK_W-1:0] log_wmask,
    input logic [`HL_LINE_W-1:0] log_wdata,
    input logic [2:0] log_mnt,
    input logic [`HL_SET_LOG_W-1:0] log_set,
    input logic [`HL_LINES_PER_SB-1:0] log_wb,
    input logic [`HL_LINES_PER_SB-1:0] log_drop,
    input logic log_repeat
);

  longint unsigned cycle;
  bit in_reset;

  initial begin
    cycle = 0;
    in_reset = 1'b0;
    void'(hl_oplog_pkg::open_log());
  end

  function automatic string op_name(logic [`HL_OP_W-1:0] op);
    case (op)
      `HL_OP_READ: return "read";
      `HL_OP_WRITE: return "write";
      `HL_OP_FILL: return "fill";
      `HL_OP_SCRUB_TAG: return "scrub_tag";
      `HL_OP_SCRUB_DATA: return "scrub_data";
      `HL_OP_POISON: return "poison";
      `HL_OP_MAINT: return "maint";
      default: return $sformatf("unknown_%0h", op);
    endcase
  endfunction

  function automatic string result_name(logic [`HL_RESULT_W-1:0] result);
    case (result)
      `HL_RESULT_HIT: return "hit";
      `HL_RESULT_MISS: return "miss";
      `HL_RESULT_TAG_ERROR: return "tag_error";
      `HL_RESULT_NONE: return "none";
      default: return $sformatf("unknown_%0h", result);
    endcase
  endfunction

  function automatic string mnt_name(logic [2:0] mnt);
    case (mnt)
      3'd1: return "clean";
      3'd2: return "inv";
      3'd3: return "cinv";
      3'd4: return "clear";
      default: return $sformatf("unknown_%0h", mnt);
    endcase
  endfunction

  function automatic string record_text();
    string text;
    string op;
    string result;
    string command;
    logic [`HL_LINE_W-1:0] data;

    op = op_name(log_op);
    result = result_name(log_result);
    command = mnt_name(log_mnt);
    text = $sformatf(
        "op cycle=%0d bank=%0d op=%s line=0x%h port=%0d index=0x%h result=%s way=%0d",
        cycle,
        BANK_ID,
        op,
        log_line_addr,
        log_port,
        log_index,
        result,
        log_way
    );

    if (log_op == `HL_OP_FILL) begin
      text = {
        text,
        $sformatf(
            " placed=%0d alloc=0x%h dirty=%0d poison=%0d victim=%0d comp=%0d zdet=%0d",
            log_placed,
            log_alloc_mask,
            log_fill_dirty,
            log_fill_poison,
            log_victim_valid,
            log_fill_comp,
            log_fill_zdet
        )
      };
      if (log_placed !== 1'b0)
        text = {text, $sformatf(" class=%0d slot=%0d zero=%0d", log_class, log_slot, log_zero)};
      if (log_victim_valid !== 1'b0)
        text = {
          text,
          $sformatf(
              " victim_sb=0x%h victim_lines=0x%h victim_dirty=0x%h victim_zero=0x%h victim_slots=0x%h",
              log_victim_sb,
              log_victim_lines,
              log_victim_dirty,
              log_victim_zero,
              log_victim_slots
          )
        };
    end

    if ((log_op == `HL_OP_READ || log_op == `HL_OP_WRITE) && log_result == `HL_RESULT_HIT)
      text = {text, $sformatf(" class=%0d slot=%0d", log_class, log_slot)};
    if (log_op == `HL_OP_WRITE && log_result == `HL_RESULT_HIT)
      text = {text, $sformatf(" extract=%0d", log_extract)};

    if (log_op == `HL_OP_READ || log_op == `HL_OP_WRITE)
      text = {text, $sformatf(" alloc=0x%h", log_alloc_mask)};

    if (log_op == `HL_OP_MAINT)
      text = {
        text,
        $sformatf(
            " mnt=%s set=%0d wb=0x%h drop=0x%h repeat=%0d",
            command,
            log_set,
            log_wb,
            log_drop,
            log_repeat
        )
      };

    if (log_result == `HL_RESULT_TAG_ERROR)
      text = {text, $sformatf(" inval=0x%h", log_invalidate_ways)};
    // bytes outside the mask are don't-care and may be unknown
    if (log_op == `HL_OP_WRITE) begin
      for (int i = 0; i < `HL_MASK_W; i++) data[8*i+:8] = log_wmask[i] ? log_wdata[8*i+:8] : 8'h00;
      text = {text, $sformatf(" wmask=0x%h wdata=0x%h", log_wmask, data)};
    end
    return text;
  endfunction

  // every miss and extraction passes the MSHR stage
  function automatic bit takes_mshr();
    if (log_op != `HL_OP_READ && log_op != `HL_OP_WRITE) return 1'b0;
    return log_result == `HL_RESULT_MISS ||
        (log_op == `HL_OP_WRITE && log_result == `HL_RESULT_HIT && log_extract === 1'b1);
  endfunction

  function automatic string reset_text();
    return
        $sformatf("reset cycle=%0d bank=%0d sets=%0d ways=%0d", cycle, BANK_ID, NUM_SETS, NUM_WAYS);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // one record per reset, so the model drops the bank contents
    if (rst_n !== 1'b1) begin
      if (!in_reset && RESET_RECORD)
        hl_oplog_pkg::write(cycle, BANK_ID[`HL_BANK_W-1:0], reset_text());
      in_reset <= 1'b1;
    end else begin
      in_reset <= 1'b0;
    end

    // memory terms and the operations outside the bound
    if (rst_n === 1'b1 && log_valid === 1'b1) begin
      if (log_op == `HL_OP_READ && log_result == `HL_RESULT_MISS)
        hl_oplog_pkg::miss_open[longint'(log_line_addr)].push_back(cycle);

      // a miss that joins after the R handshake is answered by the fill
      if (log_op == `HL_OP_FILL) hl_oplog_pkg::miss_open.delete(longint'(log_line_addr));
      if (log_op == `HL_OP_FILL && log_victim_valid === 1'b1)
        for (int i = 0; i < `HL_LINES_PER_SB; i++)
        if (log_victim_lines[i] && log_victim_dirty[i])
          hl_oplog_pkg::victim_open[longint'(log_victim_sb)*4+i].push_back(cycle);
      if (log_op == `HL_OP_POISON || log_op == `HL_OP_SCRUB_TAG || log_op == `HL_OP_SCRUB_DATA ||
          log_op == `HL_OP_MAINT)
        hl_oplog_pkg::outside_ops++;
    end

    // an unknown valid is logged, so the model refuses the file
    if (rst_n === 1'b1 && log_valid !== 1'b0)
      hl_oplog_pkg::write(cycle, BANK_ID[`HL_BANK_W-1:0], record_text(), ORDER,
                          takes_mshr(), longint'(log_line_addr));
  end

  final hl_oplog_pkg::flush();

endmodule

module hl_oplog_pred #(
    parameter BANK_ID = 0,
    parameter ENTRY_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic cw_valid,
    input logic [ENTRY_W-1:0] cw_entry,
    input logic [`HL_RRPV_W-1:0] cw_value
);

  longint unsigned cycle;

  initial begin
    cycle = 0;
    void'(hl_oplog_pkg::open_log());
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n === 1'b1 && cw_valid !== 1'b0)
      hl_oplog_pkg::write(cycle, BANK_ID[`HL_BANK_W-1:0], $sformatf(
                          "pred cycle=%0d bank=%0d entry=0x%03h value=%0d",
                          cycle,
                          BANK_ID,
                          {
                            1'b0, cw_entry
                          },
                          cw_value
                          ), hl_oplog_pkg::ORDER_PRED);
  end

endmodule

module hl_oplog_duel #(
    parameter COUNT_W = 13,
    parameter MACRO_COUNT_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic [`HL_NUM_BANKS-1:0] duel_log_valid,
    input logic [`HL_NUM_BANKS-1:0] duel_log_comp,
    input logic [`HL_NUM_BANKS*COUNT_W-1:0] duel_log_miss_c,
    input logic [`HL_NUM_BANKS*COUNT_W-1:0] duel_log_miss_n,
    input logic [`HL_NUM_BANKS*COUNT_W-1:0] duel_log_hit_c,
    input logic [`HL_NUM_BANKS*COUNT_W-1:0] duel_log_hit_n,
    input logic [`HL_NUM_BANKS*MACRO_COUNT_W-1:0] duel_log_macro_c,
    input logic [`HL_NUM_BANKS*MACRO_COUNT_W-1:0] duel_log_macro_n
);

  longint unsigned cycle;

  initial begin
    cycle = 0;
    void'(hl_oplog_pkg::open_log());
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int bank = 0; bank < `HL_NUM_BANKS; bank++) begin
      if (rst_n === 1'b1 && duel_log_valid[bank] !== 1'b0)
        hl_oplog_pkg::write(cycle, bank[`HL_BANK_W-1:0], $sformatf(
                            "duel cycle=%0d bank=%0d comp=%0d miss_c=%0d miss_n=%0d hit_c=%0d hit_n=%0d macro_c=%0d macro_n=%0d",
                            cycle,
                            bank,
                            duel_log_comp[bank],
                            duel_log_miss_c[bank*COUNT_W+:COUNT_W],
                            duel_log_miss_n[bank*COUNT_W+:COUNT_W],
                            duel_log_hit_c[bank*COUNT_W+:COUNT_W],
                            duel_log_hit_n[bank*COUNT_W+:COUNT_W],
                            duel_log_macro_c[bank*MACRO_COUNT_W+:MACRO_COUNT_W],
                            duel_log_macro_n[bank*MACRO_COUNT_W+:MACRO_COUNT_W]
                            ), hl_oplog_pkg::ORDER_DUEL);
    end
  end

endmodule

module hl_oplog_mshr (
    input logic clk,
    input logic rst_n,
    input logic mq_valid,
    input logic [`HL_LINE_ADDR_W-1:0] mq_line_addr,
    input logic alloc
);

  // The miss record of a request can be written at the same edge as the request, and the two
  // simulators order those blocks differently, so the flag is marked one edge later.
  logic request_reg = 1'b0;
  logic [`HL_LINE_ADDR_W-1:0] line_reg;
  logic joined_reg;

  always @(posedge clk) begin
    request_reg <= rst_n === 1'b1 && mq_valid === 1'b1;
    line_reg <= mq_line_addr;
    joined_reg <= alloc !== 1'b1;
    if (request_reg && !hl_oplog_pkg::mark_join(longint'(line_reg), joined_reg))
      $error("oplog: MSHR request of line 0x%h has no miss record", line_reg);
  end

endmodule

module hl_oplog_mem #(
    parameter NUM_MSHRS = 32,
    parameter FILL_ENTRIES = 8,
    parameter NUM_TARGETS = 64,
    parameter RSPQ_DEPTH = 16,
    parameter QOS_WAIT_LIMIT = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [`HL_NUM_MASTERS*`HL_M_ID_W-1:0] m_axi_arid,
    input logic [`HL_NUM_MASTERS*`HL_ADDR_W-1:0] m_axi_araddr,
    input logic [`HL_NUM_MASTERS-1:0] m_axi_arvalid,
    input logic [`HL_NUM_MASTERS-1:0] m_axi_arready,
    input logic [`HL_NUM_MASTERS*`HL_M_ID_W-1:0] m_axi_rid,
    input logic [`HL_NUM_MASTERS-1:0] m_axi_rvalid,
    input logic [`HL_NUM_MASTERS-1:0] m_axi_rready,
    input logic [`HL_NUM_MASTERS*`HL_M_ID_W-1:0] m_axi_awid,
    input logic [`HL_NUM_MASTERS*`HL_ADDR_W-1:0] m_axi_awaddr,
    input logic [`HL_NUM_MASTERS-1:0] m_axi_awvalid,
    input logic [`HL_NUM_MASTERS-1:0] m_axi_awready,
    input logic [`HL_NUM_MASTERS*`HL_M_ID_W-1:0] m_axi_bid,
    input logic [`HL_NUM_MASTERS-1:0] m_axi_bvalid,
    input logic [`HL_NUM_MASTERS-1:0] m_axi_bready
);

  localparam IDS = 1 << `HL_M_ID_W;

  longint unsigned read_line [`HL_NUM_MASTERS][IDS];
  longint unsigned write_line[`HL_NUM_MASTERS][IDS];
  longint unsigned cycle;

  initial begin
    cycle = 0;
    hl_oplog_pkg::num_mshrs = NUM_MSHRS;
    hl_oplog_pkg::fill_entries = FILL_ENTRIES;
    hl_oplog_pkg::num_targets = NUM_TARGETS;
    hl_oplog_pkg::rspq_depth = RSPQ_DEPTH;
    hl_oplog_pkg::qos_wait_limit = QOS_WAIT_LIMIT;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    hl_oplog_pkg::now = cycle;
    if (rst_n !== 1'b1) begin
      hl_oplog_pkg::clear_memory_terms();
    end else begin
      for (int m = 0; m < `HL_NUM_MASTERS; m++) begin
        longint unsigned line;
        if (m_axi_arvalid[m] && m_axi_arready[m])
          read_line[m][m_axi_arid[m*`HL_M_ID_W+:`HL_M_ID_W]] =
              longint'(m_axi_araddr[m*`HL_ADDR_W+`HL_OFFSET_W+:`HL_LINE_ADDR_W]);
        if (m_axi_awvalid[m] && m_axi_awready[m])
          write_line[m][m_axi_awid[m*`HL_M_ID_W+:`HL_M_ID_W]] =
              longint'(m_axi_awaddr[m*`HL_ADDR_W+`HL_OFFSET_W+:`HL_LINE_ADDR_W]);

        // every waiting miss of the line is answered by this read
        if (m_axi_rvalid[m] && m_axi_rready[m]) begin
          line = read_line[m][m_axi_rid[m*`HL_M_ID_W+:`HL_M_ID_W]];
          if (hl_oplog_pkg::miss_open.exists(line)) begin
            if (cycle - hl_oplog_pkg::miss_open[line][0] > hl_oplog_pkg::memory_most)
              hl_oplog_pkg::memory_most = cycle - hl_oplog_pkg::miss_open[line][0];
            hl_oplog_pkg::miss_open.delete(line);
          end
        end

        // write-backs of one line leave in order
        if (m_axi_bvalid[m] && m_axi_bready[m]) begin
          line = write_line[m][m_axi_bid[m*`HL_M_ID_W+:`HL_M_ID_W]];
          if (hl_oplog_pkg::victim_open.exists(line)) begin
            if (cycle - hl_oplog_pkg::victim_open[line][0] > hl_oplog_pkg::victim_most)
              hl_oplog_pkg::victim_most = cycle - hl_oplog_pkg::victim_open[line][0];
            void'(hl_oplog_pkg::victim_open[line].pop_front());
            if (hl_oplog_pkg::victim_open[line].size() == 0) hl_oplog_pkg::victim_open.delete(line);
          end
        end
      end
    end
  end

endmodule
