`include "hl_defs.vh"

module hl_tag_log #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS),
    parameter MNT_W = 4
) (
    input wire clk,
    input wire rst_n,

    // operation in cycle 4
    input wire valid,
    input wire [`HL_OP_W-1:0] kind,
    input wire [SET_W-1:0] set,
    input wire [`HL_LINE_ADDR_W-1:0] line_addr,
    input wire [`HL_PORT_W-1:0] port,
    input wire [`HL_IDX_W-1:0] index,
    input wire [MNT_W-1:0] mnt,
    input wire [`HL_MASK_W-1:0] wmask,
    input wire [`HL_LINE_W-1:0] wdata,
    input wire fill_dirty,
    input wire fill_poison,
    input wire fill_comp,
    input wire fill_zdet,
    input wire [NUM_WAYS-1:0] alloc_mask,

    // its decision
    input wire [`HL_RESULT_W-1:0] result,
    input wire [WAY_W-1:0] way,
    input wire placed,
    input wire victim_valid,
    input wire [`HL_SB_ADDR_W-1:0] victim_sb,
    input wire [`HL_LINES_PER_SB-1:0] victim_lines,
    input wire [`HL_LINES_PER_SB-1:0] victim_dirty,
    input wire [`HL_LINES_PER_SB-1:0] victim_zero,
    input wire [`HL_LINES_PER_SB*`HL_SLOT_W-1:0] victim_slots,
    input wire [`HL_CLASS_W-1:0] line_class,
    input wire [`HL_SLOT_W-1:0] slot,
    input wire extract,
    input wire [NUM_WAYS-1:0] invalidate,
    input wire [`HL_LINE_ADDR_W-1:0] mnt_line,
    input wire [`HL_LINES_PER_SB-1:0] mnt_wb,
    input wire [`HL_LINES_PER_SB-1:0] mnt_drop,
    input wire mnt_repeat
);

  localparam MNT_CLEAR = 3;

  // read by the bound logger alone
  /* verilator lint_off UNUSEDSIGNAL */
  reg log_valid;
  reg [`HL_OP_W-1:0] log_op;
  reg [`HL_LINE_ADDR_W-1:0] log_line_addr;
  reg [`HL_PORT_W-1:0] log_port;
  reg [`HL_IDX_W-1:0] log_index;
  reg [`HL_RESULT_W-1:0] log_result;
  reg [3:0] log_way;
  reg log_placed;
  reg [15:0] log_alloc_mask;
  reg log_victim_valid;
  reg [31:0] log_victim_sb;
  reg [3:0] log_victim_lines;
  reg [3:0] log_victim_dirty;
  reg [3:0] log_victim_zero;
  reg [7:0] log_victim_slots;
  reg [1:0] log_class;
  reg [1:0] log_slot;
  reg log_zero;
  reg log_extract;
  reg [15:0] log_invalidate_ways;
  reg log_fill_dirty;
  reg log_fill_poison;
  reg log_fill_comp;
  reg log_fill_zdet;
  reg [63:0] log_wmask;
  reg [511:0] log_wdata;
  reg [2:0] log_mnt;
  reg [`HL_SET_LOG_W-1:0] log_set;
  reg [3:0] log_wb;
  reg [3:0] log_drop;
  reg log_repeat;
  /* verilator lint_on UNUSEDSIGNAL */

  wire port_op = kind == `HL_OP_READ || kind == `HL_OP_WRITE;
  wire fill = kind == `HL_OP_FILL;

  // fields at their full size
  reg [3:0] wide_way;
  reg [15:0] wide_alloc;
  reg [15:0] wide_invalidate;
  reg [`HL_SET_LOG_W-1:0] wide_set;
  always @* begin
    wide_set = {`HL_SET_LOG_W{1'b0}};
    wide_set[SET_W-1:0] = set;
    wide_way = 4'd0;
    wide_way[WAY_W-1:0] = way;
    wide_alloc = 16'd0;
    wide_alloc[NUM_WAYS-1:0] = alloc_mask;
    wide_invalidate = 16'd0;
    wide_invalidate[NUM_WAYS-1:0] = invalidate;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid <= 1'b0;
    end else begin
      log_valid <= valid;
    end
    log_op <= kind;
    log_line_addr <= kind == `HL_OP_MAINT ? mnt_line : line_addr;
    log_port <= (port_op || fill) ? port : {`HL_PORT_W{1'b0}};
    log_index <= port_op ? index : {`HL_IDX_W{1'b0}};
    log_result <= result;
    log_way <= wide_way;
    log_placed <= placed;
    log_alloc_mask <= wide_alloc;
    log_victim_valid <= victim_valid;
    log_victim_sb <= victim_sb;
    log_victim_lines <= victim_lines;
    log_victim_dirty <= victim_dirty;
    log_victim_zero <= victim_zero;
    log_victim_slots <= victim_slots;
    log_class <= line_class;
    log_slot <= slot;
    log_zero <= line_class == `HL_CLASS_NONE;
    log_extract <= extract;
    log_invalidate_ways <= wide_invalidate;
    log_fill_dirty <= fill && fill_dirty;
    log_fill_poison <= fill && fill_poison;
    log_fill_comp <= fill && fill_comp;
    log_fill_zdet <= fill && fill_zdet;
    log_wmask <= kind == `HL_OP_WRITE ? wmask : {`HL_MASK_W{1'b0}};
    log_wdata <= kind == `HL_OP_WRITE ? wdata : {`HL_LINE_W{1'b0}};
    log_mnt <= mnt[MNT_CLEAR] ? 3'd4 : {1'b0, mnt[1:0]};
    log_set <= wide_set;
    log_wb <= mnt_wb;
    log_drop <= mnt_drop;
    log_repeat <= mnt_repeat;
  end

endmodule
