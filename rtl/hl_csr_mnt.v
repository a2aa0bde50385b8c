`include "hl_defs.vh"

module hl_csr_mnt #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter WB_SLOTS = 32,
    parameter SET_W = (NUM_SETS > 1) ? $clog2(NUM_SETS) : 1,
    parameter WAY_W = (NUM_WAYS > 1) ? $clog2(NUM_WAYS) : 1
) (
    input wire clk,
    input wire rst_n,

    // command, sampled with cmd_start
    input wire cmd_start,
    input wire cmd_range,
    input wire cmd_clear,
    input wire [1:0] cmd_op,
    input wire [`HL_LINE_ADDR_W-3:0] cmd_base,
    input wire [`HL_LINE_ADDR_W-3:0] cmd_limit,
    input wire [SET_W-1:0] cmd_first,
    input wire [SET_W-1:0] cmd_last,
    input wire [NUM_WAYS-1:0] cmd_ways,
    input wire [`HL_NUM_BANKS-1:0] cmd_banks,
    output wire cmd_busy,
    output wire cmd_done,

    // maintenance channel, one per bank
    output wire [`HL_NUM_BANKS-1:0] mnt_valid,
    input wire [`HL_NUM_BANKS-1:0] mnt_ready,
    output wire [`HL_NUM_BANKS*2-1:0] mnt_op,
    output wire [`HL_NUM_BANKS-1:0] mnt_range,
    output wire [`HL_NUM_BANKS-1:0] mnt_clear,
    output wire [`HL_NUM_BANKS*`HL_LINE_ADDR_W-1:0] mnt_line_addr,
    output wire [`HL_NUM_BANKS*SET_W-1:0] mnt_set,
    output wire [`HL_NUM_BANKS*WAY_W-1:0] mnt_way,
    input wire [`HL_NUM_BANKS-1:0] mnt_passed,

    // write-back slots of both write-back units
    input wire [`HL_NUM_MASTERS*WB_SLOTS-1:0] wb_busy,
    input wire [`HL_NUM_MASTERS*WB_SLOTS-1:0] wb_freed
);

  localparam NUM_BANKS = `HL_NUM_BANKS;
  localparam SB_W = `HL_LINE_ADDR_W - 2;
  localparam GROUP_W = SB_W - 2;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam OUTSTANDING_W = 8;
  localparam PENDING_W = `HL_NUM_MASTERS * WB_SLOTS;
  localparam [SET_W-1:0] SET_ONE = 1;
  localparam [GROUP_W-1:0] GROUP_ONE = 1;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_ONE = 1;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_DRAIN = 2'd2;

  // bank of superblock {group, lane} is lane ^ fold(group)
  function [1:0] fold;
    input [GROUP_W-1:0] group;
    integer field;
    begin
      fold = 2'b00;
      for (field = 0; field < GROUP_W / 2; field = field + 1) fold = fold ^ group[2*field+:2];
    end
  endfunction

  function [WAY_W-1:0] encode_way;
    input [NUM_WAYS-1:0] onehot;
    integer way;
    begin
      encode_way = {WAY_W{1'b0}};
      for (way = 0; way < NUM_WAYS; way = way + 1)
      if (onehot[way]) encode_way = encode_way | way[WAY_W-1:0];
    end
  endfunction

  // command
  reg [1:0] state_reg;
  reg range_reg;
  reg clear_reg;
  reg [1:0] op_reg;

  wire start = cmd_start && state_reg == STATE_IDLE;

  always @(posedge clk) begin
    if (!rst_n) begin
      range_reg <= 1'b0;
      clear_reg <= 1'b0;
      op_reg <= 2'd0;
    end else if (start) begin
      range_reg <= cmd_range;
      clear_reg <= cmd_clear;
      op_reg <= cmd_op;
    end
  end

  // per-bank queues
  wire [NUM_BANKS-1:0] queue_push;
  wire [NUM_BANKS*SB_W-1:0] queue_push_data;
  wire [NUM_BANKS-1:0] queue_full;
  wire [NUM_BANKS-1:0] queue_empty;
  wire [NUM_BANKS*SB_W-1:0] queue_head;
  wire [NUM_BANKS-1:0] handshake = mnt_valid & mnt_ready;

  // range walk, one aligned group of four superblocks per cycle
  reg range_live_reg;
  reg first_group_reg;
  reg [GROUP_W-1:0] group_reg;
  reg [GROUP_W-1:0] last_group_reg;
  reg [1:0] base_lane_reg;
  reg [1:0] limit_lane_reg;

  reg stage_valid_reg;
  reg [GROUP_W-1:0] stage_group_reg;
  reg [1:0] stage_fold_reg;
  reg [3:0] stage_lanes_reg;

  wire last_group = group_reg == last_group_reg;
  wire [3:0] group_lanes;
  wire [NUM_BANKS-1:0] stage_need;
  wire [NUM_BANKS*2-1:0] stage_lane;

  assign group_lanes = (first_group_reg ? (4'b1111 << base_lane_reg) : 4'b1111) &
      (last_group ? (4'b1111 >> ~limit_lane_reg) : 4'b1111);

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_stage
      localparam [1:0] BANK_ID = b;
      assign stage_lane[b*2+:2] = BANK_ID ^ stage_fold_reg;
      assign stage_need[b] = stage_valid_reg && stage_lanes_reg[stage_lane[b*2+:2]];
    end
  endgenerate

  // A group leaves the stage only when every bank it feeds has room, so each
  // bank still sees its superblocks in address order.
  wire stage_go = stage_valid_reg && !(|(stage_need & queue_full));
  wire advance = range_live_reg && (!stage_valid_reg || stage_go);

  always @(posedge clk) begin
    if (!rst_n) begin
      range_live_reg <= 1'b0;
      first_group_reg <= 1'b0;
      group_reg <= {GROUP_W{1'b0}};
      last_group_reg <= {GROUP_W{1'b0}};
      base_lane_reg <= 2'd0;
      limit_lane_reg <= 2'd0;
      stage_valid_reg <= 1'b0;
      stage_group_reg <= {GROUP_W{1'b0}};
      stage_fold_reg <= 2'd0;
      stage_lanes_reg <= 4'd0;
    end else if (start) begin
      range_live_reg <= cmd_range && cmd_limit >= cmd_base;
      first_group_reg <= 1'b1;
      group_reg <= cmd_base[SB_W-1:2];
      last_group_reg <= cmd_limit[SB_W-1:2];
      base_lane_reg <= cmd_base[1:0];
      limit_lane_reg <= cmd_limit[1:0];
    end else begin
      if (advance) begin
        stage_valid_reg <= 1'b1;
        stage_group_reg <= group_reg;
        stage_fold_reg <= fold(group_reg);
        stage_lanes_reg <= group_lanes;
        group_reg <= group_reg + GROUP_ONE;
        first_group_reg <= 1'b0;
        if (last_group) range_live_reg <= 1'b0;
      end else if (stage_go) begin
        stage_valid_reg <= 1'b0;
      end
    end
  end

  // set and way walk, one operation per cycle in each bank
  reg [SET_W-1:0] last_set_reg;
  reg [NUM_WAYS-1:0] ways_reg;
  wire [NUM_BANKS-1:0] walk_active;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_set_reg <= {SET_W{1'b0}};
      ways_reg <= {NUM_WAYS{1'b0}};
    end else if (start) begin
      last_set_reg <= cmd_last;
      ways_reg <= cmd_ways;
    end
  end

  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_walk
      reg active_reg;
      reg [SET_W-1:0] set_reg;
      reg [NUM_WAYS-1:0] ways_left_reg;

      wire [NUM_WAYS-1:0] lowest = ways_left_reg & (~ways_left_reg + {{(NUM_WAYS - 1) {1'b0}}, 1'b1});
      wire [NUM_WAYS-1:0] rest = ways_left_reg & ~lowest;
      wire push = active_reg && !queue_full[b];
      wire [SET_W+WAY_W-1:0] entry = {set_reg, encode_way(lowest)};

      always @(posedge clk) begin
        if (!rst_n) begin
          active_reg <= 1'b0;
          set_reg <= {SET_W{1'b0}};
          ways_left_reg <= {NUM_WAYS{1'b0}};
        end else if (start) begin
          active_reg <= !cmd_range && cmd_banks[b] && cmd_first <= cmd_last && cmd_ways != 0;
          set_reg <= cmd_first;
          ways_left_reg <= cmd_ways;
        end else if (push) begin
          if (rest != {NUM_WAYS{1'b0}}) begin
            ways_left_reg <= rest;
          end else begin
            ways_left_reg <= ways_reg;
            if (set_reg == last_set_reg) active_reg <= 1'b0;
            else set_reg <= set_reg + SET_ONE;
          end
        end
      end

      assign walk_active[b] = active_reg;
      assign queue_push[b] = push || (stage_go && stage_need[b]);
      assign queue_push_data[b*SB_W+:SB_W] = active_reg ?
          {{(SB_W - SET_W - WAY_W) {1'b0}}, entry} : {stage_group_reg, stage_lane[b*2+:2]};
    end
  endgenerate

  // queues and channel outputs
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_queue
      wire [QUEUE_COUNT_W-1:0] unused_count;
      wire [SB_W-1:0] head = queue_head[b*SB_W+:SB_W];

      hl_fifo #(
          .WIDTH(SB_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push(queue_push[b]),
          .push_data(queue_push_data[b*SB_W+:SB_W]),
          .pop(handshake[b]),
          .pop_data(queue_head[b*SB_W+:SB_W]),
          .full(queue_full[b]),
          .empty(queue_empty[b]),
          .count(unused_count)
      );

      assign mnt_valid[b] = !queue_empty[b];
      assign mnt_op[b*2+:2] = op_reg;
      assign mnt_range[b] = range_reg;
      assign mnt_clear[b] = clear_reg;
      assign mnt_line_addr[b*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] =
          range_reg ? {head, 2'b00} : {`HL_LINE_ADDR_W{1'b0}};
      assign mnt_set[b*SET_W+:SET_W] = range_reg ? {SET_W{1'b0}} : head[WAY_W+:SET_W];
      assign mnt_way[b*WAY_W+:WAY_W] = range_reg ? {WAY_W{1'b0}} : head[WAY_W-1:0];
    end
  endgenerate

  // operations sent and not yet passed, per bank
  wire [NUM_BANKS-1:0] outstanding_zero;

  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_outstanding
      reg [OUTSTANDING_W-1:0] count_reg;

      always @(posedge clk) begin
        if (!rst_n) count_reg <= {OUTSTANDING_W{1'b0}};
        else if (handshake[b] && !mnt_passed[b]) count_reg <= count_reg + OUTSTANDING_ONE;
        else if (!handshake[b] && mnt_passed[b]) count_reg <= count_reg - OUTSTANDING_ONE;
      end

      assign outstanding_zero[b] = count_reg == {OUTSTANDING_W{1'b0}};
    end
  endgenerate

  // completion
  reg [PENDING_W-1:0] pending_reg;

  wire generate_idle = !range_live_reg && !stage_valid_reg && !(|walk_active) && (&queue_empty);
  wire passed_all = generate_idle && (&outstanding_zero);

  // The write-back slots are sampled one cycle after the last mnt_passed at
  // the earliest, because a write-back allocated with that pulse shows in
  // wb_busy only from the next cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= STATE_IDLE;
      pending_reg <= {PENDING_W{1'b0}};
    end else begin
      case (state_reg)
        STATE_IDLE: if (start) state_reg <= STATE_RUN;
        STATE_RUN: begin
          if (passed_all) begin
            state_reg   <= STATE_DRAIN;
            pending_reg <= wb_busy & ~wb_freed;
          end
        end
        STATE_DRAIN: begin
          pending_reg <= pending_reg & ~wb_freed;
          if (pending_reg == {PENDING_W{1'b0}}) state_reg <= STATE_IDLE;
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  assign cmd_busy = state_reg != STATE_IDLE;
  assign cmd_done = state_reg == STATE_DRAIN && pending_reg == {PENDING_W{1'b0}};

endmodule
