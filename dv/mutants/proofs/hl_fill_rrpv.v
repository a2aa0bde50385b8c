`include "hl_defs.vh"

module hl_fill_rrpv #(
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
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // operation way, admitted in cycle 0 and decided in cycle 5
    input wire adm_valid,
    input wire [SET_W-1:0] adm_set,
    input wire [TAG_W-1:0] op_tag3,
    input wire [TAG_W-1:0] op_tag4,
    input wire [NUM_WAYS-1:0] op_wr_ways,
    input wire [EN_W-1:0] op_wr_entry,
    input wire op_row_en,
    input wire [ROW_W-1:0] op_row,
    input wire plain_valid,
    input wire plain_read,
    input wire [1:0] plain_line,
    output wire plain_hit4,

    // fill way
    input wire fadm_valid,
    input wire [`HL_LINE_ADDR_W-1:0] fadm_line_addr,
    input wire [`HL_PORT_W-1:0] fadm_port,
    input wire [`HL_SIG_W-1:0] fadm_signature,
    input wire [FB_W-1:0] fadm_fill_id,
    input wire fadm_fill_dirty,
    input wire fadm_fill_poison,
    input wire fadm_fill_comp,
    input wire [`HL_CLASS_W-1:0] fadm_fill_class,
    input wire fadm_fill_zdet,
    input wire [`HL_LINE_W-1:0] fadm_wdata,
    input wire [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_mask,
    input wire [NUM_WAYS-1:0] way_off,
    input wire [NUM_WAYS-1:0] way_sleep,
    input wire [`HL_RRPV_W-1:0] lk_fill_insert_rrpv,

    // tag write queues and error injection
    input wire [1:0] half_read,
    input wire [1:0] half_write,
    input wire [2*SET_W-1:0] write_set,
    input wire [2*NUM_WAYS-1:0] write_ways,
    input wire [2*EN_W-1:0] write_entry,
    input wire [2*NUM_WAYS-1:0] merge_ways,
    input wire [2*EN_W-1:0] merge_entry,
    input wire inj_arm,
    input wire [`HL_INJ_MASK_W-1:0] inj_mask,
    output wire inj_done,
    output wire [SET_W-1:0] init_set,

    // set state of both ways after forwarding, rows of valid stages only
    output wire [2*EN_W-1:0] entry3,
    output wire [2*ROW_W-1:0] valid_row3,
    output wire [2*EN_W-1:0] entry4,
    output wire [2*NUM_WAYS-1:0] match4,
    output wire [2*NUM_WAYS-1:0] corr4,
    output wire [2*NUM_WAYS-1:0] unc4,
    output wire [2*NUM_WAYS*CHECK_W-1:0] syn4,
    output wire [2*ROW_W-1:0] valid_row4,

    // fill way outputs other than its RRPV write
    output wire [5:1] fill_valid,
    output wire [SET_W-1:0] fill_set1,
    output wire [SET_W-1:0] fill_set2,
    output wire [SET_W-1:0] fill_set3,
    output wire [SET_W-1:0] fill_set4,
    output wire [SET_W-1:0] fill_set5,
    output wire [TAG_W-1:0] fill_tag3,
    output wire [TAG_W-1:0] fill_tag4,
    output wire lk_fill_valid,
    output wire [`HL_SIG_W-1:0] lk_fill_sig,
    output wire [NUM_WAYS-1:0] fill_wr_ways,
    output wire [EN_W-1:0] fill_wr_entry,
    output wire fill_dop_a,
    output wire [DOP_ENTRY_W-1:0] fill_dop_a_data,
    output wire fill_dop_b,
    output wire [DOP_ENTRY_W-1:0] fill_dop_b_data,
    output wire fill_done_valid,
    output wire [FB_W-1:0] fill_done_id,
    output wire fill_done_placed,
    output wire vic_alloc_valid,
    output wire [2:0] vic_alloc_count,
    output wire [`HL_LINES_PER_SB*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr,
    output wire [2:0] vb_return,
    output wire fdw_valid,
    output wire [WAY_W-1:0] fdw_way,
    output wire [`HL_LINES_PER_SB-1:0] fdw_lines,
    output wire fterr_valid,
    output wire fterr_uncorrectable,
    output wire [WAY_W-1:0] fterr_way,
    output wire [`HL_SYNDROME_W-1:0] fterr_syndrome,
    output wire [`HL_ADDR_W-1:0] fterr_addr,
    output wire fterr_addr_valid,
    output wire [`HL_EV_W-1:0] fill_ev_pulse
);

  wire [SET_W-1:0] fadm_set = fadm_line_addr[`HL_LINE_IDX_W+2+:SET_W];

  // admission rules of the bank

  // The two ways admit in one cycle only to sets of different parity. A fill reserves data
  // operations, and none is admitted before the initialization sweep ends.
  always @* begin
    if (adm_valid && fadm_valid) assume (adm_set[0] != fadm_set[0]);
    if (fadm_valid) assume (init_done);
  end

  // operation way stages

  reg [5:1] valid_reg;
  reg [SET_W-1:0] set_reg[1:5];

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'b0;
    end else begin
      valid_reg <= {valid_reg[4:1], adm_valid};
    end
    set_reg[1] <= adm_set;
    for (s = 2; s <= 5; s = s + 1) begin
      set_reg[s] <= set_reg[s-1];
    end
  end

  wire op_src_row_en = valid_reg[5] && op_row_en;

  // A stage of either way forwards a row to a younger stage of its set whether that stage is
  // valid or not, so the copy changes the rows of empty stages. Only valid rows are compared.
  wire [2*ROW_W-1:0] row3;
  wire [2*ROW_W-1:0] row4;

  assign valid_row3 = {{ROW_W{fill_valid[3]}}, {ROW_W{valid_reg[3]}}} & row3;
  assign valid_row4 = {{ROW_W{fill_valid[4]}}, {ROW_W{valid_reg[4]}}} & row4;

  // fill way

  wire fill_row_en;
  wire [ROW_W-1:0] fill_row;

  hl_tag_fill #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .FB_W    (FB_W)
  ) u_fill_way (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(fadm_valid),
      .adm_line_addr(fadm_line_addr),
      .adm_port(fadm_port),
      .adm_signature(fadm_signature),
      .adm_fill_id(fadm_fill_id),
      .adm_fill_dirty(fadm_fill_dirty),
      .adm_fill_poison(fadm_fill_poison),
      .adm_fill_comp(fadm_fill_comp),
      .adm_fill_class(fadm_fill_class),
      .adm_fill_zdet(fadm_fill_zdet),
      .adm_wdata(fadm_wdata),
      .part_mask(part_mask),
      .way_off(way_off),
      .valid(fill_valid),
      .set1(fill_set1),
      .set2(fill_set2),
      .set3(fill_set3),
      .set4(fill_set4),
      .set5(fill_set5),
      .tag3(fill_tag3),
      .tag4(fill_tag4),
      .entry3(entry3[EN_W+:EN_W]),
      .row3(row3[ROW_W+:ROW_W]),
      .entry4(entry4[EN_W+:EN_W]),
      .match4(match4[NUM_WAYS+:NUM_WAYS]),
      .corr4(corr4[NUM_WAYS+:NUM_WAYS]),
      .unc4(unc4[NUM_WAYS+:NUM_WAYS]),
      .syn4(syn4[NUM_WAYS*CHECK_W+:NUM_WAYS*CHECK_W]),
      .row4(row4[ROW_W+:ROW_W]),
      .lk_valid(lk_fill_valid),
      .lk_sig(lk_fill_sig),
      .lk_insert_rrpv(lk_fill_insert_rrpv),
      .wr_ways(fill_wr_ways),
      .wr_entry(fill_wr_entry),
      .wr_row_en(fill_row_en),
      .wr_row(fill_row),
      .dop_a(fill_dop_a),
      .dop_a_data(fill_dop_a_data),
      .dop_b(fill_dop_b),
      .dop_b_data(fill_dop_b_data),
      .fill_done_valid(fill_done_valid),
      .fill_done_id(fill_done_id),
      .fill_done_placed(fill_done_placed),
      .vic_alloc_valid(vic_alloc_valid),
      .vic_alloc_count(vic_alloc_count),
      .vic_alloc_line_addr(vic_alloc_line_addr),
      .vb_return(vb_return),
      .dw_valid(fdw_valid),
      .dw_way(fdw_way),
      .dw_lines(fdw_lines),
      .terr_valid(fterr_valid),
      .terr_uncorrectable(fterr_uncorrectable),
      .terr_way(fterr_way),
      .terr_syndrome(fterr_syndrome),
      .terr_addr(fterr_addr),
      .terr_addr_valid(fterr_addr_valid),
      .ev_pulse(fill_ev_pulse)
  );

  // tag and rrpv arrays of both ways

  hl_tag_read #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .TAG_W   (TAG_W),
      .ENTRY_W (ENTRY_W)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .init_set(init_set),
      .read_valid({fill_valid[1], valid_reg[1]}),
      .read_set({fill_set1, set_reg[1]}),
      .way_off(way_off),
      .way_sleep(way_sleep),
      .half_read(half_read),
      .half_write(half_write),
      .write_set(write_set),
      .write_ways(write_ways),
      .write_entry(write_entry),
      .inj_arm(inj_arm),
      .inj_mask(inj_mask),
      .inj_done(inj_done),
      .src_valid({fill_valid[5], valid_reg[5]}),
      .src_set({fill_set5, set_reg[5]}),
      .src_ways({fill_wr_ways, op_wr_ways}),
      .src_entry({fill_wr_entry, op_wr_entry}),
      .src_row_en({fill_row_en, op_src_row_en}),
      .src_row({fill_row, op_row}),
      .set2({fill_set2, set_reg[2]}),
      .set3({fill_set3, set_reg[3]}),
      .set4({fill_set4, set_reg[4]}),
      .merge_ways(merge_ways),
      .merge_entry(merge_entry),
      .tag3({fill_tag3, op_tag3}),
      .entry3(entry3),
      .row3(row3),
      .plain_valid(plain_valid),
      .plain_read(plain_read),
      .plain_line(plain_line),
      .plain_hit4(plain_hit4),
      .tag4({fill_tag4, op_tag4}),
      .entry4(entry4),
      .match4(match4),
      .corr4(corr4),
      .unc4(unc4),
      .syn4(syn4),
      .row4(row4)
  );

endmodule
