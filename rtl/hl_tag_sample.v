`include "hl_defs.vh"

module hl_tag_sample #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS),
    parameter ROW_W = NUM_WAYS * `HL_LINES_PER_SB * `HL_RRPV_W
) (
    input wire clk,
    input wire rst_n,

    // lookup in cycle 3
    input wire valid3,
    input wire [`HL_OP_W-1:0] kind3,
    input wire [`HL_SIG_W-1:0] sig3,
    output wire lk_valid,
    output wire [`HL_SIG_W-1:0] lk_sig,
    input wire [`HL_RRPV_W-1:0] lk_insert_rrpv,
    input wire [`HL_RRPV_W-1:0] lk_promote_rrpv,

    // decision in cycle 4
    input wire valid4,
    input wire [`HL_OP_W-1:0] kind4,
    input wire [SET_W-1:0] set4,
    input wire [1:0] line4,
    input wire row_en4,
    input wire [`HL_RESULT_W-1:0] result4,
    input wire [WAY_W-1:0] way4,
    input wire [`HL_CLASS_W-1:0] class4,
    input wire placed4,

    // RRPV row of cycle 5 with the predicted value
    input  wire [ROW_W-1:0] row,
    output reg  [ROW_W-1:0] row5,

    // samples and dueling events, cycle 5
    output reg pred_op_valid,
    output reg pred_op_rsv,
    output reg pred_op_access,
    output reg pred_op_fill,
    output reg pred_op_hit,
    output reg [`HL_SIZE_W-1:0] pred_op_size,
    output reg duel_valid,
    output reg duel_hit,
    output reg duel_write
);

  localparam LINES = `HL_LINES_PER_SB;

  `include "hl_pred_sampled.vh"

  function [`HL_SIZE_W-1:0] line_size;
    input [`HL_CLASS_W-1:0] line_class;
    begin
      case (line_class)
        `HL_CLASS_64: line_size = 3'd4;
        `HL_CLASS_32: line_size = 3'd2;
        `HL_CLASS_16: line_size = 3'd1;
        default: line_size = 3'd0;
      endcase
    end
  endfunction

  assign lk_valid = valid3
      && (kind3 == `HL_OP_READ || kind3 == `HL_OP_WRITE || kind3 == `HL_OP_FILL);
  assign lk_sig = sig3;

  // The predicted RRPV replaces the SRRIP value of the decision only in cycle 5, behind a
  // registered select, so the lookup result stays off the cycle-4 placement minimum.
  wire port_op4 = kind4 == `HL_OP_READ || kind4 == `HL_OP_WRITE;
  wire sample_kind4 = port_op4 || kind4 == `HL_OP_FILL;
  wire access4 = port_op4 && (result4 == `HL_RESULT_HIT || result4 == `HL_RESULT_MISS);
  wire [LINES-1:0] line_onehot4 = {{(LINES - 1) {1'b0}}, 1'b1} << line4;
  wire [NUM_WAYS-1:0] way_onehot4 = {{(NUM_WAYS - 1) {1'b0}}, 1'b1} << way4;

  reg [NUM_WAYS*LINES-1:0] rrpv_field_reg;
  reg [`HL_RRPV_W-1:0] rrpv_value_reg;
  integer r;
  integer o;

  always @(posedge clk) begin
    if (!rst_n) begin
      rrpv_field_reg <= {NUM_WAYS * LINES{1'b0}};
      pred_op_valid <= 1'b0;
      duel_valid <= 1'b0;
    end else begin
      for (r = 0; r < NUM_WAYS * LINES; r = r + 1) begin
        rrpv_field_reg[r] <= valid4 && row_en4 && sample_kind4 && way_onehot4[r/LINES]
            && line_onehot4[r%LINES];
      end
      pred_op_valid <= valid4;
      duel_valid <= valid4 && access4;
    end
    rrpv_value_reg <= kind4 == `HL_OP_FILL ? lk_insert_rrpv : lk_promote_rrpv;
    pred_op_rsv <= sample_kind4 && sampled_set(set4);
    pred_op_access <= sample_kind4 && sampled_set(set4) && access4;
    pred_op_fill <= kind4 == `HL_OP_FILL && sampled_set(set4) && placed4;
    pred_op_hit <= result4 == `HL_RESULT_HIT;
    pred_op_size <= line_size(class4);
    duel_hit <= result4 == `HL_RESULT_HIT;
    duel_write <= kind4 == `HL_OP_WRITE;
  end

  always @* begin
    row5 = row;
    for (o = 0; o < NUM_WAYS * LINES; o = o + 1) begin
      if (rrpv_field_reg[o]) row5[o*`HL_RRPV_W+:`HL_RRPV_W] = rrpv_value_reg;
    end
  end

endmodule
