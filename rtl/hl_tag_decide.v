`include "hl_defs.vh"

module hl_tag_decide #(
    parameter BANK_ID = 0,
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS),
    parameter TAG_W = 30 - SET_W,
    parameter ENTRY_W = TAG_W + `HL_CLASS_W + `HL_LINE_STATE_W,
    parameter CHECK_W = `HL_SECDED_CHECK_W(ENTRY_W),
    parameter ROW_W = NUM_WAYS * `HL_LINES_PER_SB * `HL_RRPV_W,
    parameter DOP_ENTRY_W = `HL_CLASS_W + `HL_VICS_W + 1 + `HL_IDX_W + `HL_PORT_W + 1 + `HL_LINE_ADDR_W +
    `HL_MASK_W
    + `HL_LINE_W + `HL_MACROS_PER_WAY + WAY_W + SET_W +
    `HL_DOP_W
) (
    // operation in cycle 4
    input wire valid,
    input wire [`HL_OP_W-1:0] kind,
    input wire [SET_W-1:0] set,
    input wire [`HL_LINE_ADDR_W-1:0] line_addr,
    input wire [`HL_PORT_W-1:0] port,
    input wire [`HL_IDX_W-1:0] index,
    input wire [`HL_LINE_W-1:0] wdata,
    input wire [`HL_MASK_W-1:0] wmask,
    input wire fill_dirty,
    input wire fill_poison,
    input wire [`HL_CLASS_W-1:0] fill_class,
    input wire [WAY_W-1:0] way,
    input wire [1:0] macro,
    input wire [`HL_LINES_PER_SB-1:0] lines,
    input wire way_is_off,
    input wire [1:0] mnt_op,
    input wire mnt_range,
    input wire mnt_clear,

    // set state after forwarding
    input wire [NUM_WAYS*ENTRY_W-1:0] entry,
    input wire [NUM_WAYS-1:0] match,
    input wire [NUM_WAYS-1:0] corr,
    input wire [NUM_WAYS-1:0] unc,
    input wire [NUM_WAYS*CHECK_W-1:0] syndrome,
    input wire [ROW_W-1:0] row,

    // placement
    input wire place_any,
    input wire [NUM_WAYS-1:0] place_onehot,
    input wire [WAY_W-1:0] place_way,
    input wire [`HL_SLOT_W-1:0] place_slot,
    input wire [`HL_PLACE_W-1:0] place_kind,
    input wire place_evict,
    input wire [`HL_LINES_PER_SB-1:0] place_evict_lines,
    input wire [`HL_VICS_W-1:0] place_victims,
    input wire [ROW_W-1:0] place_row,

    // decision
    output wire dec_uncorrectable,
    output wire [WAY_W-1:0] dec_error_way,
    output reg [NUM_WAYS-1:0] dec_wr_ways,
    output reg [NUM_WAYS*ENTRY_W-1:0] dec_wr_entry,
    output reg dec_row_en,
    output reg [ROW_W-1:0] dec_row,
    output reg dec_dop_a,
    output reg [DOP_ENTRY_W-1:0] dec_dop_a_data,
    output reg dec_dop_b,
    output reg [DOP_ENTRY_W-1:0] dec_dop_b_data,
    output reg dec_mq,
    output reg dec_fill_done,
    output reg dec_placed,
    output reg dec_vic,
    output reg [2:0] dec_vic_count,
    output reg [`HL_LINES_PER_SB*`HL_LINE_ADDR_W-1:0] dec_vic_lines,
    output reg dec_release,
    output reg [2:0] dec_vb_return,
    output reg dec_rsp_error,
    output reg dec_record,
    output reg [WAY_W-1:0] dec_way,
    output reg dec_dw,
    output reg [WAY_W-1:0] dec_dw_way,
    output reg [`HL_LINES_PER_SB-1:0] dec_dw_lines,
    output reg [`HL_RESULT_W-1:0] dec_result,
    output reg dec_victim_valid,
    output reg [`HL_SB_ADDR_W-1:0] dec_victim_sb,
    output reg [`HL_LINES_PER_SB-1:0] dec_victim_lines,
    output reg [`HL_LINES_PER_SB-1:0] dec_victim_dirty,
    output reg [`HL_LINES_PER_SB-1:0] dec_victim_zero,
    output reg [`HL_LINES_PER_SB*`HL_SLOT_W-1:0] dec_victim_slots,
    output reg [`HL_CLASS_W-1:0] dec_class,
    output reg [`HL_SLOT_W-1:0] dec_slot,
    output reg dec_extract,
    output reg dec_extract_read,
    output reg dec_extract_poison,
    output reg [NUM_WAYS-1:0] dec_invalidate,
    output reg [`HL_EV_W-1:0] dec_ev,
    output reg [`HL_HIT_MACROS_W-1:0] dec_hit_macros,
    output reg dec_terr,
    output reg [`HL_SYNDROME_W-1:0] dec_syndrome,
    output reg [`HL_ADDR_W-1:0] dec_terr_addr,
    output reg [`HL_LINE_ADDR_W-1:0] dec_mnt_line,
    output wire [`HL_LINES_PER_SB-1:0] dec_mnt_wb,
    output wire [`HL_LINES_PER_SB-1:0] dec_mnt_drop,
    output wire dec_mnt_repeat,
    output wire dec_mnt_error
);

  localparam LS_LO = TAG_W + `HL_CLASS_W;
  localparam LINES = `HL_LINES_PER_SB;
  localparam integer BANK_INDEX = BANK_ID;
  localparam [1:0] BANK_BITS = BANK_INDEX[1:0];

  // one data-operation entry, in the field order the tag unit unpacks
  function [DOP_ENTRY_W-1:0] dop_entry;
    input [`HL_CLASS_W-1:0] field_class;
    input [`HL_VICS_W-1:0] field_victims;
    input field_poison;
    input [`HL_IDX_W-1:0] field_index;
    input [`HL_PORT_W-1:0] field_port;
    input field_respond;
    input [`HL_LINE_ADDR_W-1:0] field_line;
    input [`HL_MASK_W-1:0] field_mask;
    input [`HL_LINE_W-1:0] field_data;
    input [`HL_MACROS_PER_WAY-1:0] field_macros;
    input [WAY_W-1:0] field_way;
    input [SET_W-1:0] field_set;
    input [`HL_DOP_W-1:0] field_kind;
    begin
      dop_entry = {
        field_class,
        field_victims,
        field_poison,
        field_index,
        field_port,
        field_respond,
        field_line,
        field_mask,
        field_data,
        field_macros,
        field_way,
        field_set,
        field_kind
      };
    end
  endfunction

  function [`HL_LSTATE_W-1:0] lstate;
    input [ENTRY_W-1:0] state_entry;
    input [1:0] line;
    begin
      lstate = state_entry[LS_LO+line*`HL_LSTATE_W+:`HL_LSTATE_W];
    end
  endfunction

  // superblock address from tag, set and the bank fold
  function [`HL_SB_ADDR_W-1:0] rebuild_sb;
    input [TAG_W-1:0] sb_tag;
    input [SET_W-1:0] sb_set;
    reg [`HL_SB_ADDR_W-1:0] sb;
    reg [1:0] fold;
    integer f;
    begin
      sb   = {sb_tag, sb_set, 2'b00};
      fold = BANK_BITS;
      for (f = 1; f < `HL_SB_ADDR_W / 2; f = f + 1) begin
        fold = fold ^ sb[2*f+:2];
      end
      rebuild_sb = {sb[`HL_SB_ADDR_W-1:2], fold};
    end
  endfunction

  function [`HL_MACROS_PER_WAY-1:0] slot_macros;
    input [`HL_CLASS_W-1:0] class_code;
    input [`HL_SLOT_W-1:0] slot;
    begin
      case (class_code)
        `HL_CLASS_64: slot_macros = 4'b1111;
        `HL_CLASS_32: slot_macros = slot[0] ? 4'b1100 : 4'b0011;
        `HL_CLASS_16: slot_macros = 4'b0001 << slot;
        default: slot_macros = 4'b0000;
      endcase
    end
  endfunction

  // a payload is copied to every slot, the macro enables pick the slot
  function [`HL_LINE_W-1:0] slot_data;
    input [`HL_CLASS_W-1:0] class_code;
    input [`HL_LINE_W-1:0] data;
    begin
      case (class_code)
        `HL_CLASS_32: slot_data = {2{data[0+:2*`HL_MACRO_DATA_W]}};
        `HL_CLASS_16: slot_data = {4{data[0+:`HL_MACRO_DATA_W]}};
        default: slot_data = data;
      endcase
    end
  endfunction

  wire [1:0] line4 = line_addr[1:0];
  wire [TAG_W-1:0] tag4 = line_addr[`HL_LINE_ADDR_W-1-:TAG_W];
  wire any_unc4 = |unc;
  wire any_corr4 = |corr;
  wire full_write4 = &wmask;

  // hit way and its entry
  reg [NUM_WAYS-1:0] hit_vec;
  reg [WAY_W-1:0] hit_way;
  reg [ENTRY_W-1:0] hit_entry;
  reg [ENTRY_W-1:0] place_entry;
  reg [ENTRY_W-1:0] op_way_entry;
  reg [WAY_W-1:0] unc_way;
  reg [WAY_W-1:0] corr_way;
  reg unc_found;
  reg corr_found;
  integer h;
  always @* begin
    hit_way = {WAY_W{1'b0}};
    hit_entry = {ENTRY_W{1'b0}};
    place_entry = {ENTRY_W{1'b0}};
    op_way_entry = entry[way*ENTRY_W+:ENTRY_W];
    unc_way = {WAY_W{1'b0}};
    corr_way = {WAY_W{1'b0}};
    unc_found = 1'b0;
    corr_found = 1'b0;
    for (h = 0; h < NUM_WAYS; h = h + 1) begin
      hit_vec[h] = match[h] && (entry[h*ENTRY_W+LS_LO+line4*`HL_LSTATE_W+`HL_LSTATE_VALID]
          || entry[h*ENTRY_W+LS_LO+line4*`HL_LSTATE_W+`HL_LSTATE_ZERO]);
      if (hit_vec[h]) begin
        hit_way   = hit_way | h[WAY_W-1:0];
        hit_entry = hit_entry | entry[h*ENTRY_W+:ENTRY_W];
      end
      if (place_onehot[h]) begin
        place_entry = place_entry | entry[h*ENTRY_W+:ENTRY_W];
      end
      if (unc[h] && !unc_found) begin
        unc_way   = h[WAY_W-1:0];
        unc_found = 1'b1;
      end
      if (corr[h] && !corr_found) begin
        corr_way   = h[WAY_W-1:0];
        corr_found = 1'b1;
      end
    end
  end

  wire hit4 = |hit_vec;
  wire hit_poison = hit_entry[LS_LO+line4*`HL_LSTATE_W+`HL_LSTATE_POISON];
  wire [`HL_SLOT_W-1:0] hit_slot = hit_entry[LS_LO+line4*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W];
  wire hit_zero = hit_entry[LS_LO+line4*`HL_LSTATE_W+`HL_LSTATE_ZERO];
  wire [`HL_CLASS_W-1:0] hit_class = hit_zero ? `HL_CLASS_NONE : hit_entry[TAG_W+:`HL_CLASS_W];
  wire [`HL_MACROS_PER_WAY-1:0] hit_macros = slot_macros(hit_class, hit_slot);
  wire fill_zero = fill_class == `HL_CLASS_NONE;
  wire hit_extract = hit_zero || hit_class == `HL_CLASS_32 || hit_class == `HL_CLASS_16;

  reg [`HL_MACROS_PER_WAY-1:0] write_macros;
  integer m;
  always @* begin
    for (m = 0; m < `HL_MACROS_PER_WAY; m = m + 1) begin
      write_macros[m] = |wmask[m*16+:16];
    end
  end

  // maintenance, formed beside the request decision
  wire [NUM_WAYS-1:0] mnt_wr_ways;
  wire [NUM_WAYS*ENTRY_W-1:0] mnt_wr_entry;
  wire mnt_found;
  wire [WAY_W-1:0] mnt_act_way;
  wire [WAY_W-1:0] mnt_wb_way;
  wire [`HL_CLASS_W-1:0] mnt_wb_class;
  wire [`HL_VICS_W-1:0] mnt_victims;
  wire [`HL_MACROS_PER_WAY-1:0] mnt_macros;
  wire [2:0] mnt_vic_count;

  hl_tag_mnt #(
      .NUM_WAYS(NUM_WAYS),
      .TAG_W(TAG_W),
      .ENTRY_W(ENTRY_W)
  ) u_mnt (
      .op(mnt_op),
      .range(mnt_range),
      .clear(mnt_clear),
      .way(way),
      .entry(entry),
      .match(match),
      .unc(unc),
      .wr_ways(mnt_wr_ways),
      .wr_entry(mnt_wr_entry),
      .found(mnt_found),
      .act_way(mnt_act_way),
      .wb_way(mnt_wb_way),
      .wb_class(mnt_wb_class),
      .victims(mnt_victims),
      .wb_macros(mnt_macros),
      .vic_count(mnt_vic_count),
      .wb_lines(dec_mnt_wb),
      .drop_lines(dec_mnt_drop),
      .repeat_op(dec_mnt_repeat)
  );

  // a clear ignores what the RAM returned, errors included
  wire maint = kind == `HL_OP_MAINT;
  wire errors_seen = !(maint && mnt_clear);
  wire [`HL_SB_ADDR_W-1:0] held_sb = rebuild_sb(op_way_entry[TAG_W-1:0], set);
  wire [`HL_SB_ADDR_W-1:0] mnt_sb = mnt_range ? line_addr[`HL_LINE_ADDR_W-1:`HL_LINE_IDX_W] : held_sb;

  assign dec_mnt_error = any_unc4 && errors_seen;

  // decision by operation kind
  reg [ENTRY_W-1:0] new_entry;
  reg [`HL_LSTATE_W-1:0] new_state;
  reg [LINES-1:0] poison_lines;
  reg [`HL_MACROS_PER_WAY-1:0] victim_macros;
  integer l;
  integer e;

  always @* begin
    dec_wr_ways = {NUM_WAYS{1'b0}};
    dec_wr_entry = entry;
    dec_row_en = 1'b0;
    dec_row = row;
    dec_dop_a = 1'b0;
    dec_dop_a_data = {DOP_ENTRY_W{1'b0}};
    dec_dop_b = 1'b0;
    dec_dop_b_data = {DOP_ENTRY_W{1'b0}};
    dec_mq = 1'b0;
    dec_fill_done = 1'b0;
    dec_placed = 1'b0;
    dec_vic = 1'b0;
    dec_vic_count = 3'd0;
    dec_vic_lines = {LINES * `HL_LINE_ADDR_W{1'b0}};
    dec_victim_zero = {LINES{1'b0}};
    dec_victim_slots = {LINES * `HL_SLOT_W{1'b0}};
    dec_class = `HL_CLASS_64;
    dec_slot = {`HL_SLOT_W{1'b0}};
    dec_extract = 1'b0;
    dec_extract_read = 1'b0;
    dec_extract_poison = 1'b0;
    dec_release = 1'b0;
    dec_vb_return = 3'd0;
    dec_rsp_error = 1'b0;
    dec_record = 1'b0;
    dec_way = {WAY_W{1'b0}};
    dec_dw = 1'b0;
    dec_dw_way = {WAY_W{1'b0}};
    dec_dw_lines = {LINES{1'b0}};
    dec_result = `HL_RESULT_NONE;
    dec_victim_valid = 1'b0;
    dec_victim_sb = {`HL_SB_ADDR_W{1'b0}};
    dec_victim_lines = {LINES{1'b0}};
    dec_victim_dirty = {LINES{1'b0}};
    dec_invalidate = {NUM_WAYS{1'b0}};
    dec_ev = {`HL_EV_W{1'b0}};
    dec_hit_macros = {`HL_HIT_MACROS_W{1'b0}};
    dec_terr = 1'b0;
    dec_syndrome = {`HL_SYNDROME_W{1'b0}};
    dec_terr_addr = {`HL_ADDR_W{1'b0}};
    dec_mnt_line = {`HL_LINE_ADDR_W{1'b0}};
    new_entry = {ENTRY_W{1'b0}};
    new_state = {`HL_LSTATE_W{1'b0}};
    poison_lines = {LINES{1'b0}};
    victim_macros = {`HL_MACROS_PER_WAY{1'b0}};

    if (valid) begin
      // tag error report, scrubs excluded
      if (kind != `HL_OP_SCRUB_TAG && errors_seen && (any_unc4 || any_corr4)) begin
        dec_terr = 1'b1;
        if (any_unc4) begin
          dec_syndrome[CHECK_W-1:0] = syndrome[unc_way*CHECK_W+:CHECK_W];
        end else begin
          dec_syndrome[CHECK_W-1:0] = syndrome[corr_way*CHECK_W+:CHECK_W];
          dec_terr_addr = {
            rebuild_sb(entry[corr_way*ENTRY_W+:TAG_W], set),
            {(`HL_LINE_IDX_W + `HL_OFFSET_W) {1'b0}}
          };
        end
      end

      // every record that sees an uncorrectable entry names the ways the tag scrub invalidates
      if (any_unc4 && errors_seen) begin
        dec_result = `HL_RESULT_TAG_ERROR;
        dec_invalidate = unc;
      end

      case (kind)
        `HL_OP_READ, `HL_OP_WRITE: begin
          if (any_unc4) begin
            dec_result = `HL_RESULT_TAG_ERROR;
            dec_rsp_error = 1'b1;
            dec_release = 1'b1;
          end else if (hit4) begin
            dec_result = `HL_RESULT_HIT;
            dec_way = hit_way;
            dec_class = hit_class;
            dec_slot = hit_zero ? {`HL_SLOT_W{1'b0}} : hit_slot;
            if (kind == `HL_OP_WRITE && hit_extract) begin
              // the line leaves its way and its MSHR takes the write, as for a miss
              dec_ev[`HL_EV_WRITE_HIT] = 1'b1;
              dec_extract = 1'b1;
              dec_extract_read = !hit_zero && !full_write4;
              dec_extract_poison = hit_poison && !full_write4;
              dec_mq = 1'b1;
              dec_release = 1'b1;
              new_entry = hit_entry;
              new_entry[LS_LO+line4*`HL_LSTATE_W+:`HL_LSTATE_W] = {`HL_LSTATE_W{1'b0}};
              if (!place_entry_valid(new_entry)) new_entry[TAG_W+:`HL_CLASS_W] = `HL_CLASS_NONE;
              dec_wr_entry[hit_way*ENTRY_W+:ENTRY_W] = new_entry;
              dec_wr_ways[hit_way] = 1'b1;
              dec_dop_b = dec_extract_read;
              dec_record = dec_extract_read;
              dec_dop_b_data = dop_entry(
                hit_class,
                {`HL_VICS_W{1'b0}},
                1'b0,
                {`HL_IDX_W{1'b0}},
                {`HL_PORT_W{1'b0}},
                1'b1,
                line_addr,
                {`HL_MASK_W{1'b0}},
                {`HL_LINE_W{1'b0}},
                hit_macros,
                hit_way,
                set,
                `HL_DOP_EXTRACT
              );
            end else if (kind == `HL_OP_READ) begin
              dec_record = 1'b1;
              dec_row_en = 1'b1;
              dec_row[(hit_way*LINES+{30'd0, line4})*`HL_RRPV_W+:`HL_RRPV_W] = `HL_RRPV_HIT;
              dec_dop_b = 1'b1;
              dec_ev[`HL_EV_READ_HIT] = 1'b1;
              dec_hit_macros = {2'b00, hit_macros[0]} + {2'b00, hit_macros[1]} + {2'b00, hit_macros[2]}
                  + {2'b00, hit_macros[3]};
              dec_dop_b_data = dop_entry(
                hit_class,
                {`HL_VICS_W{1'b0}},
                hit_poison,
                index,
                port,
                1'b1,
                line_addr,
                {`HL_MASK_W{1'b0}},
                {`HL_LINE_W{1'b0}},
                hit_macros,
                hit_way,
                set,
                `HL_DOP_READ
              );
            end else begin
              dec_record = 1'b1;
              dec_row_en = 1'b1;
              dec_row[(hit_way*LINES+{30'd0, line4})*`HL_RRPV_W+:`HL_RRPV_W] = `HL_RRPV_HIT;
              dec_dop_b = 1'b1;
              dec_ev[`HL_EV_WRITE_HIT] = 1'b1;
              new_entry = hit_entry;
              new_entry[LS_LO+line4*`HL_LSTATE_W+`HL_LSTATE_DIRTY] = 1'b1;
              if (full_write4) begin
                new_entry[LS_LO+line4*`HL_LSTATE_W+`HL_LSTATE_POISON] = 1'b0;
              end
              dec_wr_entry[hit_way*ENTRY_W+:ENTRY_W] = new_entry;
              dec_wr_ways[hit_way] = new_entry != hit_entry;

              // A partial write leaves the line in older error records, so a failing read still
              // poisons it, also when the write rewrites the failing macro whole.
              dec_dw = full_write4;
              dec_dw_way = hit_way;
              dec_dw_lines[line4] = 1'b1;
              dec_dop_b_data = dop_entry(
                hit_class,
                {`HL_VICS_W{1'b0}},
                hit_poison,
                index,
                port,
                1'b1,
                line_addr,
                wmask,
                wdata,
                write_macros & hit_macros,
                hit_way,
                set,
                `HL_DOP_WRITE
              );
            end
          end else begin
            dec_result = `HL_RESULT_MISS;
            dec_mq = 1'b1;
            dec_release = 1'b1;
            if (kind == `HL_OP_READ) begin
              dec_ev[`HL_EV_READ_MISS] = 1'b1;
            end else begin
              dec_ev[`HL_EV_WRITE_MISS] = 1'b1;
            end
          end
        end

        `HL_OP_FILL: begin
          dec_fill_done = 1'b1;
          dec_vb_return = 3'd4;
          if (any_unc4) begin
            dec_result = `HL_RESULT_TAG_ERROR;
          end else if (place_any) begin
            dec_placed = 1'b1;
            dec_way = place_way;
            dec_class = fill_class;
            dec_slot = place_slot;
            dec_ev[`HL_EV_FILL] = 1'b1;

            // evicted lines leave the tag now, the dirty ones go to the write-back unit
            dec_victim_sb = rebuild_sb(place_entry[TAG_W-1:0], set);
            if (place_evict) begin
              dec_victim_valid = 1'b1;
              for (l = 0; l < LINES; l = l + 1) begin
                new_state = lstate(place_entry, l[1:0]);
                if (place_evict_lines[l]) begin
                  dec_victim_lines[l] = new_state[`HL_LSTATE_VALID];
                  dec_victim_zero[l]  = new_state[`HL_LSTATE_ZERO];
                  dec_victim_dirty[l] = new_state[`HL_LSTATE_DIRTY];
                  if (new_state[`HL_LSTATE_VALID]) begin
                    dec_victim_slots[l*`HL_SLOT_W+:`HL_SLOT_W] =
                        new_state[`HL_LSTATE_SLOT+:`HL_SLOT_W];
                  end
                end
              end
            end
            for (l = 0; l < LINES; l = l + 1) begin
              if (place_victims[l*`HL_VIC_W+`HL_VIC_VALID]) begin
                dec_vic = 1'b1;
                dec_vic_count = dec_vic_count + 3'd1;
                dec_vic_lines[l*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] = {
                  dec_victim_sb, place_victims[l*`HL_VIC_W+`HL_VIC_LINE+:2]
                };
                if (!place_victims[l*`HL_VIC_W+`HL_VIC_ZERO]) begin
                  victim_macros = victim_macros | slot_macros(
                      place_entry[TAG_W+:`HL_CLASS_W], place_victims[l*`HL_VIC_W+`HL_VIC_SLOT+:2]);
                end
              end
            end
            dec_vb_return = 3'd4 - dec_vic_count;

            // one read of the way for every dirty victim, dirty zero lines need no macro
            if (dec_vic) begin
              dec_dop_a = 1'b1;
              dec_dop_a_data = dop_entry(
                place_entry[TAG_W+:`HL_CLASS_W],
                place_victims,
                1'b0,
                {`HL_IDX_W{1'b0}},
                {`HL_PORT_W{1'b0}},
                1'b0,
                dec_vic_lines[0+:`HL_LINE_ADDR_W],
                {`HL_MASK_W{1'b0}},
                {`HL_LINE_W{1'b0}},
                victim_macros,
                place_way,
                set,
                `HL_DOP_VICTIM
              );
            end

            // new entry
            case (place_kind)
              `HL_PLACE_SLOT: begin
                new_entry = place_entry;
                for (l = 0; l < LINES; l = l + 1) begin
                  if (place_evict_lines[l]) begin
                    new_entry[LS_LO+l*`HL_LSTATE_W+:`HL_LSTATE_W] = {`HL_LSTATE_W{1'b0}};
                  end
                end
              end
              `HL_PLACE_OPEN: begin
                new_entry = place_entry_held(place_entry) ? place_entry : {ENTRY_W{1'b0}};
                new_entry[TAG_W-1:0] = tag4;
                new_entry[TAG_W+:`HL_CLASS_W] = fill_class;
              end
              `HL_PLACE_JOIN: begin
                new_entry = place_entry;
              end
              default: begin
                new_entry = {ENTRY_W{1'b0}};
                new_entry[TAG_W-1:0] = tag4;
                new_entry[TAG_W+:`HL_CLASS_W] = fill_class;
              end
            endcase
            new_state = {`HL_LSTATE_W{1'b0}};
            new_state[`HL_LSTATE_VALID] = !fill_zero;
            new_state[`HL_LSTATE_ZERO] = fill_zero;
            new_state[`HL_LSTATE_DIRTY] = fill_dirty;
            new_state[`HL_LSTATE_POISON] = fill_poison;
            new_state[`HL_LSTATE_SLOT+:`HL_SLOT_W] = place_slot;
            new_entry[LS_LO+line4*`HL_LSTATE_W+:`HL_LSTATE_W] = new_state;
            dec_wr_entry[place_way*ENTRY_W+:ENTRY_W] = new_entry;
            dec_wr_ways[place_way] = 1'b1;

            dec_row_en = 1'b1;
            dec_row = place_row;
            dec_row[(place_way*LINES+{30'd0, line4})*`HL_RRPV_W+:`HL_RRPV_W] = `HL_RRPV_INSERT;

            // a zero line writes no data
            if (!fill_zero) begin
              dec_dw = 1'b1;
              dec_dw_way = place_way;
              dec_dw_lines[line4] = 1'b1;

              dec_dop_b = 1'b1;
              dec_dop_b_data = dop_entry(
                fill_class,
                {`HL_VICS_W{1'b0}},
                fill_poison,
                {`HL_IDX_W{1'b0}},
                {`HL_PORT_W{1'b0}},
                1'b0,
                line_addr,
                {`HL_MASK_W{1'b1}},
                slot_data(
                  fill_class, wdata
                ),
                slot_macros(
                  fill_class, place_slot
                ),
                place_way,
                set,
                `HL_DOP_WRITE
              );
            end
          end
        end
        `HL_OP_SCRUB_TAG: begin
          for (e = 0; e < NUM_WAYS; e = e + 1) begin
            if (unc[e]) begin
              dec_wr_entry[e*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
            end
          end
          dec_wr_ways = unc | corr;
        end

        // the way of a scrub can be asleep or waking once it is off
        `HL_OP_SCRUB_DATA: begin
          dec_way = way;
          dec_dop_b = !way_is_off;
          dec_dop_b_data = dop_entry(
            `HL_CLASS_64,
            {`HL_VICS_W{1'b0}},
            1'b0,
            {`HL_IDX_W{1'b0}},
            {`HL_PORT_W{1'b0}},
            1'b0,
            line_addr,
            {`HL_MASK_W{1'b0}},
            {`HL_LINE_W{1'b0}},
            4'b0001 << macro,
            way,
            set,
            `HL_DOP_SCRUB
          );
        end

        `HL_OP_POISON: begin
          dec_way = way;
          if (any_unc4) begin
            dec_result = `HL_RESULT_TAG_ERROR;
          end else if (place_entry_held(op_way_entry) && op_way_entry[TAG_W-1:0] == tag4) begin
            poison_lines = lines;
            new_entry = op_way_entry;
            for (l = 0; l < LINES; l = l + 1) begin
              if (poison_lines[l] && new_entry[LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_VALID]) begin
                new_entry[LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_POISON] = 1'b1;
              end
            end
            dec_wr_entry[way*ENTRY_W+:ENTRY_W] = new_entry;
            dec_wr_ways[way] = new_entry != op_way_entry;
          end
        end

        `HL_OP_MAINT: begin
          dec_way = mnt_act_way;
          if (!any_unc4 && mnt_range && !mnt_clear) begin
            dec_result = mnt_found ? `HL_RESULT_HIT : `HL_RESULT_MISS;
          end
          if (!mnt_clear && (mnt_range || mnt_found)) begin
            dec_mnt_line = {mnt_sb, {`HL_LINE_IDX_W{1'b0}}};
          end
          dec_wr_ways  = mnt_wr_ways;
          dec_wr_entry = mnt_wr_entry;

          // write-backs leave as the victims of an evicting fill
          for (l = 0; l < LINES; l = l + 1) begin
            if (mnt_victims[l*`HL_VIC_W+`HL_VIC_VALID]) begin
              dec_vic = 1'b1;
              dec_vic_lines[l*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] = {
                mnt_sb, mnt_victims[l*`HL_VIC_W+`HL_VIC_LINE+:2]
              };
            end
          end
          dec_vic_count = mnt_vic_count;
          dec_vb_return = 3'd4 - mnt_vic_count;
          dec_dop_a = dec_vic;
          dec_dop_a_data = dop_entry(
            mnt_wb_class,
            mnt_victims,
            1'b0,
            {`HL_IDX_W{1'b0}},
            {`HL_PORT_W{1'b0}},
            1'b0,
            dec_vic_lines[0+:`HL_LINE_ADDR_W],
            {`HL_MASK_W{1'b0}},
            {`HL_LINE_W{1'b0}},
            mnt_macros,
            mnt_wb_way,
            set,
            `HL_DOP_VICTIM
          );
        end

        default: begin
        end
      endcase
    end
  end

  function place_entry_valid;
    input [ENTRY_W-1:0] valid_entry;
    integer t;
    reg any;
    begin
      any = 1'b0;
      for (t = 0; t < LINES; t = t + 1) begin
        any = any | valid_entry[LS_LO+t*`HL_LSTATE_W+`HL_LSTATE_VALID];
      end
      place_entry_valid = any;
    end
  endfunction

  // a way holds lines when any line is valid or zero
  function place_entry_held;
    input [ENTRY_W-1:0] held_entry;
    integer t;
    reg held;
    begin
      held = 1'b0;
      for (t = 0; t < LINES; t = t + 1) begin
        held = held | held_entry[LS_LO+t*`HL_LSTATE_W+`HL_LSTATE_VALID]
            | held_entry[LS_LO+t*`HL_LSTATE_W+`HL_LSTATE_ZERO];
      end
      place_entry_held = held;
    end
  endfunction


  assign dec_uncorrectable = any_unc4;
  assign dec_error_way = any_unc4 ? unc_way : corr_way;

endmodule
