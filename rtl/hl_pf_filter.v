`include "hl_defs.vh"

module hl_pf_filter #(
    parameter ENTRIES = 32,
    parameter ENTRY_W = $clog2(ENTRIES),
    parameter INDEX_W = 8,
    parameter OP_KIND_W = 2,
    parameter TRAINS = 3
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // events, registered here and compared in the next cycle
    input wire op_ev_valid,
    input wire [OP_KIND_W-1:0] op_ev_kind,
    input wire [`HL_LINE_ADDR_W-1:0] op_ev_line_addr,
    input wire fill_ev_valid,
    input wire fill_ev_placed,
    input wire [`HL_LINE_ADDR_W-1:0] fill_ev_line_addr,
    input wire rel_ev_valid,
    input wire [`HL_LINE_ADDR_W-1:0] rel_ev_line_addr,
    input wire drop_ev_valid,
    input wire [`HL_LINE_ADDR_W-1:0] drop_ev_line_addr,

    // superblock compare of the evaluation
    input wire [`HL_SB_ADDR_W-1:0] eval_sb_addr,
    output reg [`HL_LINES_PER_SB-1:0] held,

    // insertion of a candidate
    input wire ins_valid,
    input wire ins_prefetch,
    input wire [`HL_LINE_ADDR_W-1:0] ins_line_addr,
    input wire [INDEX_W-1:0] ins_index,
    output wire room,
    output wire ins_taken,
    output wire [ENTRY_W-1:0] ins_entry,

    // counter training of the matches, in order op way, fill way, release
    output wire [TRAINS-1:0] train_valid,
    output wire [TRAINS-1:0] train_up,
    output wire [TRAINS*INDEX_W-1:0] train_index,

    output wire busy,
    output wire events_pending,
    output wire holding
);

  localparam LINE_W = `HL_LINE_ADDR_W;
  localparam IDX_W = `HL_LINE_IDX_W;
  localparam LINES = `HL_LINES_PER_SB;

  // event slots: op way, fill way, release, admission drop
  localparam EVENTS = 4;
  localparam EV_OP = 0;
  localparam EV_FILL = 1;
  localparam EV_REL = 2;
  localparam EV_DROP = 3;

  localparam [OP_KIND_W-1:0] OP_EV_DEMAND = 2'd0;
  localparam [OP_KIND_W-1:0] OP_EV_NOT_PLACED = 2'd3;

  localparam [ENTRY_W-1:0] ENTRY_ONE = 1;
  localparam [ENTRIES-1:0] ENTRIES_ONE = 1;

  // entries
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] prefetch_reg;
  reg [LINE_W-1:0] line_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] index_reg[0:ENTRIES-1];
  reg [ENTRY_W-1:0] pointer_reg;

  // event registers
  reg [EVENTS-1:0] ev_valid_reg;
  reg [TRAINS-1:0] ev_up_reg;
  reg [TRAINS-1:0] ev_down_reg;
  reg [LINE_W-1:0] ev_line_reg[0:EVENTS-1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ev_valid_reg <= {EVENTS{1'b0}};
    end else begin
      ev_valid_reg <= {drop_ev_valid, rel_ev_valid, fill_ev_valid, op_ev_valid};
    end
    if (op_ev_valid) begin
      ev_line_reg[EV_OP] <= op_ev_line_addr;
      ev_up_reg[EV_OP]   <= op_ev_kind == OP_EV_DEMAND;
      ev_down_reg[EV_OP] <= op_ev_kind == OP_EV_NOT_PLACED;
    end
    if (fill_ev_valid) begin
      ev_line_reg[EV_FILL] <= fill_ev_line_addr;
      ev_up_reg[EV_FILL]   <= 1'b0;
      ev_down_reg[EV_FILL] <= !fill_ev_placed;
    end
    if (rel_ev_valid) begin
      ev_line_reg[EV_REL] <= rel_ev_line_addr;
      ev_up_reg[EV_REL]   <= 1'b0;
      ev_down_reg[EV_REL] <= 1'b1;
    end
    if (drop_ev_valid) ev_line_reg[EV_DROP] <= drop_ev_line_addr;
  end

  // F2 stage
  reg [ENTRIES-1:0] f2_match_reg[0:EVENTS-1];
  reg [EVENTS-1:0] f2_valid_reg;
  reg [TRAINS-1:0] f2_up_reg;
  reg [TRAINS-1:0] f2_down_reg;
  reg [INDEX_W-1:0] f2_index_reg[0:TRAINS-1];

  reg [ENTRIES-1:0] invalidate;
  integer event_id;
  always @* begin
    invalidate = {ENTRIES{1'b0}};
    for (event_id = 0; event_id < EVENTS; event_id = event_id + 1) begin
      invalidate = invalidate | f2_match_reg[event_id];
    end
  end

  // entry choice
  wire [ENTRIES-1:0] free = ~valid_reg;
  wire [ENTRIES-1:0] replaceable = valid_reg & ~prefetch_reg & ~invalidate;
  wire [ENTRIES-1:0] from_pointer = {ENTRIES{1'b1}} << pointer_reg;
  wire [ENTRIES-1:0] replaceable_ahead = replaceable & from_pointer;

  wire [ENTRIES-1:0] lowest_free = free & (~free + ENTRIES_ONE);
  wire [ENTRIES-1:0] lowest_ahead = replaceable_ahead & (~replaceable_ahead + ENTRIES_ONE);
  wire [ENTRIES-1:0] lowest_replaceable = replaceable & (~replaceable + ENTRIES_ONE);
  wire [ENTRIES-1:0] victim = |replaceable_ahead ? lowest_ahead : lowest_replaceable;

  wire any_free = |free;
  assign room = any_free || |replaceable;

  wire insert = ins_valid && room;
  wire replace = insert && !any_free;
  wire [ENTRIES-1:0] take = !insert ? {ENTRIES{1'b0}} : any_free ? lowest_free : victim;

  reg [ENTRY_W-1:0] victim_id;
  reg [ENTRY_W-1:0] free_id;
  integer bit_id;
  always @* begin
    victim_id = {ENTRY_W{1'b0}};
    free_id   = {ENTRY_W{1'b0}};
    for (bit_id = 0; bit_id < ENTRIES; bit_id = bit_id + 1) begin
      if (victim[bit_id]) victim_id = victim_id | bit_id[ENTRY_W-1:0];
      if (lowest_free[bit_id]) free_id = free_id | bit_id[ENTRY_W-1:0];
    end
  end

  assign ins_taken = insert;
  assign ins_entry = any_free ? free_id : victim_id;

  // F1: compare every event with every entry

  // An entry written in this cycle is compared with its new line, so that a demand reaching
  // a line in the cycle of its insertion still finds it, and so that an F2 update can never
  // fall on an entry that replaced the one matched.
  reg [ENTRIES-1:0] f1_match[0:EVENTS-1];
  reg [INDEX_W-1:0] f1_index[0:EVENTS-1];
  reg [EVENTS-1:0] f1_new_match;
  integer f1_event;
  integer f1_entry;
  always @* begin
    for (f1_event = 0; f1_event < EVENTS; f1_event = f1_event + 1) begin
      f1_new_match[f1_event] = ins_line_addr == ev_line_reg[f1_event];
      f1_index[f1_event] = {INDEX_W{1'b0}};
      for (f1_entry = 0; f1_entry < ENTRIES; f1_entry = f1_entry + 1) begin
        if (take[f1_entry]) begin
          f1_match[f1_event][f1_entry] = ev_valid_reg[f1_event] && f1_new_match[f1_event];
        end else begin
          f1_match[f1_event][f1_entry] = ev_valid_reg[f1_event] && valid_reg[f1_entry]
              && !invalidate[f1_entry] && line_reg[f1_entry] == ev_line_reg[f1_event];
        end
        if (f1_match[f1_event][f1_entry]) begin
          f1_index[f1_event] = f1_index[f1_event]
              | (take[f1_entry] ? ins_index : index_reg[f1_entry]);
        end
      end
    end
  end

  // F2 registers
  integer f2_event;
  always @(posedge clk) begin
    for (f2_event = 0; f2_event < EVENTS; f2_event = f2_event + 1) begin
      if (!rst_n || clear) begin
        f2_match_reg[f2_event] <= {ENTRIES{1'b0}};
        f2_valid_reg[f2_event] <= 1'b0;
      end else begin
        f2_match_reg[f2_event] <= f1_match[f2_event];
        f2_valid_reg[f2_event] <= |f1_match[f2_event];
      end
    end
    for (f2_event = 0; f2_event < TRAINS; f2_event = f2_event + 1) begin
      if (|f1_match[f2_event]) begin
        f2_up_reg[f2_event] <= ev_up_reg[f2_event];
        f2_down_reg[f2_event] <= ev_down_reg[f2_event];
        f2_index_reg[f2_event] <= f1_index[f2_event];
      end
    end
  end

  // entries: invalidation, insertion and the replacement pointer
  integer entry_id;
  always @(posedge clk) begin
    for (entry_id = 0; entry_id < ENTRIES; entry_id = entry_id + 1) begin
      if (!rst_n || clear) begin
        valid_reg[entry_id] <= 1'b0;
      end else if (take[entry_id]) begin
        valid_reg[entry_id] <= 1'b1;
      end else if (invalidate[entry_id]) begin
        valid_reg[entry_id] <= 1'b0;
      end
      if (take[entry_id]) begin
        prefetch_reg[entry_id] <= ins_prefetch;
        line_reg[entry_id] <= ins_line_addr;
        index_reg[entry_id] <= ins_index;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pointer_reg <= {ENTRY_W{1'b0}};
    end else if (replace) begin
      pointer_reg <= victim_id + ENTRY_ONE;
    end
  end

  // evaluation compare, without the entries that F2 removes in this cycle
  integer held_entry;
  always @* begin
    held = {LINES{1'b0}};
    for (held_entry = 0; held_entry < ENTRIES; held_entry = held_entry + 1) begin
      if (valid_reg[held_entry] && !invalidate[held_entry]
          && line_reg[held_entry][LINE_W-1:IDX_W] == eval_sb_addr) begin
        held = held | ({{(LINES - 1) {1'b0}}, 1'b1} << line_reg[held_entry][IDX_W-1:0]);
      end
    end
  end

  // training
  genvar train_id;
  generate
    for (train_id = 0; train_id < TRAINS; train_id = train_id + 1) begin : g_train
      assign train_valid[train_id] = f2_valid_reg[train_id]
          && (f2_up_reg[train_id] || f2_down_reg[train_id]);
      assign train_up[train_id] = f2_up_reg[train_id];
      assign train_index[train_id*INDEX_W+:INDEX_W] = f2_index_reg[train_id];
    end
  endgenerate

  assign busy = |ev_valid_reg || |f2_valid_reg;
  assign events_pending = |ev_valid_reg;
  assign holding = |valid_reg;

endmodule
