`include "hl_defs.vh"

module hl_repl #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS),
    parameter TAG_W = 30 - SET_W,
    parameter ENTRY_W = TAG_W + `HL_CLASS_W + `HL_LINE_STATE_W,
    parameter ROW_W = NUM_WAYS * `HL_LINES_PER_SB * `HL_RRPV_W
) (
    input wire clk,
    input wire rst_n,

    // rrpv rows, read in cycle 1, written in cycle 5
    input wire rd_en,
    input wire [SET_W-1:0] rd_set,
    output wire [ROW_W-1:0] rd_row,
    input wire wr_en,
    input wire [SET_W-1:0] wr_set,
    input wire [ROW_W-1:0] wr_row,

    // scorer, cycle 3
    input wire [NUM_WAYS*ENTRY_W-1:0] score_entry,
    input wire [ROW_W-1:0] score_row,
    input wire [TAG_W-1:0] score_tag,
    input wire [`HL_CLASS_W-1:0] score_class,
    input wire [NUM_WAYS-1:0] score_mask,

    // placement, cycle 4
    output wire place_any,
    output wire [NUM_WAYS-1:0] place_onehot,
    output reg [WAY_W-1:0] place_way,
    output reg [`HL_SLOT_W-1:0] place_slot,
    output wire place_evict,
    output reg [ROW_W-1:0] place_row
);

  localparam LINES = `HL_LINES_PER_SB;
  localparam COST_W = 5;

  // rrpv array
  hl_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(ROW_W)
  ) u_rrpv_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_set),
      .rd_data(rd_row),
      .wr_en(wr_en),
      .wr_addr(wr_set),
      .wr_data(wr_row),
      .sleep(1'b0)
  );

  // cost per way
  reg [NUM_WAYS*COST_W-1:0] cost;
  reg [NUM_WAYS-1:0] held;
  reg [NUM_WAYS*`HL_SLOT_W-1:0] slot;
  reg [NUM_WAYS-1:0] fits;
  reg [NUM_WAYS*LINES-1:0] line_valid;

  reg [ENTRY_W-1:0] entry;
  reg [LINES-1:0] present;
  reg [LINES-1:0] used_slots;
  reg [LINES-1:0] class_slots;
  reg [LINES-1:0] free_slots;
  reg [`HL_SLOT_W-1:0] first_free;
  reg [COST_W-1:0] keep;
  reg [`HL_RRPV_W-1:0] rrpv;
  reg line_valid_bit;
  reg line_zero_bit;
  reg [`HL_SLOT_W-1:0] line_slot;

  always @* begin
    case (score_class)
      `HL_CLASS_64: class_slots = 4'b0001;
      `HL_CLASS_32: class_slots = 4'b0011;
      `HL_CLASS_16: class_slots = 4'b1111;
      default: class_slots = 4'b0000;
    endcase
  end

  integer w;
  integer i;
  always @* begin
    cost = {NUM_WAYS * COST_W{1'b0}};
    held = {NUM_WAYS{1'b0}};
    slot = {NUM_WAYS * `HL_SLOT_W{1'b0}};
    fits = {NUM_WAYS{1'b0}};
    line_valid = {NUM_WAYS * LINES{1'b0}};
    entry = {ENTRY_W{1'b0}};
    present = {LINES{1'b0}};
    used_slots = {LINES{1'b0}};
    free_slots = {LINES{1'b0}};
    first_free = {`HL_SLOT_W{1'b0}};
    keep = {COST_W{1'b0}};
    rrpv = {`HL_RRPV_W{1'b0}};
    line_valid_bit = 1'b0;
    line_zero_bit = 1'b0;
    line_slot = {`HL_SLOT_W{1'b0}};
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      entry = score_entry[w*ENTRY_W+:ENTRY_W];
      used_slots = {LINES{1'b0}};
      keep = {COST_W{1'b0}};
      for (i = 0; i < LINES; i = i + 1) begin
        line_valid_bit = entry[TAG_W+`HL_CLASS_W+i*`HL_LSTATE_W+`HL_LSTATE_VALID];
        line_zero_bit = entry[TAG_W+`HL_CLASS_W+i*`HL_LSTATE_W+`HL_LSTATE_ZERO];
        line_slot = entry[TAG_W+`HL_CLASS_W+i*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W];
        rrpv = score_row[(w*LINES+i)*`HL_RRPV_W+:`HL_RRPV_W];
        present[i] = line_valid_bit | line_zero_bit;
        line_valid[w*LINES+i] = line_valid_bit;
        if (line_valid_bit && !line_zero_bit) begin
          used_slots = used_slots | (4'b0001 << line_slot);
        end
        if (present[i]) begin
          keep = keep + {2'b00, `HL_RRPV_MAX - rrpv};
        end
      end
      free_slots = class_slots & ~used_slots;
      first_free = free_slots[0] ? 2'd0 : free_slots[1] ? 2'd1 : free_slots[2] ? 2'd2 : 2'd3;
      held[w] = |present;
      fits[w] = held[w] && (entry[TAG_W-1:0] == score_tag)
          && (entry[TAG_W+:`HL_CLASS_W] == score_class) && (|free_slots);
      if (fits[w]) begin
        slot[w*`HL_SLOT_W+:`HL_SLOT_W] = first_free;
      end
      if (held[w] && !fits[w]) begin
        cost[w*COST_W+:COST_W] = keep;
      end
    end
  end

  // highest rrpv of a valid line, one bit at a time
  reg [`HL_RRPV_W-1:0] max_rrpv;
  reg [NUM_WAYS*LINES-1:0] still;
  reg [NUM_WAYS*LINES-1:0] next_still;
  integer b;
  integer k;
  always @* begin
    still = line_valid;
    next_still = {NUM_WAYS * LINES{1'b0}};
    max_rrpv = {`HL_RRPV_W{1'b0}};
    for (b = `HL_RRPV_W - 1; b >= 0; b = b - 1) begin
      for (k = 0; k < NUM_WAYS * LINES; k = k + 1) begin
        next_still[k] = still[k] & score_row[k*`HL_RRPV_W+b];
      end
      max_rrpv[b] = |next_still;
      if (max_rrpv[b]) begin
        still = next_still;
      end
    end
  end

  // aged copy of the row, valid lines only
  reg [ROW_W-1:0] aged_row;
  integer n;
  always @* begin
    aged_row = score_row;
    for (n = 0; n < NUM_WAYS * LINES; n = n + 1) begin
      if (line_valid[n]) begin
        aged_row[n*`HL_RRPV_W+:`HL_RRPV_W] = score_row[n*`HL_RRPV_W+:`HL_RRPV_W]
            + (`HL_RRPV_MAX - max_rrpv);
      end
    end
  end

  // cycle 3 to 4
  reg [NUM_WAYS*COST_W-1:0] cost_reg;
  reg [NUM_WAYS-1:0] cand_reg;
  reg [NUM_WAYS-1:0] held_reg;
  reg [NUM_WAYS-1:0] fits_reg;
  reg [NUM_WAYS*`HL_SLOT_W-1:0] slot_reg;
  reg [ROW_W-1:0] row_reg;
  reg [ROW_W-1:0] aged_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_reg <= {NUM_WAYS{1'b0}};
    end else begin
      cand_reg <= score_mask;
    end
    cost_reg <= cost;
    held_reg <= held;
    fits_reg <= fits;
    slot_reg <= slot;
    row_reg <= score_row;
    aged_row_reg <= aged_row;
  end

  // minimum by pairwise comparison, ties to the lower way
  reg [NUM_WAYS-1:0] win;
  integer x;
  integer y;
  always @* begin
    for (x = 0; x < NUM_WAYS; x = x + 1) begin
      win[x] = cand_reg[x];
      for (y = 0; y < NUM_WAYS; y = y + 1) begin
        if (y < x && cand_reg[y] && !(cost_reg[x*COST_W+:COST_W] < cost_reg[y*COST_W+:COST_W])) begin
          win[x] = 1'b0;
        end
        if (y > x && cand_reg[y] && !(cost_reg[x*COST_W+:COST_W] <= cost_reg[y*COST_W+:COST_W])) begin
          win[x] = 1'b0;
        end
      end
    end
  end

  assign place_any = |cand_reg;
  assign place_onehot = win;
  assign place_evict = |(win & held_reg & ~fits_reg);

  integer v;
  always @* begin
    place_way  = {WAY_W{1'b0}};
    place_slot = {`HL_SLOT_W{1'b0}};
    for (v = 0; v < NUM_WAYS; v = v + 1) begin
      if (win[v]) begin
        place_way  = place_way | v[WAY_W-1:0];
        place_slot = place_slot | slot_reg[v*`HL_SLOT_W+:`HL_SLOT_W];
      end
    end
  end

  // evicted lines are cleared, the rest age when the chosen way held lines
  wire age = |(win & held_reg);
  integer z;
  integer j;
  always @* begin
    place_row = row_reg;
    for (z = 0; z < NUM_WAYS; z = z + 1) begin
      for (j = 0; j < LINES; j = j + 1) begin
        if (win[z] && held_reg[z] && !fits_reg[z]) begin
          place_row[(z*LINES+j)*`HL_RRPV_W+:`HL_RRPV_W] = {`HL_RRPV_W{1'b0}};
        end else if (age) begin
          place_row[(z*LINES+j)*`HL_RRPV_W+:`HL_RRPV_W] =
              aged_row_reg[(z*LINES+j)*`HL_RRPV_W+:`HL_RRPV_W];
        end
      end
    end
  end

endmodule
