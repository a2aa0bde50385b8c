`include "hl_defs.vh"

module hl_pf #(
    parameter INDEX_W = 8,
    parameter CTR_W = 3,
    parameter ACC_W = 5,
    parameter DEGREE_W = 2,
    parameter ROOM_W = 2,
    parameter OP_KIND_W = 2,
    parameter UNUSED_W = 3,
    parameter DROP_W = 4,
    parameter ACTION_W = 2,
    parameter TRAINS = 4,
    parameter DELTA_W = 4,
    parameter FILTER_ENTRY_W = 5
) (
    input wire clk,
    input wire rst_n,

    // PF_CTRL fields
    input wire pf_en,
    input wire [`HL_NUM_PORTS-1:0] pf_port_mask,
    input wire [DEGREE_W-1:0] pf_degree,
    input wire [CTR_W-1:0] pf_issue_th,
    input wire [CTR_W-1:0] pf_room_th,

    // trigger record, cycle 5
    input wire trig_valid,
    input wire [`HL_LINE_ADDR_W-1:0] trig_line_addr,
    input wire [`HL_SIG_W-1:0] trig_sig,
    input wire [`HL_PORT_W-1:0] trig_port,
    input wire [`HL_LINES_PER_SB-1:0] trig_cand,
    input wire [ROOM_W-1:0] trig_room,

    // filter events
    input wire op_ev_valid,
    input wire [OP_KIND_W-1:0] op_ev_kind,
    input wire [`HL_LINE_ADDR_W-1:0] op_ev_line_addr,
    input wire fill_ev_valid,
    input wire fill_ev_placed,
    input wire [`HL_LINE_ADDR_W-1:0] fill_ev_line_addr,
    input wire rel_ev_valid,
    input wire [`HL_LINE_ADDR_W-1:0] rel_ev_line_addr,

    // line events, cycle 5
    input wire used_valid,
    input wire [`HL_SIG_W-1:0] used_sig,
    input wire late_valid,
    input wire [UNUSED_W-1:0] unused_count,

    // queue toward admission, cycle 0
    output wire pf_valid,
    output wire [`HL_LINE_ADDR_W-1:0] pf_line_addr,
    output wire [`HL_PORT_W-1:0] pf_port,
    output wire pf_second_valid,
    output wire [`HL_LINE_ADDR_W-1:0] pf_second_line_addr,
    output wire pf_push_valid,
    output wire [`HL_LINE_ADDR_W-1:0] pf_push_line_addr,
    input wire pf_take,
    input wire pf_drop,

    output wire [DROP_W-1:0] ev_pf_dropped,
    output wire busy,
    output wire gate_enable,

    // pfload and pfflush records
    output wire log_load_valid,
    output wire [CTR_W-1:0] log_load_value,
    output wire log_flush_valid,
    output wire [DROP_W-1:0] log_flush_dropped,

    // pft record of an evaluation, or of a trigger lost at a disable
    output wire log_pft_valid,
    output wire log_pft_lost,
    output wire [`HL_LINE_ADDR_W-1:0] log_pft_line_addr,
    output wire [`HL_PORT_W-1:0] log_pft_port,
    output wire [INDEX_W-1:0] log_pft_entry,
    output wire [CTR_W-1:0] log_pft_value,
    output wire [ACC_W-1:0] log_pft_acc,
    output wire [CTR_W-1:0] log_pft_issue,
    output wire [CTR_W-1:0] log_pft_roomth,
    output wire [DEGREE_W-1:0] log_pft_degree,
    output wire [`HL_LINES_PER_SB-1:0] log_pft_cand,
    output wire [ROOM_W-1:0] log_pft_room,
    output wire [`HL_LINES_PER_SB-1:0] log_pft_held,
    output wire [`HL_LINES_PER_SB-1:0] log_pft_queue,
    output wire [`HL_LINES_PER_SB-1:0] log_pft_shadow,

    // pft record of a trigger lost to a full trigger register
    output wire log_lost_valid,
    output wire [`HL_LINE_ADDR_W-1:0] log_lost_line_addr,
    output wire [`HL_PORT_W-1:0] log_lost_port,

    // pfcand record
    output wire log_cand_valid,
    output wire [`HL_LINE_ADDR_W-1:0] log_cand_line_addr,
    output wire [ACTION_W-1:0] log_cand_action,
    output wire log_cand_slot_valid,
    output wire [FILTER_ENTRY_W-1:0] log_cand_slot,

    // pfdrop record, the hold kind comes from admission
    output wire log_drop_valid,
    output wire [`HL_LINE_ADDR_W-1:0] log_drop_line_addr,

    // pfc records, in order op way, used event, fill way, release
    output wire [TRAINS-1:0] log_pfc_valid,
    output wire [TRAINS*INDEX_W-1:0] log_pfc_entry,
    output wire [TRAINS*CTR_W-1:0] log_pfc_value,
    output wire [TRAINS*DELTA_W-1:0] log_pfc_delta
);

  localparam LINE_W = `HL_LINE_ADDR_W;
  localparam SB_W = `HL_SB_ADDR_W;
  localparam IDX_W = `HL_LINE_IDX_W;
  localparam LINES = `HL_LINES_PER_SB;
  localparam PORT_W = `HL_PORT_W;

  // signature counters
  localparam COUNTERS = 1 << INDEX_W;
  localparam [CTR_W-1:0] CTR_RESET = 3'd4;
  localparam [CTR_W-1:0] CTR_MAX = 3'd7;
  localparam SUM_W = CTR_W + 2;
  localparam FILTER_TRAINS = 3;
  localparam [DELTA_W-1:0] DELTA_ONE = 1;

  // accuracy counter and threshold raise
  localparam [ACC_W-1:0] ACC_LOAD = 5'd24;
  localparam [ACC_W-1:0] ACC_MAX = 5'd31;
  localparam [ACC_W-1:0] ACC_HIGH = 5'd16;
  localparam [ACC_W-1:0] ACC_MID = 5'd8;
  localparam ACC_SUM_W = ACC_W + 2;
  localparam [CTR_W-1:0] RAISE_MID = 3'd2;
  localparam [CTR_W-1:0] RAISE_LOW = 3'd4;

  // candidate register, nearest line first
  localparam SLOTS = 3;
  localparam COUNT_W = 2;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [SLOTS*IDX_W-1:0] ORDER_0 = {2'd3, 2'd2, 2'd1};
  localparam [SLOTS*IDX_W-1:0] ORDER_1 = {2'd3, 2'd0, 2'd2};
  localparam [SLOTS*IDX_W-1:0] ORDER_2 = {2'd0, 2'd1, 2'd3};
  localparam [SLOTS*IDX_W-1:0] ORDER_3 = {2'd0, 2'd1, 2'd2};

  // pfcand actions
  localparam [ACTION_W-1:0] ACTION_QUEUE = 2'd0;
  localparam [ACTION_W-1:0] ACTION_SHADOW = 2'd1;
  localparam [ACTION_W-1:0] ACTION_FULL = 2'd2;
  localparam [ACTION_W-1:0] ACTION_NOFILTER = 2'd3;

  // queue
  localparam QUEUE_DEPTH = 8;
  localparam QPTR_W = 3;
  localparam QCOUNT_W = 4;
  localparam [QPTR_W-1:0] QPTR_ONE = 1;
  localparam [QCOUNT_W-1:0] QCOUNT_ONE = 1;
  localparam [QCOUNT_W-1:0] QCOUNT_FULL = 4'd8;

  wire gated_clk;

  // enable edges
  reg  pf_en_reg;
  wire rise = pf_en && !pf_en_reg;
  wire fall = !pf_en && pf_en_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      pf_en_reg <= 1'b0;
    end else begin
      pf_en_reg <= pf_en;
    end
  end

  // trigger register
  reg trig_full_reg;
  reg [LINE_W-1:0] trig_line_reg;
  reg [`HL_SIG_W-1:0] trig_sig_reg;
  reg [PORT_W-1:0] trig_port_reg;
  reg [LINES-1:0] trig_cand_reg;
  reg [ROOM_W-1:0] trig_room_reg;

  reg [COUNT_W-1:0] cand_count_reg;

  wire evaluate = pf_en && trig_full_reg && cand_count_reg == {COUNT_W{1'b0}};
  wire trig_take = trig_valid && pf_en && pf_port_mask[trig_port];
  wire trig_load = trig_take && (!trig_full_reg || evaluate);
  wire trig_lost = trig_take && !trig_load;

  always @(posedge gated_clk) begin
    if (!rst_n || fall) begin
      trig_full_reg <= 1'b0;
    end else if (trig_load) begin
      trig_full_reg <= 1'b1;
    end else if (evaluate) begin
      trig_full_reg <= 1'b0;
    end
    if (trig_load) begin
      trig_line_reg <= trig_line_addr;
      trig_sig_reg  <= trig_sig;
      trig_port_reg <= trig_port;
      trig_cand_reg <= trig_cand;
      trig_room_reg <= trig_room;
    end
  end

  reg lost_valid_reg;
  reg [LINE_W-1:0] lost_line_reg;
  reg [PORT_W-1:0] lost_port_reg;

  always @(posedge gated_clk) begin
    if (!rst_n) begin
      lost_valid_reg <= 1'b0;
    end else begin
      lost_valid_reg <= trig_lost;
    end
    if (trig_lost) begin
      lost_line_reg <= trig_line_addr;
      lost_port_reg <= trig_port;
    end
  end

  // line events and the accuracy counter
  reg used_valid_reg;
  reg [`HL_SIG_W-1:0] used_sig_reg;
  reg late_valid_reg;
  reg [UNUSED_W-1:0] unused_count_reg;
  reg [ACC_W-1:0] acc_reg;

  wire [ACC_SUM_W-1:0] acc_sum = {2'b00, acc_reg} + {{(ACC_SUM_W - 1) {1'b0}}, used_valid_reg}
      + {{(ACC_SUM_W - 1) {1'b0}}, late_valid_reg}
      - {{(ACC_SUM_W - UNUSED_W) {1'b0}}, unused_count_reg};
  wire [ACC_W-1:0] acc_next = acc_sum[ACC_SUM_W-1] ? {ACC_W{1'b0}}
      : acc_sum[ACC_SUM_W-2:ACC_W] != 0 ? ACC_MAX : acc_sum[ACC_W-1:0];

  always @(posedge gated_clk) begin
    if (!rst_n || fall) begin
      used_valid_reg   <= 1'b0;
      late_valid_reg   <= 1'b0;
      unused_count_reg <= {UNUSED_W{1'b0}};
    end else begin
      used_valid_reg   <= pf_en && used_valid;
      late_valid_reg   <= pf_en && late_valid;
      unused_count_reg <= pf_en ? unused_count : {UNUSED_W{1'b0}};
    end
    if (used_valid) used_sig_reg <= used_sig;
    if (!rst_n || rise) begin
      acc_reg <= ACC_LOAD;
    end else begin
      acc_reg <= acc_next;
    end
  end

  // effective thresholds
  wire [CTR_W-1:0] raise = acc_reg >= ACC_HIGH ? {CTR_W{1'b0}}
      : acc_reg >= ACC_MID ? RAISE_MID : RAISE_LOW;
  wire [CTR_W:0] issue_sum = {1'b0, pf_issue_th} + {1'b0, raise};
  wire [CTR_W:0] room_sum = {1'b0, pf_room_th} + {1'b0, raise};
  wire [CTR_W-1:0] issue_th = issue_sum[CTR_W] ? CTR_MAX : issue_sum[CTR_W-1:0];
  wire [CTR_W-1:0] room_th = room_sum[CTR_W] ? CTR_MAX : room_sum[CTR_W-1:0];

  // signature counters
  reg [CTR_W-1:0] ctr_reg[0:COUNTERS-1];

  wire [INDEX_W-1:0] trig_index = trig_sig_reg[INDEX_W-1:0] ^ trig_sig_reg[`HL_SIG_W-1:INDEX_W];
  wire [CTR_W-1:0] trig_value = ctr_reg[trig_index];

  // evaluation
  wire [SB_W-1:0] trig_sb = trig_line_reg[LINE_W-1:IDX_W];
  wire [IDX_W-1:0] demand_idx = trig_line_reg[IDX_W-1:0];
  wire [LINES-1:0] held;

  reg [SLOTS*IDX_W-1:0] order;
  always @* begin
    case (demand_idx)
      2'd0: order = ORDER_0;
      2'd1: order = ORDER_1;
      2'd2: order = ORDER_2;
      default: order = ORDER_3;
    endcase
  end

  wire [IDX_W-1:0] near_0 = order[0+:IDX_W];
  wire [IDX_W-1:0] near_1 = order[IDX_W+:IDX_W];
  wire [IDX_W-1:0] near_2 = order[2*IDX_W+:IDX_W];
  wire [LINES-1:0] open = trig_cand_reg & ~held;
  wire open_0 = open[near_0];
  wire open_1 = open[near_1];
  wire open_2 = open[near_2];

  wire [COUNT_W-1:0] open_count = {1'b0, open_0} + {1'b0, open_1} + {1'b0, open_2};
  wire [IDX_W-1:0] pick_0 = open_0 ? near_0 : open_1 ? near_1 : near_2;
  wire [IDX_W-1:0] pick_1 = open_0 && open_1 ? near_1 : near_2;
  wire [IDX_W-1:0] pick_2 = near_2;

  wire [DEGREE_W-1:0] degree = pf_degree == 2'd0 ? 2'd1 : pf_degree;
  wire [COUNT_W-1:0] selected = open_count < degree ? open_count : degree;
  wire [COUNT_W-1:0] room_count = trig_room_reg < selected ? trig_room_reg : selected;
  wire [COUNT_W-1:0] queued = trig_value >= issue_th ? selected
      : trig_value >= room_th ? room_count : {COUNT_W{1'b0}};

  wire [SLOTS-1:0] slot_selected = {selected == 2'd3, selected >= 2'd2, selected != 2'd0};
  wire [SLOTS-1:0] slot_queued = {queued == 2'd3, queued >= 2'd2, queued != 2'd0};
  wire [LINES-1:0] pick_mask_0 = {{(LINES - 1) {1'b0}}, 1'b1} << pick_0;
  wire [LINES-1:0] pick_mask_1 = {{(LINES - 1) {1'b0}}, 1'b1} << pick_1;
  wire [LINES-1:0] pick_mask_2 = {{(LINES - 1) {1'b0}}, 1'b1} << pick_2;
  wire [LINES-1:0] selected_mask = ({LINES{slot_selected[0]}} & pick_mask_0)
      | ({LINES{slot_selected[1]}} & pick_mask_1) | ({LINES{slot_selected[2]}} & pick_mask_2);
  wire [LINES-1:0] queue_mask = ({LINES{slot_queued[0]}} & pick_mask_0)
      | ({LINES{slot_queued[1]}} & pick_mask_1) | ({LINES{slot_queued[2]}} & pick_mask_2);

  // candidate register
  reg [SLOTS*IDX_W-1:0] cand_idx_reg;
  reg [SLOTS-1:0] cand_queue_reg;
  reg [SB_W-1:0] cand_sb_reg;
  reg [INDEX_W-1:0] cand_index_reg;
  reg [PORT_W-1:0] cand_port_reg;

  reg [QCOUNT_W-1:0] queue_count_reg;
  wire filter_room;

  wire cand_active = pf_en && cand_count_reg != {COUNT_W{1'b0}};
  wire [LINE_W-1:0] cand_line = {cand_sb_reg, cand_idx_reg[IDX_W-1:0]};
  wire cand_to_queue = cand_queue_reg[0];
  wire queue_full = queue_count_reg == QCOUNT_FULL;
  wire push = cand_active && cand_to_queue && !queue_full && filter_room;
  wire insert_valid = cand_active && !(cand_to_queue && queue_full);
  wire cand_drop = cand_active && cand_to_queue && !push;

  always @(posedge gated_clk) begin
    if (!rst_n || fall) begin
      cand_count_reg <= {COUNT_W{1'b0}};
      cand_queue_reg <= {SLOTS{1'b0}};
    end else if (evaluate) begin
      cand_count_reg <= selected;
      cand_queue_reg <= slot_queued;
    end else if (cand_active) begin
      cand_count_reg <= cand_count_reg - COUNT_ONE;
      cand_queue_reg <= {1'b0, cand_queue_reg[SLOTS-1:1]};
    end
    if (evaluate) begin
      cand_idx_reg   <= {pick_2, pick_1, pick_0};
      cand_sb_reg    <= trig_sb;
      cand_index_reg <= trig_index;
      cand_port_reg  <= trig_port_reg;
    end else if (cand_active) begin
      cand_idx_reg <= {{IDX_W{1'b0}}, cand_idx_reg[SLOTS*IDX_W-1:IDX_W]};
    end
  end

  // queue
  reg [LINE_W-1:0] queue_line_reg[0:QUEUE_DEPTH-1];
  reg [PORT_W-1:0] queue_port_reg[0:QUEUE_DEPTH-1];
  reg [QPTR_W-1:0] queue_rd_reg;
  reg [QPTR_W-1:0] queue_wr_reg;

  wire head_valid = pf_en && queue_count_reg != {QCOUNT_W{1'b0}};
  wire pop = head_valid && (pf_take || pf_drop);
  wire adm_drop = head_valid && pf_drop;
  wire [LINE_W-1:0] head_line = queue_line_reg[queue_rd_reg];

  always @(posedge gated_clk) begin
    if (!rst_n || fall) begin
      queue_rd_reg <= {QPTR_W{1'b0}};
      queue_wr_reg <= {QPTR_W{1'b0}};
      queue_count_reg <= {QCOUNT_W{1'b0}};
    end else begin
      if (pop) queue_rd_reg <= queue_rd_reg + QPTR_ONE;
      if (push) queue_wr_reg <= queue_wr_reg + QPTR_ONE;
      if (push && !pop) queue_count_reg <= queue_count_reg + QCOUNT_ONE;
      else if (pop && !push) queue_count_reg <= queue_count_reg - QCOUNT_ONE;
    end
    if (push) begin
      queue_line_reg[queue_wr_reg] <= cand_line;
      queue_port_reg[queue_wr_reg] <= cand_port_reg;
    end
  end

  assign pf_valid = head_valid;
  assign pf_line_addr = head_line;
  assign pf_port = queue_port_reg[queue_rd_reg];
  assign pf_second_valid = pf_en && queue_count_reg > QCOUNT_ONE;
  assign pf_second_line_addr = queue_line_reg[queue_rd_reg+QPTR_ONE];
  assign pf_push_valid = push;
  assign pf_push_line_addr = cand_line;

  // filter
  wire filter_busy;
  wire filter_taken;
  wire [FILTER_ENTRY_W-1:0] filter_entry;
  wire filter_events;
  wire filter_holding;
  wire [FILTER_TRAINS-1:0] filter_train_valid;
  wire [FILTER_TRAINS-1:0] filter_train_up;
  wire [FILTER_TRAINS*INDEX_W-1:0] filter_train_index;

  hl_pf_filter #(
      .ENTRY_W(FILTER_ENTRY_W),
      .INDEX_W(INDEX_W),
      .OP_KIND_W(OP_KIND_W),
      .TRAINS(FILTER_TRAINS)
  ) u_filter (
      .clk(gated_clk),
      .rst_n(rst_n),
      .clear(fall),
      .op_ev_valid(pf_en && op_ev_valid),
      .op_ev_kind(op_ev_kind),
      .op_ev_line_addr(op_ev_line_addr),
      .fill_ev_valid(pf_en && fill_ev_valid),
      .fill_ev_placed(fill_ev_placed),
      .fill_ev_line_addr(fill_ev_line_addr),
      .rel_ev_valid(pf_en && rel_ev_valid),
      .rel_ev_line_addr(rel_ev_line_addr),
      .drop_ev_valid(adm_drop),
      .drop_ev_line_addr(head_line),
      .eval_sb_addr(trig_sb),
      .held(held),
      .ins_valid(insert_valid),
      .ins_prefetch(cand_to_queue),
      .ins_line_addr(cand_line),
      .ins_index(cand_index_reg),
      .room(filter_room),
      .ins_taken(filter_taken),
      .ins_entry(filter_entry),
      .train_valid(filter_train_valid),
      .train_up(filter_train_up),
      .train_index(filter_train_index),
      .busy(filter_busy),
      .events_pending(filter_events),
      .holding(filter_holding)
  );

  // used event: hash in F1, counter up in F2
  reg used_f2_valid_reg;
  reg [INDEX_W-1:0] used_f2_index_reg;

  always @(posedge gated_clk) begin
    if (!rst_n || fall) begin
      used_f2_valid_reg <= 1'b0;
    end else begin
      used_f2_valid_reg <= used_valid_reg;
    end
    if (used_valid_reg)
      used_f2_index_reg <= used_sig_reg[INDEX_W-1:0] ^ used_sig_reg[`HL_SIG_W-1:INDEX_W];
  end

  wire [TRAINS-1:0] train_valid = {
    filter_train_valid[2], filter_train_valid[1], used_f2_valid_reg, filter_train_valid[0]
  };
  wire [TRAINS-1:0] train_up = {filter_train_up[2], filter_train_up[1], 1'b1, filter_train_up[0]};
  wire [TRAINS*INDEX_W-1:0] train_index = {
    filter_train_index[FILTER_TRAINS*INDEX_W-1:INDEX_W],
    used_f2_index_reg,
    filter_train_index[INDEX_W-1:0]
  };

  // counter training, changes to one counter summed before saturation
  reg [TRAINS-1:0] train_lead;
  reg [DELTA_W-1:0] train_delta[0:TRAINS-1];
  reg [CTR_W-1:0] train_value[0:TRAINS-1];
  reg [SUM_W-1:0] train_sum;
  integer lead_id;
  integer other_id;
  always @* begin
    for (lead_id = 0; lead_id < TRAINS; lead_id = lead_id + 1) begin
      train_lead[lead_id]  = train_valid[lead_id];
      train_delta[lead_id] = {DELTA_W{1'b0}};
      for (other_id = 0; other_id < TRAINS; other_id = other_id + 1) begin
        if (train_valid[other_id]
            && train_index[other_id*INDEX_W+:INDEX_W] == train_index[lead_id*INDEX_W+:INDEX_W])
        begin
          if (other_id < lead_id) train_lead[lead_id] = 1'b0;
          train_delta[lead_id] = train_up[other_id] ? train_delta[lead_id] + DELTA_ONE
              : train_delta[lead_id] - DELTA_ONE;
        end
      end
      train_sum = {2'b00, ctr_reg[train_index[lead_id*INDEX_W+:INDEX_W]]}
          + {train_delta[lead_id][DELTA_W-1], train_delta[lead_id]};
      train_value[lead_id] = train_sum[SUM_W-1] ? {CTR_W{1'b0}}
          : train_sum[SUM_W-2:CTR_W] != 0 ? CTR_MAX : train_sum[CTR_W-1:0];
    end
  end

  integer ctr_id;
  integer write_id;
  always @(posedge gated_clk) begin
    for (ctr_id = 0; ctr_id < COUNTERS; ctr_id = ctr_id + 1) begin
      if (!rst_n) begin
        ctr_reg[ctr_id] <= CTR_RESET;
      end else if (rise) begin
        ctr_reg[ctr_id] <= pf_issue_th;
      end else begin
        for (write_id = 0; write_id < TRAINS; write_id = write_id + 1) begin
          if (train_lead[write_id]
              && train_index[write_id*INDEX_W+:INDEX_W] == ctr_id[INDEX_W-1:0]) begin
            ctr_reg[ctr_id] <= train_value[write_id];
          end
        end
      end
    end
  end

  // drops before memory
  localparam DROP_PAD = DROP_W - 1;

  wire [DROP_W-1:0] flush_count = queue_count_reg + {{DROP_PAD{1'b0}}, cand_queue_reg[0]}
      + {{DROP_PAD{1'b0}}, cand_queue_reg[1]} + {{DROP_PAD{1'b0}}, cand_queue_reg[2]};

  assign ev_pf_dropped = fall ? flush_count
      : {{DROP_PAD{1'b0}}, cand_drop} + {{DROP_PAD{1'b0}}, adm_drop};

  // clock gate
  assign busy = trig_full_reg || lost_valid_reg || cand_count_reg != {COUNT_W{1'b0}}
      || queue_count_reg != {QCOUNT_W{1'b0}} || used_valid_reg || late_valid_reg
      || unused_count_reg != {UNUSED_W{1'b0}} || used_f2_valid_reg || filter_busy;

  wire active = !rst_n || pf_en != pf_en_reg || pf_en && (busy || trig_valid || op_ev_valid
      || fill_ev_valid || rel_ev_valid || used_valid || late_valid
      || unused_count != {UNUSED_W{1'b0}});

  hl_clock_gate u_clock_gate (
      .clk(clk),
      .enable(active),
      .test_enable(1'b0),
      .gated_clk(gated_clk)
  );

  assign gate_enable = active;

  // log fields
  assign log_load_valid = rise;
  assign log_load_value = pf_issue_th;
  assign log_flush_valid = fall && (trig_full_reg || cand_count_reg != {COUNT_W{1'b0}}
      || queue_count_reg != {QCOUNT_W{1'b0}} || used_valid_reg || late_valid_reg
      || unused_count_reg != {UNUSED_W{1'b0}} || filter_events || filter_holding);
  assign log_flush_dropped = flush_count;

  assign log_pft_valid = evaluate || fall && trig_full_reg;
  assign log_pft_lost = fall;
  assign log_pft_line_addr = trig_line_reg;
  assign log_pft_port = trig_port_reg;
  assign log_pft_entry = trig_index;
  assign log_pft_value = trig_value;
  assign log_pft_acc = acc_reg;
  assign log_pft_issue = issue_th;
  assign log_pft_roomth = room_th;
  assign log_pft_degree = pf_degree;
  assign log_pft_cand = trig_cand_reg;
  assign log_pft_room = trig_room_reg;
  assign log_pft_held = held & trig_cand_reg;
  assign log_pft_queue = queue_mask;
  assign log_pft_shadow = selected_mask & ~queue_mask;

  assign log_lost_valid = lost_valid_reg;
  assign log_lost_line_addr = lost_line_reg;
  assign log_lost_port = lost_port_reg;

  assign log_cand_valid = cand_active;
  assign log_cand_line_addr = cand_line;
  assign log_cand_action = !cand_to_queue ? (filter_room ? ACTION_SHADOW : ACTION_NOFILTER)
      : push ? ACTION_QUEUE : queue_full ? ACTION_FULL : ACTION_NOFILTER;

  assign log_cand_slot_valid = filter_taken;
  assign log_cand_slot = filter_entry;

  assign log_drop_valid = adm_drop;
  assign log_drop_line_addr = head_line;

  genvar pfc_id;
  generate
    for (pfc_id = 0; pfc_id < TRAINS; pfc_id = pfc_id + 1) begin : g_pfc
      assign log_pfc_valid[pfc_id] = train_lead[pfc_id];
      assign log_pfc_entry[pfc_id*INDEX_W+:INDEX_W] = train_index[pfc_id*INDEX_W+:INDEX_W];
      assign log_pfc_value[pfc_id*CTR_W+:CTR_W] = train_value[pfc_id];
      assign log_pfc_delta[pfc_id*DELTA_W+:DELTA_W] = train_delta[pfc_id];
    end
  endgenerate

endmodule
