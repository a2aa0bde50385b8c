`include "hl_defs.vh"

module hl_tag_place #(
    parameter BANK_ID = 0,
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter FB_W = 3,
    parameter MNT_W = 4,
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

    // fill fields of the operation admitted in cycle 0
    input wire [FB_W-1:0] adm_fill_id,
    input wire adm_fill_dirty,
    input wire adm_fill_poison,
    input wire adm_fill_comp,
    input wire [`HL_CLASS_W-1:0] adm_fill_class,
    input wire adm_fill_zdet,

    input wire [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_mask,
    input wire [NUM_WAYS-1:0] way_off,

    // cycle 3
    input wire valid3,
    input wire [`HL_OP_W-1:0] kind3,
    input wire [`HL_PORT_W-1:0] port3,
    input wire [TAG_W-1:0] tag3,
    input wire [EN_W-1:0] entry3,
    input wire [ROW_W-1:0] row3,

    // cycle 4
    input wire valid4,
    input wire [`HL_OP_W-1:0] kind4,
    input wire [SET_W-1:0] set4,
    input wire [`HL_LINE_ADDR_W-1:0] line4,
    input wire [`HL_PORT_W-1:0] port4,
    input wire [`HL_IDX_W-1:0] index4,
    input wire [`HL_LINE_W-1:0] wdata4,
    input wire [`HL_MASK_W-1:0] wmask4,
    input wire [WAY_W-1:0] way4,
    input wire [1:0] macro4,
    input wire [`HL_LINES_PER_SB-1:0] lines4,
    input wire way_is_off4,
    input wire [MNT_W-1:0] mnt4,
    input wire [EN_W-1:0] entry4,
    input wire [NUM_WAYS-1:0] match4,
    input wire [NUM_WAYS-1:0] corr4,
    input wire [NUM_WAYS-1:0] unc4,
    input wire [NUM_WAYS*CHECK_W-1:0] syn4,
    input wire [ROW_W-1:0] row4,

    // fill fields and allocation mask of cycle 4, for the log
    output wire fill_dirty4,
    output wire fill_poison4,
    output wire fill_comp4,
    output wire fill_zdet4,
    output reg [NUM_WAYS-1:0] alloc_mask4,

    // decision, cycle 4
    output wire dec_row_en,
    output wire [ROW_W-1:0] dec_row,
    output wire [WAY_W-1:0] dec_way,
    output wire [`HL_RESULT_W-1:0] dec_result,
    output wire dec_placed,
    output wire dec_victim_valid,
    output wire [`HL_SB_ADDR_W-1:0] dec_victim_sb,
    output wire [`HL_LINES_PER_SB-1:0] dec_victim_lines,
    output wire [`HL_LINES_PER_SB-1:0] dec_victim_dirty,
    output wire [`HL_LINES_PER_SB-1:0] dec_victim_zero,
    output wire [`HL_LINES_PER_SB*`HL_SLOT_W-1:0] dec_victim_slots,
    output wire [`HL_CLASS_W-1:0] dec_class,
    output wire [`HL_SLOT_W-1:0] dec_slot,
    output wire dec_extract,
    output wire [NUM_WAYS-1:0] dec_invalidate,
    output wire [`HL_LINE_ADDR_W-1:0] dec_mnt_line,
    output wire [`HL_LINES_PER_SB-1:0] dec_mnt_wb,
    output wire [`HL_LINES_PER_SB-1:0] dec_mnt_drop,
    output wire dec_mnt_repeat,

    // decision, cycle 5
    output reg [NUM_WAYS-1:0] wr_ways,
    output reg [EN_W-1:0] wr_entry,
    output reg dop_a,
    output reg [DOP_ENTRY_W-1:0] dop_a_data,
    output reg dop_b,
    output reg [DOP_ENTRY_W-1:0] dop_b_data,
    output reg mq_valid,
    output reg mq_extract,
    output reg mq_extract_read,
    output reg mq_poison,
    output reg fill_done_valid,
    output wire [FB_W-1:0] fill_done_id,
    output reg fill_done_placed,
    output reg vic_alloc_valid,
    output reg [2:0] vic_alloc_count,
    output reg [`HL_LINES_PER_SB*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr,
    output reg res_release,
    output reg [2:0] res_vb_return,
    output reg res_rsp_error,
    output reg res_record,
    output reg [WAY_W-1:0] res_way,
    output reg dw_valid,
    output reg [WAY_W-1:0] dw_way,
    output reg [`HL_LINES_PER_SB-1:0] dw_lines,
    output reg mnt_done,
    output reg mnt_tag_error,
    output reg mnt_repeat,
    output reg terr_valid,
    output reg terr_uncorrectable,
    output reg [WAY_W-1:0] terr_way,
    output reg [`HL_SYNDROME_W-1:0] terr_syndrome,
    output reg [`HL_ADDR_W-1:0] terr_addr,
    output reg terr_addr_valid,
    output reg [`HL_EV_W-1:0] ev_pulse,
    output reg [`HL_HIT_MACROS_W-1:0] ev_hit_macros
);

  localparam LINES = `HL_LINES_PER_SB;
  localparam MNT_RANGE = 2;
  localparam MNT_CLEAR = 3;

  // fill fields, index = cycle

  reg [FB_W-1:0] fill_id_reg[1:5];
  reg [5:1] fill_dirty_reg;
  reg [5:1] fill_poison_reg;
  reg [5:1] fill_comp_reg;
  reg [`HL_CLASS_W-1:0] fill_class_reg[1:5];
  reg [5:1] fill_zdet_reg;

  integer s;
  always @(posedge clk) begin
    fill_id_reg[1] <= adm_fill_id;
    fill_dirty_reg[1] <= adm_fill_dirty;
    fill_poison_reg[1] <= adm_fill_poison;
    fill_comp_reg[1] <= adm_fill_comp;
    fill_class_reg[1] <= adm_fill_class;
    fill_zdet_reg[1] <= adm_fill_zdet;
    for (s = 2; s <= 5; s = s + 1) begin
      fill_id_reg[s] <= fill_id_reg[s-1];
      fill_dirty_reg[s] <= fill_dirty_reg[s-1];
      fill_poison_reg[s] <= fill_poison_reg[s-1];
      fill_comp_reg[s] <= fill_comp_reg[s-1];
      fill_class_reg[s] <= fill_class_reg[s-1];
      fill_zdet_reg[s] <= fill_zdet_reg[s-1];
    end
  end

  assign fill_dirty4  = fill_dirty_reg[4];
  assign fill_poison4 = fill_poison_reg[4];
  assign fill_comp4   = fill_comp_reg[4];
  assign fill_zdet4   = fill_zdet_reg[4];
  assign fill_done_id = fill_id_reg[5];

  // cycle 3: placement scoring

  wire [NUM_WAYS-1:0] place_onehot;
  wire [WAY_W-1:0] place_way;
  wire [`HL_SLOT_W-1:0] place_slot;
  wire place_any;
  wire [`HL_PLACE_W-1:0] place_kind;
  wire place_evict;
  wire [LINES-1:0] place_evict_lines;
  wire [`HL_VICS_W-1:0] place_victims;
  wire [ROW_W-1:0] place_row;
  wire [NUM_WAYS-1:0] port_mask3 = part_mask[port3*`HL_WAY_MASK_W+:NUM_WAYS];
  wire [NUM_WAYS-1:0] alloc_mask3 =
      (valid3 && kind3 == `HL_OP_FILL) ? port_mask3 & ~way_off : {NUM_WAYS{1'b0}};

  hl_repl #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_repl (
      .clk(clk),
      .rst_n(rst_n),
      .score_entry(entry3),
      .score_row(row3),
      .score_tag(tag3),
      .score_class(fill_class_reg[3]),
      .score_mask(alloc_mask3),
      .place_any(place_any),
      .place_onehot(place_onehot),
      .place_way(place_way),
      .place_slot(place_slot),
      .place_kind(place_kind),
      .place_evict(place_evict),
      .place_evict_lines(place_evict_lines),
      .place_victims(place_victims),
      .place_row(place_row)
  );

  always @(posedge clk) begin
    alloc_mask4 <= alloc_mask3;
  end

  // cycle 4: decision

  wire n_uncorrectable;
  wire [WAY_W-1:0] n_error_way;
  wire [NUM_WAYS-1:0] n_wr_ways;
  wire [EN_W-1:0] n_wr_entry;
  wire n_dop_a;
  wire [DOP_ENTRY_W-1:0] n_dop_a_data;
  wire n_dop_b;
  wire [DOP_ENTRY_W-1:0] n_dop_b_data;
  wire n_mq;
  wire n_fill_done;
  wire n_vic;
  wire [2:0] n_vic_count;
  wire [LINES*`HL_LINE_ADDR_W-1:0] n_vic_lines;
  wire n_release;
  wire [2:0] n_vb_return;
  wire n_rsp_error;
  wire n_record;
  wire n_dw;
  wire [WAY_W-1:0] n_dw_way;
  wire [LINES-1:0] n_dw_lines;
  wire n_extract_read;
  wire n_extract_poison;
  wire [`HL_EV_W-1:0] n_ev;
  wire [`HL_HIT_MACROS_W-1:0] n_hit_macros;
  wire n_terr;
  wire [`HL_SYNDROME_W-1:0] n_syndrome;
  wire [`HL_ADDR_W-1:0] n_terr_addr;
  wire n_mnt_error;

  hl_tag_decide #(
      .BANK_ID (BANK_ID),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_decide (
      .valid(valid4),
      .kind(kind4),
      .set(set4),
      .line_addr(line4),
      .port(port4),
      .index(index4),
      .wdata(wdata4),
      .wmask(wmask4),
      .fill_dirty(fill_dirty_reg[4]),
      .fill_poison(fill_poison_reg[4]),
      .fill_class(fill_class_reg[4]),
      .way(way4),
      .macro(macro4),
      .lines(lines4),
      .way_is_off(way_is_off4),
      .mnt_op(mnt4[1:0]),
      .mnt_range(mnt4[MNT_RANGE]),
      .mnt_clear(mnt4[MNT_CLEAR]),
      .entry(entry4),
      .match(match4),
      .corr(corr4),
      .unc(unc4),
      .syndrome(syn4),
      .row(row4),
      .place_any(place_any),
      .place_onehot(place_onehot),
      .place_way(place_way),
      .place_slot(place_slot),
      .place_kind(place_kind),
      .place_evict(place_evict),
      .place_evict_lines(place_evict_lines),
      .place_victims(place_victims),
      .place_row(place_row),
      .dec_uncorrectable(n_uncorrectable),
      .dec_error_way(n_error_way),
      .dec_wr_ways(n_wr_ways),
      .dec_wr_entry(n_wr_entry),
      .dec_row_en(dec_row_en),
      .dec_row(dec_row),
      .dec_dop_a(n_dop_a),
      .dec_dop_a_data(n_dop_a_data),
      .dec_dop_b(n_dop_b),
      .dec_dop_b_data(n_dop_b_data),
      .dec_mq(n_mq),
      .dec_fill_done(n_fill_done),
      .dec_placed(dec_placed),
      .dec_vic(n_vic),
      .dec_vic_count(n_vic_count),
      .dec_vic_lines(n_vic_lines),
      .dec_release(n_release),
      .dec_vb_return(n_vb_return),
      .dec_rsp_error(n_rsp_error),
      .dec_record(n_record),
      .dec_way(dec_way),
      .dec_dw(n_dw),
      .dec_dw_way(n_dw_way),
      .dec_dw_lines(n_dw_lines),
      .dec_result(dec_result),
      .dec_victim_valid(dec_victim_valid),
      .dec_victim_sb(dec_victim_sb),
      .dec_victim_lines(dec_victim_lines),
      .dec_victim_dirty(dec_victim_dirty),
      .dec_victim_zero(dec_victim_zero),
      .dec_victim_slots(dec_victim_slots),
      .dec_class(dec_class),
      .dec_slot(dec_slot),
      .dec_extract(dec_extract),
      .dec_extract_read(n_extract_read),
      .dec_extract_poison(n_extract_poison),
      .dec_invalidate(dec_invalidate),
      .dec_ev(n_ev),
      .dec_hit_macros(n_hit_macros),
      .dec_terr(n_terr),
      .dec_syndrome(n_syndrome),
      .dec_terr_addr(n_terr_addr),
      .dec_mnt_line(dec_mnt_line),
      .dec_mnt_wb(dec_mnt_wb),
      .dec_mnt_drop(dec_mnt_drop),
      .dec_mnt_repeat(dec_mnt_repeat),
      .dec_mnt_error(n_mnt_error)
  );

  // cycle 5

  wire maint4 = kind4 == `HL_OP_MAINT;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ways <= {NUM_WAYS{1'b0}};
      dop_a <= 1'b0;
      dop_b <= 1'b0;
      mq_valid <= 1'b0;
      fill_done_valid <= 1'b0;
      vic_alloc_valid <= 1'b0;
      res_release <= 1'b0;
      res_vb_return <= 3'd0;
      res_rsp_error <= 1'b0;
      res_record <= 1'b0;
      dw_valid <= 1'b0;
      terr_valid <= 1'b0;
      ev_pulse <= {`HL_EV_W{1'b0}};
      ev_hit_macros <= {`HL_HIT_MACROS_W{1'b0}};
      mnt_done <= 1'b0;
      mnt_tag_error <= 1'b0;
      mnt_repeat <= 1'b0;
    end else begin
      wr_ways <= valid4 ? n_wr_ways : {NUM_WAYS{1'b0}};
      dop_a <= valid4 && n_dop_a;
      dop_b <= valid4 && n_dop_b;
      mq_valid <= valid4 && n_mq;
      fill_done_valid <= valid4 && n_fill_done;
      vic_alloc_valid <= valid4 && n_vic;
      res_release <= valid4 && n_release;
      res_vb_return <= valid4 ? n_vb_return : 3'd0;
      res_rsp_error <= valid4 && n_rsp_error;
      res_record <= valid4 && n_record;
      dw_valid <= valid4 && n_dw;
      terr_valid <= valid4 && n_terr;
      ev_pulse <= valid4 ? n_ev : {`HL_EV_W{1'b0}};
      ev_hit_macros <= valid4 ? n_hit_macros : {`HL_HIT_MACROS_W{1'b0}};
      mnt_done <= valid4 && maint4;
      mnt_tag_error <= valid4 && maint4 && n_mnt_error;
      mnt_repeat <= valid4 && maint4 && dec_mnt_repeat;
    end
    wr_entry <= n_wr_entry;
    dop_a_data <= n_dop_a_data;
    dop_b_data <= n_dop_b_data;
    mq_extract <= dec_extract;
    mq_extract_read <= n_extract_read;
    mq_poison <= n_extract_poison;
    fill_done_placed <= dec_placed;
    vic_alloc_count <= n_vic_count;
    vic_alloc_line_addr <= n_vic_lines;
    res_way <= dec_way;
    dw_way <= n_dw_way;
    dw_lines <= n_dw_lines;
    terr_uncorrectable <= n_uncorrectable;
    terr_way <= n_error_way;
    terr_syndrome <= n_syndrome;
    terr_addr <= n_terr_addr;
    terr_addr_valid <= !n_uncorrectable;
  end

endmodule
