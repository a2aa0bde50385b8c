`include "hl_defs.vh"

module hl_tag_fill #(
    parameter BANK_ID = 0,
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter FB_W = 3,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS),
    parameter TAG_W = 30 - SET_W,
    parameter ENTRY_W = TAG_W + `HL_CLASS_W + `HL_LINE_STATE_W,
    parameter CHECK_W = `HL_SECDED_CHECK_W(ENTRY_W),
    parameter EN_W = NUM_WAYS * ENTRY_W,
    parameter ROW_W = NUM_WAYS * `HL_LINES_PER_SB * `HL_RRPV_W,
    parameter DOP_ENTRY_W = `HL_CLASS_W + `HL_VICS_W + 1 + `HL_IDX_W + `HL_PORT_W + 1 +
    `HL_LINE_ADDR_W + `HL_MASK_W + `HL_LINE_W + `HL_MACROS_PER_WAY + WAY_W + SET_W +
    `HL_DOP_W
) (
    input wire clk,
    input wire rst_n,

    // fill admitted, cycle 0
    input wire adm_valid,
    input wire [`HL_LINE_ADDR_W-1:0] adm_line_addr,
    input wire [`HL_PORT_W-1:0] adm_port,
    input wire [`HL_SIG_W-1:0] adm_signature,
    input wire [FB_W-1:0] adm_fill_id,
    input wire adm_fill_dirty,
    input wire adm_fill_poison,
    input wire adm_fill_comp,
    input wire [`HL_CLASS_W-1:0] adm_fill_class,
    input wire adm_fill_zdet,

    // fill line of the fill admitted in the cycle before
    input wire [`HL_LINE_W-1:0] adm_wdata,

    input wire [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_mask,
    input wire [NUM_WAYS-1:0] way_off,

    // stage state toward the shared tag RAMs, write queues and forwarding
    output wire [5:1] valid,
    output wire [SET_W-1:0] set1,
    output wire [SET_W-1:0] set2,
    output wire [SET_W-1:0] set3,
    output wire [SET_W-1:0] set4,
    output wire [SET_W-1:0] set5,
    output wire [TAG_W-1:0] tag3,
    output wire [TAG_W-1:0] tag4,

    // set state of cycles 3 and 4 after forwarding
    input wire [EN_W-1:0] entry3,
    input wire [ROW_W-1:0] row3,
    input wire [EN_W-1:0] entry4,
    input wire [NUM_WAYS-1:0] match4,
    input wire [NUM_WAYS-1:0] corr4,
    input wire [NUM_WAYS-1:0] unc4,
    input wire [NUM_WAYS*CHECK_W-1:0] syn4,
    input wire [ROW_W-1:0] row4,

    // insertion RRPV, lookup in cycle 3
    output wire lk_valid,
    output wire [`HL_SIG_W-1:0] lk_sig,
    input wire [`HL_RRPV_W-1:0] lk_insert_rrpv,

    // decision, cycle 5
    output wire [NUM_WAYS-1:0] wr_ways,
    output wire [EN_W-1:0] wr_entry,
    output reg wr_row_en,
    output wire [ROW_W-1:0] wr_row,
    output wire dop_a,
    output wire [DOP_ENTRY_W-1:0] dop_a_data,
    output wire dop_b,
    output wire [DOP_ENTRY_W-1:0] dop_b_data,
    output wire fill_done_valid,
    output wire [FB_W-1:0] fill_done_id,
    output wire fill_done_placed,
    output wire vic_alloc_valid,
    output wire [2:0] vic_alloc_count,
    output wire [`HL_LINES_PER_SB*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr,
    output wire [2:0] vb_return,
    output wire dw_valid,
    output wire [WAY_W-1:0] dw_way,
    output wire [`HL_LINES_PER_SB-1:0] dw_lines,
    output wire terr_valid,
    output wire terr_uncorrectable,
    output wire [WAY_W-1:0] terr_way,
    output wire [`HL_SYNDROME_W-1:0] terr_syndrome,
    output wire [`HL_ADDR_W-1:0] terr_addr,
    output wire terr_addr_valid,
    output wire [`HL_EV_W-1:0] ev_pulse
);

  localparam LINES = `HL_LINES_PER_SB;

  // pipeline registers, index = cycle

  reg [5:1] valid_reg;
  reg [SET_W-1:0] set_reg[1:5];
  reg [`HL_LINE_ADDR_W-1:0] line_reg[1:5];
  reg [`HL_PORT_W-1:0] port_reg[1:5];
  reg [`HL_SIG_W-1:0] sig_reg[1:5];
  reg [`HL_LINE_W-1:0] wdata_reg[2:4];

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'b0;
    end else begin
      valid_reg <= {valid_reg[4:1], adm_valid};
    end
    set_reg[1]   <= adm_line_addr[`HL_LINE_IDX_W+2+:SET_W];
    line_reg[1]  <= adm_line_addr;
    port_reg[1]  <= adm_port;
    sig_reg[1]   <= adm_signature;
    wdata_reg[2] <= adm_wdata;
    for (s = 2; s <= 5; s = s + 1) begin
      set_reg[s]  <= set_reg[s-1];
      line_reg[s] <= line_reg[s-1];
      port_reg[s] <= port_reg[s-1];
      sig_reg[s]  <= sig_reg[s-1];
    end
    for (s = 3; s <= 4; s = s + 1) begin
      wdata_reg[s] <= wdata_reg[s-1];
    end
  end

  assign valid = valid_reg;
  assign set1  = set_reg[1];
  assign set2  = set_reg[2];
  assign set3  = set_reg[3];
  assign set4  = set_reg[4];
  assign set5  = set_reg[5];
  assign tag3  = line_reg[3][`HL_LINE_ADDR_W-1-:TAG_W];
  assign tag4  = line_reg[4][`HL_LINE_ADDR_W-1-:TAG_W];

  // placement and decision

  wire decide = valid_reg[4];
  wire fill_dirty4;
  wire fill_poison4;
  wire fill_comp4;
  wire fill_zdet4;
  wire [NUM_WAYS-1:0] alloc_mask4;
  wire n_row_en;
  wire [ROW_W-1:0] n_row;
  wire [WAY_W-1:0] n_way;
  wire [`HL_RESULT_W-1:0] n_result;
  wire n_placed;
  wire n_victim_valid;
  wire [`HL_SB_ADDR_W-1:0] n_victim_sb;
  wire [LINES-1:0] n_victim_lines;
  wire [LINES-1:0] n_victim_dirty;
  wire [LINES-1:0] n_victim_zero;
  wire [LINES*`HL_SLOT_W-1:0] n_victim_slots;
  wire [`HL_CLASS_W-1:0] n_class;
  wire [`HL_SLOT_W-1:0] n_slot;
  wire [NUM_WAYS-1:0] n_invalidate;

  // outputs of other operation kinds, which this way never decides
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_extract;
  wire [`HL_LINE_ADDR_W-1:0] unused_mnt_line;
  wire [LINES-1:0] unused_mnt_wb;
  wire [LINES-1:0] unused_mnt_drop;
  wire unused_mnt_repeat;
  wire unused_mq;
  wire unused_mq_extract;
  wire unused_mq_extract_read;
  wire unused_mq_poison;
  wire unused_release;
  wire unused_rsp_error;
  wire unused_record;
  wire [WAY_W-1:0] unused_way;
  wire unused_mnt_done;
  wire unused_mnt_tag_error;
  wire unused_mnt_repeat5;
  wire [`HL_HIT_MACROS_W-1:0] unused_hit_macros;
  /* verilator lint_on UNUSEDSIGNAL */

  hl_tag_place #(
      .BANK_ID (BANK_ID),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .FB_W    (FB_W)
  ) u_place (
      .clk(clk),
      .rst_n(rst_n),
      .adm_fill_id(adm_fill_id),
      .adm_fill_dirty(adm_fill_dirty),
      .adm_fill_poison(adm_fill_poison),
      .adm_fill_comp(adm_fill_comp),
      .adm_fill_class(adm_fill_class),
      .adm_fill_zdet(adm_fill_zdet),
      .part_mask(part_mask),
      .way_off(way_off),
      .valid3(valid_reg[3]),
      .kind3(`HL_OP_FILL),
      .port3(port_reg[3]),
      .tag3(tag3),
      .entry3(entry3),
      .row3(row3),
      .valid4(decide),
      .kind4(`HL_OP_FILL),
      .set4(set_reg[4]),
      .line4(line_reg[4]),
      .port4(port_reg[4]),
      .index4({`HL_IDX_W{1'b0}}),
      .wdata4(wdata_reg[4]),
      .wmask4({`HL_MASK_W{1'b1}}),
      .way4({WAY_W{1'b0}}),
      .macro4(2'b00),
      .lines4({LINES{1'b0}}),
      .way_is_off4(1'b0),
      .mnt4(4'd0),
      .entry4(entry4),
      .match4(match4),
      .corr4(corr4),
      .unc4(unc4),
      .syn4(syn4),
      .row4(row4),
      .fill_dirty4(fill_dirty4),
      .fill_poison4(fill_poison4),
      .fill_comp4(fill_comp4),
      .fill_zdet4(fill_zdet4),
      .alloc_mask4(alloc_mask4),
      .dec_row_en(n_row_en),
      .dec_row(n_row),
      .dec_way(n_way),
      .dec_result(n_result),
      .dec_placed(n_placed),
      .dec_victim_valid(n_victim_valid),
      .dec_victim_sb(n_victim_sb),
      .dec_victim_lines(n_victim_lines),
      .dec_victim_dirty(n_victim_dirty),
      .dec_victim_zero(n_victim_zero),
      .dec_victim_slots(n_victim_slots),
      .dec_class(n_class),
      .dec_slot(n_slot),
      .dec_extract(unused_extract),
      .dec_invalidate(n_invalidate),
      .dec_mnt_line(unused_mnt_line),
      .dec_mnt_wb(unused_mnt_wb),
      .dec_mnt_drop(unused_mnt_drop),
      .dec_mnt_repeat(unused_mnt_repeat),
      .wr_ways(wr_ways),
      .wr_entry(wr_entry),
      .dop_a(dop_a),
      .dop_a_data(dop_a_data),
      .dop_b(dop_b),
      .dop_b_data(dop_b_data),
      .mq_valid(unused_mq),
      .mq_extract(unused_mq_extract),
      .mq_extract_read(unused_mq_extract_read),
      .mq_poison(unused_mq_poison),
      .fill_done_valid(fill_done_valid),
      .fill_done_id(fill_done_id),
      .fill_done_placed(fill_done_placed),
      .vic_alloc_valid(vic_alloc_valid),
      .vic_alloc_count(vic_alloc_count),
      .vic_alloc_line_addr(vic_alloc_line_addr),
      .res_release(unused_release),
      .res_vb_return(vb_return),
      .res_rsp_error(unused_rsp_error),
      .res_record(unused_record),
      .res_way(unused_way),
      .dw_valid(dw_valid),
      .dw_way(dw_way),
      .dw_lines(dw_lines),
      .mnt_done(unused_mnt_done),
      .mnt_tag_error(unused_mnt_tag_error),
      .mnt_repeat(unused_mnt_repeat5),
      .terr_valid(terr_valid),
      .terr_uncorrectable(terr_uncorrectable),
      .terr_way(terr_way),
      .terr_syndrome(terr_syndrome),
      .terr_addr(terr_addr),
      .terr_addr_valid(terr_addr_valid),
      .ev_pulse(ev_pulse),
      .ev_hit_macros(unused_hit_macros)
  );

  // insertion RRPV

  assign lk_valid = valid_reg[3];
  assign lk_sig   = sig_reg[3];

  // The predicted RRPV replaces the SRRIP value of the decision only in cycle 5, behind a
  // registered select, as in the operation way. The row and its write enable are registered here
  // rather than with the rest of the decision for that reason.
  wire [LINES-1:0] line_onehot4 = {{(LINES - 1) {1'b0}}, 1'b1} << line_reg[4][1:0];
  wire [NUM_WAYS-1:0] way_onehot4 = {{(NUM_WAYS - 1) {1'b0}}, 1'b1} << n_way;
  reg [NUM_WAYS*LINES-1:0] rrpv_field_reg;
  reg [`HL_RRPV_W-1:0] rrpv_value_reg;
  reg [ROW_W-1:0] row_reg;
  reg [ROW_W-1:0] row5;
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      rrpv_field_reg <= {NUM_WAYS * LINES{1'b0}};
      wr_row_en <= 1'b0;
    end else begin
      for (r = 0; r < NUM_WAYS * LINES; r = r + 1) begin
        rrpv_field_reg[r] <= valid_reg[4] && n_row_en && way_onehot4[r/LINES]
            && line_onehot4[r%LINES];
      end
      wr_row_en <= decide && n_row_en;
    end
    rrpv_value_reg <= lk_insert_rrpv;
    row_reg <= n_row;
  end

  always @* begin
    row5 = row_reg;
    for (r = 0; r < NUM_WAYS * LINES; r = r + 1) begin
      if (rrpv_field_reg[r]) row5[r*`HL_RRPV_W+:`HL_RRPV_W] = rrpv_value_reg;
    end
  end

  assign wr_row = row5;

  // log of every decision, read by the bound logger

  hl_tag_log #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .valid(decide),
      .kind(`HL_OP_FILL),
      .set(set_reg[4]),
      .line_addr(line_reg[4]),
      .port(port_reg[4]),
      .index({`HL_IDX_W{1'b0}}),
      .mnt(4'd0),
      .wmask({`HL_MASK_W{1'b1}}),
      .wdata(wdata_reg[4]),
      .fill_dirty(fill_dirty4),
      .fill_poison(fill_poison4),
      .fill_comp(fill_comp4),
      .fill_zdet(fill_zdet4),
      .alloc_mask(alloc_mask4),
      .result(n_result),
      .way(n_way),
      .placed(n_placed),
      .victim_valid(n_victim_valid),
      .victim_sb(n_victim_sb),
      .victim_lines(n_victim_lines),
      .victim_dirty(n_victim_dirty),
      .victim_zero(n_victim_zero),
      .victim_slots(n_victim_slots),
      .line_class(n_class),
      .slot(n_slot),
      .extract(1'b0),
      .invalidate(n_invalidate),
      .mnt_line({`HL_LINE_ADDR_W{1'b0}}),
      .mnt_wb({LINES{1'b0}}),
      .mnt_drop({LINES{1'b0}}),
      .mnt_repeat(1'b0)
  );

endmodule
