`include "hl_defs.vh"

module hl_data_evq #(
    parameter SET_W = 10,
    parameter WAY_W = 4,
    parameter DEPTH = 4,
    parameter RECORD_W = 5,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    // every operation that reads macros is stored at the tail, and kept when a macro is in error
    input wire store,
    input wire push,
    input wire [`HL_DOP_W-1:0] push_kind,
    input wire [SET_W-1:0] push_set,
    input wire [WAY_W-1:0] push_way,
    input wire [`HL_LINE_ADDR_W-1:0] push_line_addr,
    input wire [`HL_MACROS_PER_WAY-1:0] push_error,
    input wire [`HL_MACROS_PER_WAY-1:0] push_uncorrectable,
    input wire [`HL_MACROS_PER_WAY*`HL_SYNDROME_W-1:0] push_syndrome,
    input wire push_recorded,
    input wire [RECORD_W-1:0] push_record,
    output wire [COUNT_W-1:0] count,

    // one event per cycle, macro order within an operation
    output wire ecc_valid,
    output wire ecc_uncorrectable,
    output wire [`HL_DOP_W-1:0] ecc_kind,
    output wire [SET_W-1:0] ecc_set,
    output wire [WAY_W-1:0] ecc_way,
    output wire [1:0] ecc_macro,
    output wire [`HL_SYNDROME_W-1:0] ecc_syndrome,
    output wire [`HL_LINE_ADDR_W-1:0] ecc_line_addr,
    output wire ecc_recorded,
    output wire [RECORD_W-1:0] ecc_record,
    output wire ecc_last
);

  localparam MACROS = `HL_MACROS_PER_WAY;
  localparam SYN_W = `HL_SYNDROME_W;
  localparam ENTRY_W = `HL_DOP_W + SET_W + WAY_W + `HL_LINE_ADDR_W + 2 * MACROS + MACROS * SYN_W +
      1 + RECORD_W;
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  // The entry is written before the error check has decided whether it is kept, so that the
  // check drives only the pointers and not the load of every entry. The issue reserves a place
  // for every operation that reads macros, so the tail entry is always free when written.
  reg [PTR_W-1:0] head_ptr_reg;
  reg [PTR_W-1:0] tail_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  wire [DEPTH*ENTRY_W-1:0] entries;
  wire [ENTRY_W-1:0] store_data = {
    push_kind,
    push_set,
    push_way,
    push_line_addr,
    push_error,
    push_uncorrectable,
    push_syndrome,
    push_recorded,
    push_record
  };

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_entry
      localparam [PTR_W-1:0] SLOT_ID = slot;
      reg [ENTRY_W-1:0] entry_reg;

      always @(posedge clk) begin
        if (store && tail_ptr_reg == SLOT_ID) entry_reg <= store_data;
      end

      assign entries[slot*ENTRY_W+:ENTRY_W] = entry_reg;
    end
  endgenerate

  wire [ENTRY_W-1:0] head = entries[head_ptr_reg*ENTRY_W+:ENTRY_W];
  wire empty = count_reg == {COUNT_W{1'b0}};
  wire pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_ptr_reg <= {PTR_W{1'b0}};
      tail_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (pop) head_ptr_reg <= (head_ptr_reg == LAST) ? {PTR_W{1'b0}} : head_ptr_reg + PTR_ONE;
      if (push) tail_ptr_reg <= (tail_ptr_reg == LAST) ? {PTR_W{1'b0}} : tail_ptr_reg + PTR_ONE;
      if (push && !pop) count_reg <= count_reg + COUNT_ONE;
      else if (pop && !push) count_reg <= count_reg - COUNT_ONE;
    end
  end

  assign count = count_reg;

  // head fields
  wire [`HL_DOP_W-1:0] head_kind;
  wire [SET_W-1:0] head_set;
  wire [WAY_W-1:0] head_way;
  wire [`HL_LINE_ADDR_W-1:0] head_line_addr;
  wire [MACROS-1:0] head_error;
  wire [MACROS-1:0] head_uncorrectable;
  wire [MACROS*SYN_W-1:0] head_syndrome;
  wire head_recorded;
  wire [RECORD_W-1:0] head_record;

  assign {head_kind, head_set, head_way, head_line_addr, head_error, head_uncorrectable,
          head_syndrome, head_recorded, head_record} = head;

  // lowest macro not yet reported
  reg [MACROS-1:0] sent_reg;
  wire [MACROS-1:0] left = head_error & ~sent_reg;
  wire [MACROS-1:0] pick = left & (~left + 1'b1);
  wire last = (left & ~pick) == {MACROS{1'b0}};
  reg [1:0] pick_macro;

  integer macro;
  always @(*) begin
    pick_macro = 2'd0;
    for (macro = MACROS - 1; macro >= 0; macro = macro - 1) begin
      if (pick[macro]) pick_macro = macro[1:0];
    end
  end

  wire send = ~empty;
  assign pop = send & last;

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= {MACROS{1'b0}};
    end else if (send) begin
      sent_reg <= last ? {MACROS{1'b0}} : sent_reg | pick;
    end
  end

  // registered event
  reg ecc_valid_reg;
  reg ecc_uncorrectable_reg;
  reg [`HL_DOP_W-1:0] ecc_kind_reg;
  reg [SET_W-1:0] ecc_set_reg;
  reg [WAY_W-1:0] ecc_way_reg;
  reg [1:0] ecc_macro_reg;
  reg [SYN_W-1:0] ecc_syndrome_reg;
  reg [`HL_LINE_ADDR_W-1:0] ecc_line_addr_reg;
  reg ecc_recorded_reg;
  reg [RECORD_W-1:0] ecc_record_reg;
  reg ecc_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_valid_reg <= 1'b0;
      ecc_recorded_reg <= 1'b0;
    end else begin
      ecc_valid_reg <= send;
      ecc_recorded_reg <= send & head_recorded;
    end
  end

  always @(posedge clk) begin
    if (send) begin
      ecc_uncorrectable_reg <= head_uncorrectable[pick_macro];
      ecc_kind_reg <= head_kind;
      ecc_set_reg <= head_set;
      ecc_way_reg <= head_way;
      ecc_macro_reg <= pick_macro;
      ecc_syndrome_reg <= head_syndrome[pick_macro*SYN_W+:SYN_W];
      ecc_line_addr_reg <= head_line_addr;
      ecc_record_reg <= head_record;
      ecc_last_reg <= last;
    end
  end

  assign ecc_valid = ecc_valid_reg;
  assign ecc_uncorrectable = ecc_uncorrectable_reg;
  assign ecc_kind = ecc_kind_reg;
  assign ecc_set = ecc_set_reg;
  assign ecc_way = ecc_way_reg;
  assign ecc_macro = ecc_macro_reg;
  assign ecc_syndrome = ecc_syndrome_reg;
  assign ecc_line_addr = ecc_line_addr_reg;
  assign ecc_recorded = ecc_recorded_reg;
  assign ecc_record = ecc_record_reg;
  assign ecc_last = ecc_last_reg;

endmodule
