`include "hl_defs.vh"

module hl_bank_iq #(
    parameter BANK_ID = 0,
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter DEPTH = 8,
    parameter REC_DEPTH = 32,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS),
    parameter REC_W = $clog2(REC_DEPTH)
) (
    input wire clk,
    input wire rst_n,

    // tag scrub from the decision
    input wire scrub_valid,
    input wire [SET_W-1:0] scrub_set,
    output reg scrub_queued,

    // error records of responding data operations, taken in decision order
    input wire rec_push,
    input wire [SET_W-1:0] rec_set,
    input wire [WAY_W-1:0] rec_way,
    output wire [REC_W:0] rec_count,

    // the same operations leaving the tag unit, in the same order
    input wire rec_issue,
    input wire [SET_W-1:0] rec_issue_set,
    input wire [WAY_W-1:0] rec_issue_way,
    output wire [REC_W-1:0] rec_issue_index,

    // records of operations checked without an error
    input wire done_valid,
    input wire [REC_W-1:0] done_record,

    // data written by a decision
    input wire dw_valid,
    input wire [SET_W-1:0] dw_set,
    input wire [WAY_W-1:0] dw_way,
    input wire [`HL_LINES_PER_SB-1:0] dw_lines,

    // data array errors
    input wire ecc_valid,
    input wire ecc_uncorrectable,
    input wire [`HL_DOP_W-1:0] ecc_kind,
    input wire [SET_W-1:0] ecc_set,
    input wire [WAY_W-1:0] ecc_way,
    input wire [1:0] ecc_macro,
    input wire [`HL_LINE_ADDR_W-1:0] ecc_line_addr,
    input wire ecc_recorded,
    input wire [REC_W-1:0] ecc_record,
    input wire ecc_last,

    // queue head toward admission
    output wire head_valid,
    output wire [`HL_OP_W-1:0] head_kind,
    output wire [SET_W-1:0] head_set,
    output wire [WAY_W-1:0] head_way,
    output wire [1:0] head_macro,
    output wire [`HL_LINE_ADDR_W-1:0] head_line_addr,
    output wire [`HL_LINES_PER_SB-1:0] head_lines,
    input wire pop,

    // checker view
    output wire overflow,
    output wire rec_overflow,
    output wire rec_mismatch
);

  localparam LINES = `HL_LINES_PER_SB;
  localparam integer BANK_INDEX = BANK_ID;
  localparam [1:0] BANK_BITS = BANK_INDEX[1:0];
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam integer REC_FULL_INDEX = REC_DEPTH;
  localparam [REC_W:0] REC_FULL = REC_FULL_INDEX[REC_W:0];

  // error records

  // A record is taken at the decision of every responding data operation and its index travels
  // with the operation through the data array. It collects the lines written to its set and way
  // until the operation has passed its check, so a failing read poisons only older data.
  // REC_DEPTH must be a power of two, and the pointers carry one wrap bit.
  reg [SET_W-1:0] rec_set_reg[0:REC_DEPTH-1];
  reg [WAY_W-1:0] rec_way_reg[0:REC_DEPTH-1];
  reg [LINES-1:0] rec_cancel_reg[0:REC_DEPTH-1];
  reg [REC_DEPTH-1:0] rec_live_reg;
  reg [REC_W:0] rec_head_reg;
  reg [REC_W:0] rec_tail_reg;
  reg [REC_W:0] rec_issue_reg;

  wire [REC_W-1:0] rec_head = rec_head_reg[REC_W-1:0];
  wire [REC_W-1:0] rec_tail = rec_tail_reg[REC_W-1:0];
  wire rec_free = ecc_recorded && ecc_last;
  wire rec_retire = rec_count != {(REC_W + 1) {1'b0}} && !rec_live_reg[rec_head];

  integer r;
  always @(posedge clk) begin
    for (r = 0; r < REC_DEPTH; r = r + 1) begin
      if (dw_valid && rec_set_reg[r] == dw_set && rec_way_reg[r] == dw_way) begin
        rec_cancel_reg[r] <= rec_cancel_reg[r] | dw_lines;
      end
    end

    // a decision never cancels its own record
    if (rec_push) begin
      rec_set_reg[rec_tail] <= rec_set;
      rec_way_reg[rec_tail] <= rec_way;
      rec_cancel_reg[rec_tail] <= {LINES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_live_reg  <= {REC_DEPTH{1'b0}};
      rec_head_reg  <= {(REC_W + 1) {1'b0}};
      rec_tail_reg  <= {(REC_W + 1) {1'b0}};
      rec_issue_reg <= {(REC_W + 1) {1'b0}};
    end else begin
      if (rec_push) begin
        rec_live_reg[rec_tail] <= 1'b1;
      end
      if (done_valid) begin
        rec_live_reg[done_record] <= 1'b0;
      end
      if (rec_free) begin
        rec_live_reg[ecc_record] <= 1'b0;
      end
      rec_head_reg  <= rec_head_reg + {{REC_W{1'b0}}, rec_retire};
      rec_tail_reg  <= rec_tail_reg + {{REC_W{1'b0}}, rec_push};
      rec_issue_reg <= rec_issue_reg + {{REC_W{1'b0}}, rec_issue};
    end
  end

  assign rec_count = rec_tail_reg - rec_head_reg;
  assign rec_issue_index = rec_issue_reg[REC_W-1:0];

  // an operation leaves the tag unit at the earliest in the cycle its record is written
  wire issue_now = rec_issue_reg == rec_tail_reg;
  wire [SET_W-1:0] issue_set = issue_now ? rec_set : rec_set_reg[rec_issue_index];
  wire [WAY_W-1:0] issue_way = issue_now ? rec_way : rec_way_reg[rec_issue_index];
  wire issue_bad = rec_issue && ((issue_now && !rec_push) || issue_set != rec_issue_set
      || issue_way != rec_issue_way);
  wire ecc_read = ecc_kind == `HL_DOP_READ || ecc_kind == `HL_DOP_WRITE;
  wire event_bad = ecc_valid && (ecc_read != ecc_recorded
      || (ecc_recorded && !rec_live_reg[ecc_record]));
  wire done_bad = done_valid && !rec_live_reg[done_record];

  assign rec_overflow = rec_push && rec_count == REC_FULL;
  assign rec_mismatch = issue_bad || event_bad || done_bad;

  wire [LINES-1:0] head_cancel = rec_cancel_reg[ecc_record]
      | ((dw_valid && dw_set == ecc_set && dw_way == ecc_way) ? dw_lines : {LINES{1'b0}});

  // operations from errors, one poison per failing operation

  reg poisoned_reg;

  wire poison_op = ecc_recorded && ecc_uncorrectable && !poisoned_reg;
  wire scrub_data_op = ecc_valid && !ecc_uncorrectable && ecc_kind !=
  `HL_DOP_SCRUB
  && ecc_kind != `HL_DOP_VICTIM;

  always @(posedge clk) begin
    if (!rst_n) begin
      poisoned_reg <= 1'b0;
    end else if (ecc_recorded) begin
      poisoned_reg <= !ecc_last && (poisoned_reg || ecc_uncorrectable);
    end
  end

  // operation queue

  reg [DEPTH-1:0] busy_reg;
  reg [`HL_OP_W-1:0] kind_reg[0:DEPTH-1];
  reg [SET_W-1:0] set_reg[0:DEPTH-1];
  reg [WAY_W-1:0] way_reg[0:DEPTH-1];
  reg [1:0] macro_reg[0:DEPTH-1];
  reg [`HL_LINE_ADDR_W-1:0] line_reg[0:DEPTH-1];
  reg [LINES-1:0] lines_reg[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [CNT_W-1:0] count_reg;

  wire push_scrub = scrub_valid;

  // a tag scrub names its set by the first line of superblock tag 0 in that set and bank, so
  // its record carries the set like every other record
  reg [`HL_SB_ADDR_W-1:0] scrub_sb;
  integer f;
  always @* begin
    scrub_sb = {`HL_SB_ADDR_W{1'b0}};
    scrub_sb[2+:SET_W] = scrub_set;
    for (f = 1; f < `HL_SB_ADDR_W / 2; f = f + 1) begin
      scrub_sb[1:0] = scrub_sb[1:0] ^ scrub_sb[2*f+:2];
    end
    scrub_sb[1:0] = scrub_sb[1:0] ^ BANK_BITS;
  end
  wire [`HL_LINE_ADDR_W-1:0] scrub_line = {scrub_sb, {`HL_LINE_IDX_W{1'b0}}};
  wire push_ecc = poison_op || scrub_data_op;
  wire do_pop = pop && count_reg != {CNT_W{1'b0}};
  wire [PTR_W-1:0] tail_next = tail_reg == LAST ? {PTR_W{1'b0}} : tail_reg + 1'b1;
  wire [PTR_W-1:0] ecc_slot = push_scrub ? tail_next : tail_reg;
  wire [PTR_W-1:0] tail_after = push_ecc ? (ecc_slot == LAST ? {PTR_W{1'b0}} : ecc_slot + 1'b1)
      : ecc_slot;

  integer q;
  always @(posedge clk) begin
    for (q = 0; q < DEPTH; q = q + 1) begin
      if (dw_valid && set_reg[q] == dw_set && way_reg[q] == dw_way) begin
        lines_reg[q] <= lines_reg[q] & ~dw_lines;
      end
    end
    if (push_scrub) begin
      kind_reg[tail_reg]  <= `HL_OP_SCRUB_TAG;
      set_reg[tail_reg]   <= scrub_set;
      way_reg[tail_reg]   <= {WAY_W{1'b0}};
      macro_reg[tail_reg] <= 2'd0;
      line_reg[tail_reg]  <= scrub_line;
      lines_reg[tail_reg] <= {LINES{1'b0}};
    end
    if (push_ecc) begin
      kind_reg[ecc_slot]  <= poison_op ? `HL_OP_POISON : `HL_OP_SCRUB_DATA;
      set_reg[ecc_slot]   <= ecc_set;
      way_reg[ecc_slot]   <= ecc_way;
      macro_reg[ecc_slot] <= ecc_macro;
      line_reg[ecc_slot]  <= ecc_line_addr;
      lines_reg[ecc_slot] <= poison_op ? ~head_cancel : {LINES{1'b0}};
    end
  end

  integer b;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= {DEPTH{1'b0}};
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
    end else begin
      for (b = 0; b < DEPTH; b = b + 1) begin
        if (do_pop && head_reg == b[PTR_W-1:0]) begin
          busy_reg[b] <= 1'b0;
        end
        if ((push_scrub && tail_reg == b[PTR_W-1:0]) || (push_ecc && ecc_slot == b[PTR_W-1:0]))
        begin
          busy_reg[b] <= 1'b1;
        end
      end
      tail_reg <= tail_after;
      if (do_pop) begin
        head_reg <= head_reg == LAST ? {PTR_W{1'b0}} : head_reg + 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, push_scrub}
          + {{(CNT_W - 1) {1'b0}}, push_ecc} - {{(CNT_W - 1) {1'b0}}, do_pop};
    end
  end

  assign overflow = ({1'b0, count_reg} + {{CNT_W{1'b0}}, push_scrub}
      + {{CNT_W{1'b0}}, push_ecc} - {{CNT_W{1'b0}}, do_pop}) > DEPTH[CNT_W:0];

  // pending tag scrub of a set
  integer p;
  always @* begin
    scrub_queued = 1'b0;
    for (p = 0; p < DEPTH; p = p + 1) begin
      if (busy_reg[p] && kind_reg[p] == `HL_OP_SCRUB_TAG && set_reg[p] == scrub_set) begin
        scrub_queued = 1'b1;
      end
    end
  end

  assign head_valid = count_reg != {CNT_W{1'b0}};
  assign head_kind = kind_reg[head_reg];
  assign head_set = set_reg[head_reg];
  assign head_way = way_reg[head_reg];
  assign head_macro = macro_reg[head_reg];
  assign head_line_addr = line_reg[head_reg];
  assign head_lines = lines_reg[head_reg];

endmodule
