`include "hl_defs.vh"

module hl_tag #(
    parameter BANK_ID = 0,
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter FB_W = 3,
    parameter DOPQ_DEPTH = 4,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS)
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // admitted operation, cycle 0
    input wire adm_valid,
    input wire [`HL_OP_W-1:0] adm_kind,
    input wire [SET_W-1:0] adm_set,
    input wire [`HL_LINE_ADDR_W-1:0] adm_line_addr,
    input wire [`HL_PORT_W-1:0] adm_port,
    input wire [`HL_IDX_W-1:0] adm_index,
    input wire [`HL_SIG_W-1:0] adm_signature,
    input wire [FB_W-1:0] adm_fill_id,
    input wire adm_fill_dirty,
    input wire adm_fill_poison,
    input wire adm_fill_comp,
    input wire [`HL_CLASS_W-1:0] adm_fill_class,
    input wire adm_fill_zdet,
    input wire [WAY_W-1:0] adm_way,
    input wire [1:0] adm_macro,
    input wire [`HL_LINES_PER_SB-1:0] adm_lines,
    input wire [1:0] adm_mnt_op,
    input wire adm_mnt_range,
    input wire adm_mnt_clear,

    // write data of the operation admitted in the cycle before
    input wire [`HL_LINE_W-1:0] adm_wdata,
    input wire [`HL_MASK_W-1:0] adm_wmask,

    // fill admitted to the fill way, cycle 0, and its line in cycle 1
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
    input wire zero_en,

    // way power
    input wire [NUM_WAYS-1:0] way_off,
    input wire [NUM_WAYS-1:0] way_sleep,
    input wire drain_load,
    output wire older_writes_done,

    // data operations
    output wire dop_valid,
    output wire [`HL_DOP_W-1:0] dop_kind,
    output wire [SET_W-1:0] dop_set,
    output wire [WAY_W-1:0] dop_way,
    output wire [`HL_MACROS_PER_WAY-1:0] dop_macro_mask,
    output wire [`HL_LINE_W-1:0] dop_wdata,
    output wire [`HL_MASK_W-1:0] dop_wmask,
    output wire [`HL_LINE_ADDR_W-1:0] dop_line_addr,
    output wire dop_respond,
    output wire [`HL_PORT_W-1:0] dop_port,
    output wire [`HL_IDX_W-1:0] dop_index,
    output wire dop_poison,
    output wire [`HL_CLASS_W-1:0] dop_class,
    output wire [`HL_VICS_W-1:0] dop_victims,
    output wire [3:0] dop_backlog,

    // miss stage, cycle 5
    output wire mq_valid,
    output wire mq_write,
    output wire [`HL_LINE_ADDR_W-1:0] mq_line_addr,
    output wire [`HL_PORT_W-1:0] mq_port,
    output wire [`HL_IDX_W-1:0] mq_index,
    output wire [`HL_SIG_W-1:0] mq_signature,
    output wire [`HL_LINE_W-1:0] mq_wdata,
    output wire [`HL_MASK_W-1:0] mq_wmask,
    output reg mq_no_alloc,
    output wire mq_comp,
    output reg mq_zdet,
    output wire mq_extract,
    output wire mq_extract_read,
    output wire mq_poison,
    input wire [`HL_MSHR_ID_W-1:0] mq_alloc_id,

    // fills and victims of either way, cycle 5
    output wire fill_done_valid,
    output wire [FB_W-1:0] fill_done_id,
    output wire fill_done_placed,
    output wire vic_alloc_valid,
    output wire [2:0] vic_alloc_count,
    output wire [`HL_LINES_PER_SB*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr,

    // outcome toward admission, cycle 5
    output wire res_release,
    output wire [2:0] res_vb_return,
    output wire res_rsp_error,
    output wire res_record,
    output wire [SET_W-1:0] res_set,
    output wire [WAY_W-1:0] res_way,
    output wire dw_valid,
    output wire [WAY_W-1:0] dw_way,
    output wire [`HL_LINES_PER_SB-1:0] dw_lines,

    // fill way outcome, cycle 5
    output wire [SET_W-1:0] fres_set,
    output wire fdw_valid,
    output wire [WAY_W-1:0] fdw_way,
    output wire [`HL_LINES_PER_SB-1:0] fdw_lines,

    // maintenance outcome, cycle 5
    output wire mnt_done,
    output wire mnt_tag_error,
    output wire mnt_repeat,

    // tag errors, cycle 5
    output wire terr_valid,
    output wire terr_uncorrectable,
    output wire [WAY_W-1:0] terr_way,
    output wire [`HL_SYNDROME_W-1:0] terr_syndrome,
    output wire [`HL_ADDR_W-1:0] terr_addr,
    output wire terr_addr_valid,
    output wire fterr_valid,
    output wire fterr_uncorrectable,
    output wire [WAY_W-1:0] fterr_way,
    output wire [`HL_SYNDROME_W-1:0] fterr_syndrome,
    output wire [`HL_ADDR_W-1:0] fterr_addr,
    output wire fterr_addr_valid,

    // counters
    output wire [`HL_EV_W-1:0] ev_pulse,
    output wire [`HL_HIT_MACROS_W-1:0] ev_hit_macros,

    // tag error injection
    input wire inj_arm,
    // the mask is wider than the codeword
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HL_INJ_MASK_W-1:0] inj_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire inj_done,

    // signature predictor, lookup in cycles 3 and 4, samples in cycle 5
    output wire lk_valid,
    output wire [`HL_SIG_W-1:0] lk_sig,
    input wire [`HL_RRPV_W-1:0] lk_insert_rrpv,
    input wire [`HL_RRPV_W-1:0] lk_promote_rrpv,
    output wire lk_fill_valid,
    output wire [`HL_SIG_W-1:0] lk_fill_sig,
    input wire [`HL_RRPV_W-1:0] lk_fill_insert_rrpv,
    output wire pred_op_valid,
    output wire pred_op_rsv,
    output wire pred_op_access,
    output wire pred_op_fill,
    output wire pred_op_hit,
    output wire [`HL_SIZE_W-1:0] pred_op_size,

    // set dueling, cycle 5
    output wire duel_valid,
    output wire duel_hit,
    output wire duel_write,
    input  wire duel_compress,

    // admission hold per half of the sets, bit 0 even
    output wire [1:0] wq_hold,
    output wire [1:0] wq_adm_hold,

    // the operation in cycle 4 is a port request that decides a hit without an MSHR
    output wire plain_hit4
);

  localparam TAG_W = 30 - SET_W;
  localparam LS_LO = TAG_W + `HL_CLASS_W;
  localparam ENTRY_W = LS_LO + `HL_LINE_STATE_W;
  localparam CHECK_W = `HL_SECDED_CHECK_W(ENTRY_W);
  localparam LINES = `HL_LINES_PER_SB;
  localparam ROW_W = NUM_WAYS * LINES * `HL_RRPV_W;
  localparam EN_W = NUM_WAYS * ENTRY_W;
  localparam WQ_DEPTH = 5;
  localparam MNT_W = 4;
  localparam DOP_ENTRY_W = `HL_CLASS_W + `HL_VICS_W + 1 + `HL_IDX_W + `HL_PORT_W + 1 + `HL_LINE_ADDR_W +
  `HL_MASK_W
  + `HL_LINE_W + `HL_MACROS_PER_WAY + WAY_W + SET_W + `HL_DOP_W;

  // pipeline registers, index = cycle

  reg [5:1] valid_reg;
  reg [`HL_OP_W-1:0] kind_reg[1:5];
  reg [SET_W-1:0] set_reg[1:5];
  reg [`HL_LINE_ADDR_W-1:0] line_reg[1:5];
  reg [`HL_PORT_W-1:0] port_reg[1:5];
  reg [`HL_IDX_W-1:0] index_reg[1:5];
  reg [`HL_SIG_W-1:0] sig_reg[1:5];
  reg [`HL_LINE_W-1:0] wdata_reg[2:5];
  reg [`HL_MASK_W-1:0] wmask_reg[2:5];
  reg [WAY_W-1:0] way_reg[1:5];
  reg [1:0] macro_reg[1:5];
  reg [LINES-1:0] lines_reg[1:5];
  reg [MNT_W-1:0] mnt_reg[1:4];

  // decision registered into cycle 5, also the forwarding source
  wire [NUM_WAYS-1:0] op_wr_ways;
  wire [EN_W-1:0] op_wr_entry;
  reg wr_row_en_reg;
  reg [ROW_W-1:0] wr_row_reg;
  wire [ROW_W-1:0] row5;

  // fill way
  wire [5:1] fill_valid;
  wire [SET_W-1:0] fill_set1;
  wire [SET_W-1:0] fill_set2;
  wire [SET_W-1:0] fill_set3;
  wire [SET_W-1:0] fill_set4;
  wire [SET_W-1:0] fill_set5;
  wire [TAG_W-1:0] fill_tag3;
  wire [TAG_W-1:0] fill_tag4;
  wire [NUM_WAYS-1:0] fill_wr_ways;
  wire [EN_W-1:0] fill_wr_entry;
  wire fill_row_en;
  wire [ROW_W-1:0] fill_row;
  wire fill_dop_a;
  wire [DOP_ENTRY_W-1:0] fill_dop_a_data;
  wire fill_dop_b;
  wire [DOP_ENTRY_W-1:0] fill_dop_b_data;

  // full-line write or fill of either way cancels poison lines of younger operations, admission
  // included
  wire [SET_W-1:0] stage_set[0:4];
  wire [WAY_W-1:0] stage_way[0:4];
  wire [LINES-1:0] stage_lines[0:4];
  wire [LINES-1:0] kept_lines[0:4];

  assign stage_set[0]   = adm_set;
  assign stage_way[0]   = adm_way;
  assign stage_lines[0] = adm_lines;

  genvar t;
  generate
    for (t = 1; t <= 4; t = t + 1) begin : g_stage
      assign stage_set[t]   = set_reg[t];
      assign stage_way[t]   = way_reg[t];
      assign stage_lines[t] = lines_reg[t];
    end
    for (t = 0; t <= 4; t = t + 1) begin : g_cancel
      assign kept_lines[t] = stage_lines[t] & ~((dw_valid && dw_way == stage_way[t]
          && set_reg[5] == stage_set[t]) ? dw_lines : {LINES{1'b0}}) & ~((fdw_valid
          && fdw_way == stage_way[t] && fill_set5 == stage_set[t]) ? fdw_lines : {LINES{1'b0}});
    end
  endgenerate

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'b0;
    end else begin
      valid_reg <= {valid_reg[4:1], adm_valid};
    end
    kind_reg[1]  <= adm_kind;
    set_reg[1]   <= adm_set;
    line_reg[1]  <= adm_line_addr;
    port_reg[1]  <= adm_port;
    index_reg[1] <= adm_index;
    sig_reg[1]   <= adm_signature;
    wdata_reg[2] <= adm_wdata;
    wmask_reg[2] <= adm_wmask;
    way_reg[1]   <= adm_way;
    macro_reg[1] <= adm_macro;
    lines_reg[1] <= kept_lines[0];
    mnt_reg[1]   <= {adm_mnt_clear, adm_mnt_range, adm_mnt_op};
    mnt_reg[2]   <= mnt_reg[1];
    mnt_reg[3]   <= mnt_reg[2];
    mnt_reg[4]   <= mnt_reg[3];
    for (s = 2; s <= 5; s = s + 1) begin
      kind_reg[s]  <= kind_reg[s-1];
      set_reg[s]   <= set_reg[s-1];
      line_reg[s]  <= line_reg[s-1];
      port_reg[s]  <= port_reg[s-1];
      index_reg[s] <= index_reg[s-1];
      sig_reg[s]   <= sig_reg[s-1];
      way_reg[s]   <= way_reg[s-1];
      macro_reg[s] <= macro_reg[s-1];
      lines_reg[s] <= kept_lines[s-1];
    end
    for (s = 3; s <= 5; s = s + 1) begin
      wdata_reg[s] <= wdata_reg[s-1];
      wmask_reg[s] <= wmask_reg[s-1];
    end
  end

  // tag write queues, one per half of the sets

  // each way is split into an even-set and an odd-set RAM, so a write waits in the queue of its
  // half only while the read of cycle 1 uses that half
  wire [1:0] half_read;
  wire [1:0] half_write;
  wire [2*SET_W-1:0] write_set;
  wire [2*NUM_WAYS-1:0] write_ways;
  wire [2*EN_W-1:0] write_entry;
  wire [2*NUM_WAYS-1:0] queue_fwd;
  wire [2*EN_W-1:0] queue_entry;
  wire [7:0] stage_writer;
  wire [7:0] stage_odd;

  generate
    for (t = 1; t <= 4; t = t + 1) begin : g_writer
      assign stage_writer[t-1] = valid_reg[t] && kind_reg[t] != `HL_OP_READ;
      assign stage_odd[t-1] = set_reg[t][0];
    end
  endgenerate

  assign stage_writer[7:4] = fill_valid[4:1];
  assign stage_odd[7:4] = {fill_set4[0], fill_set3[0], fill_set2[0], fill_set1[0]};

  hl_tag_wq #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .ENTRY_W (ENTRY_W),
      .DEPTH   (WQ_DEPTH)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n),
      .read_valid({fill_valid[1], valid_reg[1]}),
      .read_odd({fill_set1[0], set_reg[1][0]}),
      .stage_writer(stage_writer),
      .stage_odd(stage_odd),
      .adm_writer({fadm_valid, adm_valid && adm_kind != `HL_OP_READ}),
      .adm_odd({fadm_line_addr[`HL_LINE_IDX_W+2], adm_set[0]}),
      .new_set({fill_set5, set_reg[5]}),
      .new_ways({fill_wr_ways, op_wr_ways}),
      .new_entry({fill_wr_entry, op_wr_entry}),
      .half_read(half_read),
      .half_write(half_write),
      .write_set(write_set),
      .write_ways(write_ways),
      .write_entry(write_entry),
      .merge_set({fill_set2, set_reg[2]}),
      .merge_ways(queue_fwd),
      .merge_entry(queue_entry),
      .hold(wq_hold),
      .adm_hold(wq_adm_hold),
      .drain_load(drain_load),
      .older_done(older_writes_done)
  );

  // tag arrays, check and forwarding in cycles 1 to 4

  wire sweep_done;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SET_W-1:0] init_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAG_W-1:0] tag3 = line_reg[3][`HL_LINE_ADDR_W-1-:TAG_W];
  wire [TAG_W-1:0] tag4 = line_reg[4][`HL_LINE_ADDR_W-1-:TAG_W];
  wire [2*EN_W-1:0] way_entry3;
  wire [2*ROW_W-1:0] way_row3;
  wire [2*EN_W-1:0] way_entry4;
  wire [2*NUM_WAYS-1:0] way_match4;
  wire [2*NUM_WAYS-1:0] way_corr4;
  wire [2*NUM_WAYS-1:0] way_unc4;
  wire [2*NUM_WAYS*CHECK_W-1:0] way_syn4;
  wire [2*ROW_W-1:0] way_row4;
  wire [EN_W-1:0] entry3 = way_entry3[0+:EN_W];
  wire [ROW_W-1:0] row3 = way_row3[0+:ROW_W];
  wire [EN_W-1:0] entry4 = way_entry4[0+:EN_W];
  wire [NUM_WAYS-1:0] match4 = way_match4[0+:NUM_WAYS];
  wire [NUM_WAYS-1:0] corr4 = way_corr4[0+:NUM_WAYS];
  wire [NUM_WAYS-1:0] unc4 = way_unc4[0+:NUM_WAYS];
  wire [NUM_WAYS*CHECK_W-1:0] syn4 = way_syn4[0+:NUM_WAYS*CHECK_W];
  wire [ROW_W-1:0] row4 = way_row4[0+:ROW_W];

  // A hit in cycle 3 counts as plain only when the operations ahead of it in both ways are of
  // other sets, because they may forward tag writes to it in cycle 4.
  wire read3 = kind_reg[3] == `HL_OP_READ;
  wire write3 = kind_reg[3] == `HL_OP_WRITE;
  wire plain_valid3 = valid_reg[3] && (read3 || write3)
      && !(valid_reg[4] && set_reg[4] == set_reg[3]) && !(fill_valid[4] && fill_set4 == set_reg[3]);

  hl_tag_read #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .TAG_W   (TAG_W),
      .ENTRY_W (ENTRY_W)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(sweep_done),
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
      .src_row_en({fill_row_en, wr_row_en_reg}),
      .src_row({fill_row, row5}),
      .set2({fill_set2, set_reg[2]}),
      .set3({fill_set3, set_reg[3]}),
      .set4({fill_set4, set_reg[4]}),
      .merge_ways(queue_fwd),
      .merge_entry(queue_entry),
      .tag3({fill_tag3, tag3}),
      .entry3(way_entry3),
      .row3(way_row3),
      .plain_valid(plain_valid3),
      .plain_read(read3),
      .plain_line(line_reg[3][1:0]),
      .plain_hit4(plain_hit4),
      .tag4({fill_tag4, tag4}),
      .entry4(way_entry4),
      .match4(way_match4),
      .corr4(way_corr4),
      .unc4(way_unc4),
      .syn4(way_syn4),
      .row4(way_row4)
  );

  assign init_done = sweep_done;

  // placement and decision

  wire [`HL_OP_W-1:0] kind4 = kind_reg[4];
  wire port_op4 = kind4 == `HL_OP_READ || kind4 == `HL_OP_WRITE;
  wire [NUM_WAYS-1:0] port_mask4 = part_mask[port_reg[4]*`HL_WAY_MASK_W+:NUM_WAYS];
  wire [LINES-1:0] lines4 = kept_lines[4];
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
  wire n_extract;
  wire [NUM_WAYS-1:0] n_invalidate;
  wire [`HL_LINE_ADDR_W-1:0] n_mnt_line;
  wire [LINES-1:0] n_mnt_wb;
  wire [LINES-1:0] n_mnt_drop;
  wire n_mnt_repeat;

  wire op_dop_a;
  wire [DOP_ENTRY_W-1:0] op_dop_a_data;
  wire op_dop_b;
  wire [DOP_ENTRY_W-1:0] op_dop_b_data;
  wire op_fill_done_valid;
  wire [FB_W-1:0] op_fill_done_id;
  wire op_fill_done_placed;
  wire op_vic_alloc_valid;
  wire [2:0] op_vic_alloc_count;
  wire [LINES*`HL_LINE_ADDR_W-1:0] op_vic_alloc_line_addr;
  wire [2:0] op_vb_return;
  wire [`HL_EV_W-1:0] op_ev_pulse;

  hl_tag_place #(
      .BANK_ID (BANK_ID),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .FB_W    (FB_W),
      .MNT_W   (MNT_W)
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
      .kind3(kind_reg[3]),
      .port3(port_reg[3]),
      .tag3(tag3),
      .entry3(entry3),
      .row3(row3),
      .valid4(decide),
      .kind4(kind4),
      .set4(set_reg[4]),
      .line4(line_reg[4]),
      .port4(port_reg[4]),
      .index4(index_reg[4]),
      .wdata4(wdata_reg[4]),
      .wmask4(wmask_reg[4]),
      .way4(way_reg[4]),
      .macro4(macro_reg[4]),
      .lines4(lines4),
      .way_is_off4(way_off[way_reg[4]]),
      .mnt4(mnt_reg[4]),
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
      .dec_extract(n_extract),
      .dec_invalidate(n_invalidate),
      .dec_mnt_line(n_mnt_line),
      .dec_mnt_wb(n_mnt_wb),
      .dec_mnt_drop(n_mnt_drop),
      .dec_mnt_repeat(n_mnt_repeat),
      .wr_ways(op_wr_ways),
      .wr_entry(op_wr_entry),
      .dop_a(op_dop_a),
      .dop_a_data(op_dop_a_data),
      .dop_b(op_dop_b),
      .dop_b_data(op_dop_b_data),
      .mq_valid(mq_valid),
      .mq_extract(mq_extract),
      .mq_extract_read(mq_extract_read),
      .mq_poison(mq_poison),
      .fill_done_valid(op_fill_done_valid),
      .fill_done_id(op_fill_done_id),
      .fill_done_placed(op_fill_done_placed),
      .vic_alloc_valid(op_vic_alloc_valid),
      .vic_alloc_count(op_vic_alloc_count),
      .vic_alloc_line_addr(op_vic_alloc_line_addr),
      .res_release(res_release),
      .res_vb_return(op_vb_return),
      .res_rsp_error(res_rsp_error),
      .res_record(res_record),
      .res_way(res_way),
      .dw_valid(dw_valid),
      .dw_way(dw_way),
      .dw_lines(dw_lines),
      .mnt_done(mnt_done),
      .mnt_tag_error(mnt_tag_error),
      .mnt_repeat(mnt_repeat),
      .terr_valid(terr_valid),
      .terr_uncorrectable(terr_uncorrectable),
      .terr_way(terr_way),
      .terr_syndrome(terr_syndrome),
      .terr_addr(terr_addr),
      .terr_addr_valid(terr_addr_valid),
      .ev_pulse(op_ev_pulse),
      .ev_hit_macros(ev_hit_macros)
  );

  // predictor lookup and samples

  hl_tag_sample #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_sample (
      .clk(clk),
      .rst_n(rst_n),
      .valid3(valid_reg[3]),
      .kind3(kind_reg[3]),
      .sig3(sig_reg[3]),
      .lk_valid(lk_valid),
      .lk_sig(lk_sig),
      .lk_insert_rrpv(lk_insert_rrpv),
      .lk_promote_rrpv(lk_promote_rrpv),
      .valid4(valid_reg[4]),
      .kind4(kind4),
      .set4(set_reg[4]),
      .line4(line_reg[4][1:0]),
      .row_en4(n_row_en),
      .result4(n_result),
      .way4(n_way),
      .class4(n_class),
      .placed4(n_placed),
      .row(wr_row_reg),
      .row5(row5),
      .pred_op_valid(pred_op_valid),
      .pred_op_rsv(pred_op_rsv),
      .pred_op_access(pred_op_access),
      .pred_op_fill(pred_op_fill),
      .pred_op_hit(pred_op_hit),
      .pred_op_size(pred_op_size),
      .duel_valid(duel_valid),
      .duel_hit(duel_hit),
      .duel_write(duel_write)
  );

  assign mq_comp = duel_compress;

  // RRPV row and miss stage fields, cycle 5

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_row_en_reg <= 1'b0;
    end else begin
      wr_row_en_reg <= decide && n_row_en;
    end
    wr_row_reg <= n_row;
    mq_no_alloc <= port_mask4 == {NUM_WAYS{1'b0}};
    mq_zdet <= zero_en;
  end

  // log of every decision, read by the bound logger

  hl_tag_log #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MNT_W(MNT_W)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .valid(decide),
      .kind(kind4),
      .set(set_reg[4]),
      .line_addr(line_reg[4]),
      .port(port_reg[4]),
      .index(index_reg[4]),
      .mnt(mnt_reg[4]),
      .wmask(wmask_reg[4]),
      .wdata(wdata_reg[4]),
      .fill_dirty(fill_dirty4),
      .fill_poison(fill_poison4),
      .fill_comp(fill_comp4),
      .fill_zdet(fill_zdet4),
      .alloc_mask(port_op4 ? port_mask4 : alloc_mask4),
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
      .extract(n_extract),
      .invalidate(n_invalidate),
      .mnt_line(n_mnt_line),
      .mnt_wb(n_mnt_wb),
      .mnt_drop(n_mnt_drop),
      .mnt_repeat(n_mnt_repeat)
  );

  assign res_set = set_reg[5];
  assign mq_write = kind_reg[5] == `HL_OP_WRITE;
  assign mq_line_addr = line_reg[5];
  assign mq_port = port_reg[5];
  assign mq_index = index_reg[5];
  assign mq_signature = sig_reg[5];
  assign mq_wdata = wdata_reg[5];
  assign mq_wmask = wmask_reg[5];

  // fill way

  wire fill_done_valid_f;
  wire [FB_W-1:0] fill_done_id_f;
  wire fill_done_placed_f;
  wire vic_alloc_valid_f;
  wire [2:0] vic_alloc_count_f;
  wire [LINES*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr_f;
  wire [2:0] vb_return_f;
  wire [`HL_EV_W-1:0] ev_pulse_f;

  hl_tag_fill #(
      .BANK_ID (BANK_ID),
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
      .entry3(way_entry3[EN_W+:EN_W]),
      .row3(way_row3[ROW_W+:ROW_W]),
      .entry4(way_entry4[EN_W+:EN_W]),
      .match4(way_match4[NUM_WAYS+:NUM_WAYS]),
      .corr4(way_corr4[NUM_WAYS+:NUM_WAYS]),
      .unc4(way_unc4[NUM_WAYS+:NUM_WAYS]),
      .syn4(way_syn4[NUM_WAYS*CHECK_W+:NUM_WAYS*CHECK_W]),
      .row4(way_row4[ROW_W+:ROW_W]),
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
      .fill_done_valid(fill_done_valid_f),
      .fill_done_id(fill_done_id_f),
      .fill_done_placed(fill_done_placed_f),
      .vic_alloc_valid(vic_alloc_valid_f),
      .vic_alloc_count(vic_alloc_count_f),
      .vic_alloc_line_addr(vic_alloc_line_addr_f),
      .vb_return(vb_return_f),
      .dw_valid(fdw_valid),
      .dw_way(fdw_way),
      .dw_lines(fdw_lines),
      .terr_valid(fterr_valid),
      .terr_uncorrectable(fterr_uncorrectable),
      .terr_way(fterr_way),
      .terr_syndrome(fterr_syndrome),
      .terr_addr(fterr_addr),
      .terr_addr_valid(fterr_addr_valid),
      .ev_pulse(ev_pulse_f)
  );

  // One fill is admitted per cycle and never beside a maintenance operation, so at most one way
  // reports a fill or victims in a cycle.
  assign fill_done_valid = op_fill_done_valid || fill_done_valid_f;
  assign fill_done_id = fill_done_valid_f ? fill_done_id_f : op_fill_done_id;
  assign fill_done_placed = fill_done_valid_f ? fill_done_placed_f : op_fill_done_placed;
  assign vic_alloc_valid = op_vic_alloc_valid || vic_alloc_valid_f;
  assign vic_alloc_count = vic_alloc_valid_f ? vic_alloc_count_f : op_vic_alloc_count;
  assign vic_alloc_line_addr = vic_alloc_valid_f ? vic_alloc_line_addr_f : op_vic_alloc_line_addr;
  assign res_vb_return = op_vb_return | vb_return_f;
  assign ev_pulse = op_ev_pulse | ev_pulse_f;
  assign fres_set = fill_set5;

  // data operation issue, victim read ahead of the fill write

  localparam INDEX_LO = `HL_PORT_W + 1 + `HL_LINE_ADDR_W + `HL_MASK_W + `HL_LINE_W +
      `HL_MACROS_PER_WAY + WAY_W + SET_W + `HL_DOP_W;

  wire [DOP_ENTRY_W-1:0] issue;
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  hl_tag_issue #(
      .WIDTH(DOP_ENTRY_W),
      .INDEX_LO(INDEX_LO),
      .DEPTH(DOPQ_DEPTH)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .a_valid(op_dop_a),
      .a_data(op_dop_a_data),
      .b_valid(op_dop_b),
      .b_data(op_dop_b_data),
      .c_valid(fill_dop_a),
      .c_data(fill_dop_a_data),
      .d_valid(fill_dop_b),
      .d_data(fill_dop_b_data),
      .alloc_id(mq_alloc_id),
      .issue_valid(dop_valid),
      .issue_data(issue),
      .backlog(dop_backlog),
      .overflow(queue_overflow)
  );

  assign {
    dop_class,
    dop_victims,
    dop_poison,
    dop_index,
    dop_port,
    dop_respond,
    dop_line_addr,
    dop_wmask,
    dop_wdata,
    dop_macro_mask,
    dop_way,
    dop_set,
    dop_kind
  } = issue;

endmodule
