`include "hl_defs.vh"

module hl_mnt_path #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter WB_SLOTS = 32,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS)
) (
    input wire clk,
    input wire rst_n,

    // command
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
    input wire [`HL_NUM_MASTERS*WB_SLOTS-1:0] wb_busy,
    input wire [`HL_NUM_MASTERS*WB_SLOTS-1:0] wb_freed,

    // channel as the banks see it
    output wire [`HL_NUM_BANKS-1:0] mnt_valid,
    output wire [`HL_NUM_BANKS-1:0] mnt_ready,
    output wire [`HL_NUM_BANKS*2-1:0] mnt_op,
    output wire [`HL_NUM_BANKS-1:0] mnt_range,
    output wire [`HL_NUM_BANKS-1:0] mnt_clear,
    output wire [`HL_NUM_BANKS*SET_W-1:0] mnt_set,
    output wire [`HL_NUM_BANKS*WAY_W-1:0] mnt_way,
    output wire [`HL_NUM_BANKS-1:0] mnt_passed,
    output wire [`HL_NUM_BANKS-1:0] mnt_error,

    // bank side of every bank
    input wire [`HL_NUM_BANKS*`HL_NUM_PORTS*`HL_LINE_ADDR_W-1:0] req_line_addr,
    output wire [`HL_NUM_BANKS*`HL_NUM_PORTS-1:0] req_hold,
    input wire [`HL_NUM_BANKS-1:0] port_go,
    input wire [`HL_NUM_BANKS*`HL_LINE_ADDR_W-1:0] port_line_addr,
    output wire [`HL_NUM_BANKS*`HL_LINE_ADDR_W-1:0] probe_line_addr,
    output wire [`HL_NUM_BANKS*`HL_LINE_ADDR_W-1:0] probe_mask,
    input wire [`HL_NUM_BANKS-1:0] probe_hit,
    input wire [`HL_NUM_BANKS-1:0] room,
    input wire [`HL_NUM_BANKS-1:0] go,
    output wire [`HL_NUM_BANKS-1:0] request,
    output wire [`HL_NUM_BANKS-1:0] urgent,
    output wire [`HL_NUM_BANKS*2-1:0] op,
    output wire [`HL_NUM_BANKS-1:0] range,
    output wire [`HL_NUM_BANKS-1:0] clear,
    output wire [`HL_NUM_BANKS*`HL_LINE_ADDR_W-1:0] line_addr,
    output wire [`HL_NUM_BANKS*SET_W-1:0] set,
    output wire [`HL_NUM_BANKS*WAY_W-1:0] way,
    input wire [`HL_NUM_BANKS-1:0] done,
    input wire [`HL_NUM_BANKS-1:0] repeat_pass,
    input wire [`HL_NUM_BANKS-1:0] tag_error
);

  localparam LINE_ADDR_W = `HL_LINE_ADDR_W;
  localparam REQ_W = `HL_NUM_PORTS * LINE_ADDR_W;

  wire [`HL_NUM_BANKS*LINE_ADDR_W-1:0] mnt_line_addr;

  hl_csr_mnt #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .WB_SLOTS(WB_SLOTS),
      .SET_W(SET_W),
      .WAY_W(WAY_W)
  ) u_csr_mnt (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_start(cmd_start),
      .cmd_range(cmd_range),
      .cmd_clear(cmd_clear),
      .cmd_op(cmd_op),
      .cmd_base(cmd_base),
      .cmd_limit(cmd_limit),
      .cmd_first(cmd_first),
      .cmd_last(cmd_last),
      .cmd_ways(cmd_ways),
      .cmd_banks(cmd_banks),
      .cmd_busy(cmd_busy),
      .cmd_done(cmd_done),
      .mnt_valid(mnt_valid),
      .mnt_ready(mnt_ready),
      .mnt_op(mnt_op),
      .mnt_range(mnt_range),
      .mnt_clear(mnt_clear),
      .mnt_line_addr(mnt_line_addr),
      .mnt_set(mnt_set),
      .mnt_way(mnt_way),
      .mnt_passed(mnt_passed),
      .wb_busy(wb_busy),
      .wb_freed(wb_freed)
  );

  genvar b;
  generate
    for (b = 0; b < `HL_NUM_BANKS; b = b + 1) begin : g_bank
      hl_bank_mnt #(
          .NUM_SETS(NUM_SETS),
          .NUM_WAYS(NUM_WAYS)
      ) u_bank_mnt (
          .clk(clk),
          .rst_n(rst_n),
          .mnt_valid(mnt_valid[b]),
          .mnt_ready(mnt_ready[b]),
          .mnt_op(mnt_op[b*2+:2]),
          .mnt_range(mnt_range[b]),
          .mnt_clear(mnt_clear[b]),
          .mnt_line_addr(mnt_line_addr[b*LINE_ADDR_W+:LINE_ADDR_W]),
          .mnt_set(mnt_set[b*SET_W+:SET_W]),
          .mnt_way(mnt_way[b*WAY_W+:WAY_W]),
          .req_line_addr(req_line_addr[b*REQ_W+:REQ_W]),
          .req_hold(req_hold[b*`HL_NUM_PORTS+:`HL_NUM_PORTS]),
          .port_go(port_go[b]),
          .port_line_addr(port_line_addr[b*LINE_ADDR_W+:LINE_ADDR_W]),
          .probe_line_addr(probe_line_addr[b*LINE_ADDR_W+:LINE_ADDR_W]),
          .probe_mask(probe_mask[b*LINE_ADDR_W+:LINE_ADDR_W]),
          .probe_hit(probe_hit[b]),
          .room(room[b]),
          .go(go[b]),
          .request(request[b]),
          .urgent(urgent[b]),
          .op(op[b*2+:2]),
          .range(range[b]),
          .clear(clear[b]),
          .line_addr(line_addr[b*LINE_ADDR_W+:LINE_ADDR_W]),
          .set(set[b*SET_W+:SET_W]),
          .way(way[b*WAY_W+:WAY_W]),
          .done(done[b]),
          .repeat_pass(repeat_pass[b]),
          .tag_error(tag_error[b]),
          .mnt_passed(mnt_passed[b]),
          .mnt_error(mnt_error[b])
      );
    end
  endgenerate

endmodule
