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
    output reg [`HL_MACROS_PER_WAY-1:0] wb_macros,
    output reg [2:0] vic_count,
    output reg [`HL_LINES_PER_SB-1:0] wb_lines,
    output reg [`HL_LINES_PER_SB-1:0] drop_lines,
    output reg repeat_op
);

  localparam LS_LO = TAG_W + `HL_CLASS_W;
  localparam LINES = `HL_LINES_PER_SB;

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

  wire by_range = range && !clear;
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
      scope[w] = (by_range ? match[w] : way == w[WAY_W-1:0]) && |resident[w*LINES+:LINES] && !unc[w];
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

  // victim list of a way, data lines by slot and then dirty zero lines
  function [`HL_VICS_W-1:0] victim_list;
    input [ENTRY_W-1:0] list_entry;
    reg [LINES-1:0] valid;
    reg [LINES-1:0] zero;
    reg [LINES-1:0] dirty;
    reg [LINES-1:0] poison;
    reg [`HL_SLOT_W-1:0] line_slot;
    reg [2:0] rank;
    integer i;
    integer t;
    begin
      valid = state_bits(list_entry, `HL_LSTATE_VALID);
      zero = state_bits(list_entry, `HL_LSTATE_ZERO);
      dirty = state_bits(list_entry, `HL_LSTATE_DIRTY);
      poison = state_bits(list_entry, `HL_LSTATE_POISON);
      victim_list = {`HL_VICS_W{1'b0}};
      for (i = 0; i < LINES; i = i + 1) begin
        line_slot = list_entry[LS_LO+i*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W];
        rank = 3'd0;
        for (t = 0; t < LINES; t = t + 1) begin
          if (valid[i] && valid[t] && dirty[t]
              && list_entry[LS_LO+t*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W] < line_slot)
            rank = rank + 3'd1;
          if (zero[i] && (valid[t] && dirty[t] || zero[t] && dirty[t] && t < i)) rank = rank + 3'd1;
        end
        for (t = 0; t < LINES; t = t + 1) begin
          if ((valid[i] || zero[i]) && dirty[i] && rank == t[2:0]) begin
            victim_list[t*`HL_VIC_W+:`HL_VIC_W] = {
              1'b1, zero[i], poison[i], i[1:0], valid[i] ? line_slot : {`HL_SLOT_W{1'b0}}
            };
          end
        end
      end
    end
  endfunction

  // macros of the dirty data lines, dirty zero lines need none
  function [`HL_MACROS_PER_WAY-1:0] victim_macros;
    input [ENTRY_W-1:0] macro_entry;
    reg [`HL_SLOT_W-1:0] line_slot;
    integer i;
    begin
      victim_macros = {`HL_MACROS_PER_WAY{1'b0}};
      for (i = 0; i < LINES; i = i + 1) begin
        line_slot = macro_entry[LS_LO+i*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W];
        if (macro_entry[LS_LO+i*`HL_LSTATE_W+`HL_LSTATE_VALID]
            && macro_entry[LS_LO+i*`HL_LSTATE_W+`HL_LSTATE_DIRTY]) begin
          case (macro_entry[TAG_W+:`HL_CLASS_W])
            `HL_CLASS_64: victim_macros = 4'b1111;
            `HL_CLASS_32: victim_macros = victim_macros | (line_slot[0] ? 4'b1100 : 4'b0011);
            `HL_CLASS_16: victim_macros = victim_macros | 4'b0001 << line_slot;
            default: victim_macros = victim_macros;
          endcase
        end
      end
    end
  endfunction

  // one way is written back per pass, the lowest with a dirty line
  reg [NUM_WAYS-1:0] wb_onehot;
  reg [NUM_WAYS-1:0] scope_lowest;
  reg dirty_below;
  reg scope_below;
  always @* begin
    dirty_below = 1'b0;
    scope_below = 1'b0;
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      wb_onehot[w] = clean_cmd && dirty_ways[w] && !dirty_below;
      scope_lowest[w] = scope[w] && !scope_below;
      dirty_below = dirty_below || dirty_ways[w];
      scope_below = scope_below || scope[w];
    end
  end

  wire [NUM_WAYS-1:0] drop_ways = !drop_cmd ? {NUM_WAYS{1'b0}}
      : clean_cmd ? wb_onehot | (scope & ~dirty_ways) : scope;
  reg [NUM_WAYS-1:0] way_onehot;

  always @* begin
    way_onehot = {NUM_WAYS{1'b0}};
    way_onehot[way] = 1'b1;
    found = |scope;
    repeat_op = |(dirty_ways & ~wb_onehot) && clean_cmd;
    wb_way = encode(wb_onehot);
    act_way = !by_range ? way : |wb_onehot ? wb_way : encode(scope_lowest);
    if (clear) begin
      wr_ways = way_onehot;
    end else begin
      wr_ways = drop_ways | (drop_cmd ? {NUM_WAYS{1'b0}} : wb_onehot) | unc;
    end
    drop_lines = {LINES{1'b0}};
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      wr_entry[w*ENTRY_W+:ENTRY_W] =
          wr_ways[w] ? written[w*ENTRY_W+:ENTRY_W] : entry[w*ENTRY_W+:ENTRY_W];
      if (drop_ways[w]) drop_lines = drop_lines | resident[w*LINES+:LINES];
    end
  end

  // Every way's victim list is built beside the choice of the way and then selected, so the
  // ranking stays off the path through the tag compare and the lowest dirty way.
  reg [`HL_CLASS_W-1:0] class_select;
  reg [ENTRY_W-1:0] way_state;
  always @* begin
    class_select = {`HL_CLASS_W{1'b0}};
    wb_lines = {LINES{1'b0}};
    wb_macros = {`HL_MACROS_PER_WAY{1'b0}};
    victims = {`HL_VICS_W{1'b0}};
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      way_state = entry[w*ENTRY_W+:ENTRY_W];
      if (wb_onehot[w]) begin
        class_select = class_select | way_state[TAG_W+:`HL_CLASS_W];
        wb_lines = wb_lines | (resident[w*LINES+:LINES] & state_bits(way_state, `HL_LSTATE_DIRTY));
        wb_macros = wb_macros | victim_macros(way_state);
        victims = victims | victim_list(way_state);
      end
    end
    vic_count = {2'b00, wb_lines[0]} + {2'b00, wb_lines[1]} + {2'b00, wb_lines[2]}
        + {2'b00, wb_lines[3]};
  end

  assign wb_class = class_select;

endmodule
