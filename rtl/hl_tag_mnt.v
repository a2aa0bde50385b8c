`include "hl_defs.vh"

module hl_tag_mnt #(
    parameter NUM_WAYS = 16,
    parameter WAY_W = $clog2(NUM_WAYS),
    parameter TAG_W = 20,
    parameter ENTRY_W = TAG_W + `HL_CLASS_W + `HL_LINE_STATE_W
) (
    input wire [1:0] op,
    input wire range,
    input wire clear,
    input wire [WAY_W-1:0] way,

    input wire [NUM_WAYS*ENTRY_W-1:0] entry,
    input wire [NUM_WAYS-1:0] match,
    input wire [NUM_WAYS-1:0] unc,

    output reg [NUM_WAYS-1:0] wr_ways,
    output reg [NUM_WAYS*ENTRY_W-1:0] wr_entry,
    output reg found,
    output reg [WAY_W-1:0] act_way,
    output reg [WAY_W-1:0] wb_way,
    output wire [`HL_CLASS_W-1:0] wb_class,
    output reg [`HL_VICS_W-1:0] victims,
    output reg [2:0] vic_count,
    output reg [`HL_LINES_PER_SB-1:0] wb_lines,
    output reg [`HL_LINES_PER_SB-1:0] drop_lines,
    output reg repeat_op
);

  localparam LS_LO = TAG_W + `HL_CLASS_W;
  localparam LINES = `HL_LINES_PER_SB;
  localparam [NUM_WAYS-1:0] ONE = 1;

  function [LINES-1:0] state_bits;
    input [ENTRY_W-1:0] state_entry;
    input integer bit_index;
    integer i;
    begin
      for (i = 0; i < LINES; i = i + 1) begin
        state_bits[i] = state_entry[LS_LO+i*`HL_LSTATE_W+bit_index];
      end
    end
  endfunction

  function [WAY_W-1:0] encode;
    input [NUM_WAYS-1:0] onehot;
    integer i;
    begin
      encode = {WAY_W{1'b0}};
      for (i = 0; i < NUM_WAYS; i = i + 1) begin
        if (onehot[i]) encode = encode | i[WAY_W-1:0];
      end
    end
  endfunction

  wire clean_cmd = op[0] && !clear;
  wire drop_cmd = op[1] && !clear;

  // ways in scope and ways with dirty lines
  reg [NUM_WAYS-1:0] scope;
  reg [NUM_WAYS-1:0] dirty_ways;
  reg [NUM_WAYS*LINES-1:0] resident;
  reg [ENTRY_W-1:0] way_entry;
  reg [ENTRY_W-1:0] cleaned;
  reg [NUM_WAYS*ENTRY_W-1:0] written;
  integer w;
  integer l;
  always @* begin
    written = {NUM_WAYS * ENTRY_W{1'b0}};
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      way_entry = entry[w*ENTRY_W+:ENTRY_W];
      resident[w*LINES+:LINES] = state_bits(way_entry, `HL_LSTATE_VALID) |
          state_bits(way_entry, `HL_LSTATE_ZERO);
      scope[w] = (range ? match[w] : way == w[WAY_W-1:0]) && |resident[w*LINES+:LINES] && !unc[w];
      dirty_ways[w] = scope[w] &&
          |(resident[w*LINES+:LINES] & state_bits(way_entry, `HL_LSTATE_DIRTY));

      // a clean keeps the entry without its dirty bits, every other write is the empty entry
      cleaned = way_entry;
      for (l = 0; l < LINES; l = l + 1) begin
        cleaned[LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_DIRTY] = 1'b0;
      end
      if (clean_cmd && !drop_cmd && !unc[w]) begin
        written[w*ENTRY_W+:ENTRY_W] = cleaned;
      end
    end
  end

  // one way is written back per pass, the lowest with a dirty line
  wire [NUM_WAYS-1:0] wb_onehot = clean_cmd ? dirty_ways & (~dirty_ways + ONE) : {NUM_WAYS{1'b0}};
  wire [NUM_WAYS-1:0] scope_lowest = scope & (~scope + ONE);
  wire [NUM_WAYS-1:0] drop_ways = !drop_cmd ? {NUM_WAYS{1'b0}}
      : clean_cmd ? wb_onehot | (scope & ~dirty_ways) : scope;
  reg [NUM_WAYS-1:0] way_onehot;
  reg [ENTRY_W-1:0] wb_entry;

  always @* begin
    way_onehot = {NUM_WAYS{1'b0}};
    way_onehot[way] = 1'b1;
    found = |scope;
    repeat_op = |(dirty_ways & ~wb_onehot) && clean_cmd;
    wb_way = encode(wb_onehot);
    act_way = !range ? way : |wb_onehot ? wb_way : encode(scope_lowest);
    if (clear) begin
      wr_ways = way_onehot;
    end else begin
      wr_ways = drop_ways | (drop_cmd ? {NUM_WAYS{1'b0}} : wb_onehot) | unc;
    end
    wb_entry   = {ENTRY_W{1'b0}};
    drop_lines = {LINES{1'b0}};
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      wr_entry[w*ENTRY_W+:ENTRY_W] =
          wr_ways[w] ? written[w*ENTRY_W+:ENTRY_W] : entry[w*ENTRY_W+:ENTRY_W];
      if (wb_onehot[w]) wb_entry = wb_entry | entry[w*ENTRY_W+:ENTRY_W];
      if (drop_ways[w]) drop_lines = drop_lines | resident[w*LINES+:LINES];
    end
  end

  assign wb_class = wb_entry[TAG_W+:`HL_CLASS_W];

  // victim list of the written-back way, data lines by slot and then dirty zero lines
  reg [LINES-1:0] valid;
  reg [LINES-1:0] zero;
  reg [LINES-1:0] dirty;
  reg [LINES-1:0] poison;
  reg [`HL_SLOT_W-1:0] line_slot;
  reg [2:0] rank;
  integer i;
  integer t;
  always @* begin
    valid = state_bits(wb_entry, `HL_LSTATE_VALID);
    zero = state_bits(wb_entry, `HL_LSTATE_ZERO);
    dirty = state_bits(wb_entry, `HL_LSTATE_DIRTY);
    poison = state_bits(wb_entry, `HL_LSTATE_POISON);
    wb_lines = (valid | zero) & dirty;
    victims = {`HL_VICS_W{1'b0}};
    vic_count = 3'd0;
    for (i = 0; i < LINES; i = i + 1) begin
      line_slot = wb_entry[LS_LO+i*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W];
      rank = 3'd0;
      for (t = 0; t < LINES; t = t + 1) begin
        if (valid[i] && valid[t] && dirty[t]
            && wb_entry[LS_LO+t*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W] < line_slot)
          rank = rank + 3'd1;
        if (zero[i] && (valid[t] && dirty[t] || zero[t] && dirty[t] && t < i)) rank = rank + 3'd1;
      end
      for (t = 0; t < LINES; t = t + 1) begin
        if (wb_lines[i] && rank == t[2:0]) begin
          victims[t*`HL_VIC_W+:`HL_VIC_W] = {
            1'b1, zero[i], poison[i], i[1:0], valid[i] ? line_slot : {`HL_SLOT_W{1'b0}}
          };
        end
      end
      vic_count = vic_count + {2'b00, wb_lines[i]};
    end
  end

endmodule
