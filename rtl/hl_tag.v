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
    input wire [`HL_LINE_W-1:0] adm_wdata,
    input wire [`HL_MASK_W-1:0] adm_wmask,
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

    input wire [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_mask,
    input wire zero_en,

    // way power
    input wire [NUM_WAYS-1:0] way_off,
    input wire [NUM_WAYS-1:0] way_sleep,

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
    output reg mq_valid,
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
    output reg mq_extract,
    output reg mq_extract_read,
    output reg mq_poison,
    input wire [`HL_MSHR_ID_W-1:0] mq_alloc_id,

    // fills and victims, cycle 5
    output reg fill_done_valid,
    output wire [FB_W-1:0] fill_done_id,
    output reg fill_done_placed,
    output reg vic_alloc_valid,
    output reg [2:0] vic_alloc_count,
    output reg [`HL_LINES_PER_SB*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr,

    // outcome toward admission, cycle 5
    output reg res_release,
    output reg [2:0] res_vb_return,
    output reg res_rsp_error,
    output reg res_record,
    output wire [SET_W-1:0] res_set,
    output reg [WAY_W-1:0] res_way,
    output reg dw_valid,
    output reg [WAY_W-1:0] dw_way,
    output reg [`HL_LINES_PER_SB-1:0] dw_lines,

    // maintenance outcome, cycle 5
    output reg mnt_done,
    output reg mnt_tag_error,
    output reg mnt_repeat,

    // tag errors, cycle 5
    output reg terr_valid,
    output reg terr_uncorrectable,
    output reg [WAY_W-1:0] terr_way,
    output reg [`HL_SYNDROME_W-1:0] terr_syndrome,
    output reg [`HL_ADDR_W-1:0] terr_addr,
    output reg terr_addr_valid,

    // counters
    output reg [`HL_EV_W-1:0] ev_pulse,
    output reg [`HL_HIT_MACROS_W-1:0] ev_hit_macros,

    // tag error injection
    input wire inj_arm,
    // the mask is wider than the codeword
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HL_INJ_MASK_W-1:0] inj_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg inj_done,

    // signature predictor, lookup in cycles 3 and 4, samples in cycle 5
    output wire lk_valid,
    output wire [`HL_SIG_W-1:0] lk_sig,
    input wire [`HL_RRPV_W-1:0] lk_insert_rrpv,
    input wire [`HL_RRPV_W-1:0] lk_promote_rrpv,
    output reg pred_op_valid,
    output reg pred_op_rsv,
    output reg pred_op_access,
    output reg pred_op_fill,
    output reg pred_op_hit,
    output reg [`HL_SIZE_W-1:0] pred_op_size,

    // set dueling, cycle 5
    output reg  duel_valid,
    output reg  duel_hit,
    output reg  duel_write,
    input  wire duel_compress,

    // admission hold per half of the sets, bit 0 even
    output reg [1:0] wq_hold,

    // the operation in cycle 4 is a port request that decides a hit without an MSHR
    output wire plain_hit4
);

  localparam TAG_W = 30 - SET_W;
  localparam LS_LO = TAG_W + `HL_CLASS_W;
  localparam ENTRY_W = LS_LO + `HL_LINE_STATE_W;
  localparam CHECK_W = `HL_SECDED_CHECK_W(ENTRY_W);
  localparam CODE_W = ENTRY_W + CHECK_W;
  localparam LINES = `HL_LINES_PER_SB;
  localparam ROW_W = NUM_WAYS * LINES * `HL_RRPV_W;
  localparam EN_W = NUM_WAYS * ENTRY_W;
  localparam integer LAST_INDEX = NUM_SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_INDEX[SET_W-1:0];
  localparam WQ_DEPTH = 6;
  localparam MNT_W = 4;
  localparam MNT_RANGE = 2;
  localparam MNT_CLEAR = 3;
  localparam WQ_SLOTS = 2 * WQ_DEPTH;
  localparam WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam HALF_DEPTH = NUM_SETS < 4 ? 2 : NUM_SETS / 2;
  localparam HALF_W = $clog2(HALF_DEPTH);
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
  reg [`HL_LINE_W-1:0] wdata_reg[1:5];
  reg [`HL_MASK_W-1:0] wmask_reg[1:5];
  reg [FB_W-1:0] fill_id_reg[1:5];
  reg [5:1] fill_dirty_reg;
  reg [5:1] fill_poison_reg;
  reg [5:1] fill_comp_reg;
  reg [`HL_CLASS_W-1:0] fill_class_reg[1:5];
  reg [5:1] fill_zdet_reg;
  reg [WAY_W-1:0] way_reg[1:5];
  reg [1:0] macro_reg[1:5];
  reg [LINES-1:0] lines_reg[1:5];
  reg [MNT_W-1:0] mnt_reg[1:4];

  // decision registered into cycle 5, also the forwarding source
  reg [NUM_WAYS-1:0] wr_ways_reg;
  reg [EN_W-1:0] wr_entry_reg;
  reg wr_row_en_reg;
  reg [ROW_W-1:0] wr_row_reg;
  reg [ROW_W-1:0] row5;

  // rrpv write of the cycle before, for the read that overlapped it
  reg old_row_en_reg;
  reg [SET_W-1:0] old_row_set_reg;
  reg [ROW_W-1:0] old_row_reg;

  // data-write event cancels poison lines of younger operations, admission included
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
          && set_reg[5] == stage_set[t]) ? dw_lines : {LINES{1'b0}});
    end
  endgenerate

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'b0;
    end else begin
      valid_reg <= {valid_reg[4:1], adm_valid};
    end
    kind_reg[1] <= adm_kind;
    set_reg[1] <= adm_set;
    line_reg[1] <= adm_line_addr;
    port_reg[1] <= adm_port;
    index_reg[1] <= adm_index;
    sig_reg[1] <= adm_signature;
    wdata_reg[1] <= adm_wdata;
    wmask_reg[1] <= adm_wmask;
    fill_id_reg[1] <= adm_fill_id;
    fill_dirty_reg[1] <= adm_fill_dirty;
    fill_poison_reg[1] <= adm_fill_poison;
    fill_comp_reg[1] <= adm_fill_comp;
    fill_class_reg[1] <= adm_fill_class;
    fill_zdet_reg[1] <= adm_fill_zdet;
    way_reg[1] <= adm_way;
    macro_reg[1] <= adm_macro;
    lines_reg[1] <= kept_lines[0];
    mnt_reg[1] <= {adm_mnt_clear, adm_mnt_range, adm_mnt_op};
    mnt_reg[2] <= mnt_reg[1];
    mnt_reg[3] <= mnt_reg[2];
    mnt_reg[4] <= mnt_reg[3];
    for (s = 2; s <= 5; s = s + 1) begin
      kind_reg[s] <= kind_reg[s-1];
      set_reg[s] <= set_reg[s-1];
      line_reg[s] <= line_reg[s-1];
      port_reg[s] <= port_reg[s-1];
      index_reg[s] <= index_reg[s-1];
      sig_reg[s] <= sig_reg[s-1];
      wdata_reg[s] <= wdata_reg[s-1];
      wmask_reg[s] <= wmask_reg[s-1];
      fill_id_reg[s] <= fill_id_reg[s-1];
      fill_dirty_reg[s] <= fill_dirty_reg[s-1];
      fill_poison_reg[s] <= fill_poison_reg[s-1];
      fill_comp_reg[s] <= fill_comp_reg[s-1];
      fill_class_reg[s] <= fill_class_reg[s-1];
      fill_zdet_reg[s] <= fill_zdet_reg[s-1];
      way_reg[s] <= way_reg[s-1];
      macro_reg[s] <= macro_reg[s-1];
      lines_reg[s] <= kept_lines[s-1];
    end
  end

  // initialization sweep

  reg init_done_reg;
  reg [SET_W-1:0] init_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_set_reg  <= {SET_W{1'b0}};
    end else if (!init_done_reg) begin
      init_set_reg <= init_set_reg + 1'b1;
      if (init_set_reg == LAST_SET) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // tag write queues, one per half of the sets

  // each way is split into an even-set and an odd-set RAM, so a write waits in the queue of its
  // half only while the read of cycle 1 uses that half
  reg [WQ_CNT_W-1:0] wq_count_reg[0:1];
  reg [SET_W-1:0] wq_set_reg[0:WQ_SLOTS-1];
  reg [NUM_WAYS-1:0] wq_ways_reg[0:WQ_SLOTS-1];
  reg [EN_W-1:0] wq_entry_reg[0:WQ_SLOTS-1];

  wire new_write = |wr_ways_reg;
  reg [1:0] half_read;
  reg [1:0] half_write;
  reg [1:0] half_pop;
  reg [1:0] half_push;
  reg [SET_W-1:0] write_set[0:1];
  reg [NUM_WAYS-1:0] write_ways[0:1];
  reg [EN_W-1:0] write_entry[0:1];
  reg [WQ_CNT_W-1:0] push_index[0:1];
  integer h;
  always @* begin
    for (h = 0; h < 2; h = h + 1) begin
      half_read[h] = valid_reg[1] && set_reg[1][0] == h[0];
      half_write[h] = !half_read[h] && (wq_count_reg[h] != 0 || new_write && set_reg[5][0] == h[0]);
      half_pop[h] = half_write[h] && wq_count_reg[h] != 0;
      half_push[h] = new_write && set_reg[5][0] == h[0] && !(half_write[h] && !half_pop[h]);
      push_index[h] = wq_count_reg[h] - {{(WQ_CNT_W - 1) {1'b0}}, half_pop[h]};
      if (wq_count_reg[h] != 0) begin
        write_set[h]   = wq_set_reg[h*WQ_DEPTH];
        write_ways[h]  = wq_ways_reg[h*WQ_DEPTH];
        write_entry[h] = wq_entry_reg[h*WQ_DEPTH];
      end else begin
        write_set[h]   = set_reg[5];
        write_ways[h]  = wr_ways_reg;
        write_entry[h] = wr_entry_reg;
      end
    end
  end

  integer q;
  always @(posedge clk) begin
    for (h = 0; h < 2; h = h + 1) begin
      for (q = 0; q < WQ_DEPTH; q = q + 1) begin
        if (half_push[h] && push_index[h] == q[WQ_CNT_W-1:0]) begin
          wq_set_reg[h*WQ_DEPTH+q]   <= set_reg[5];
          wq_ways_reg[h*WQ_DEPTH+q]  <= wr_ways_reg;
          wq_entry_reg[h*WQ_DEPTH+q] <= wr_entry_reg;
        end else if (half_pop[h] && q < WQ_DEPTH - 1) begin
          wq_set_reg[h*WQ_DEPTH+q]   <= wq_set_reg[h*WQ_DEPTH+q+1];
          wq_ways_reg[h*WQ_DEPTH+q]  <= wq_ways_reg[h*WQ_DEPTH+q+1];
          wq_entry_reg[h*WQ_DEPTH+q] <= wq_entry_reg[h*WQ_DEPTH+q+1];
        end
      end
      if (!rst_n) begin
        wq_count_reg[h] <= {WQ_CNT_W{1'b0}};
      end else begin
        wq_count_reg[h] <= push_index[h] + {{(WQ_CNT_W - 1) {1'b0}}, half_push[h]};
      end
    end
  end

  // queued writes plus the tag writers still in the pipeline, per half
  reg [3:0] pressure[0:1];
  integer u;
  always @* begin
    for (h = 0; h < 2; h = h + 1) begin
      pressure[h] = {{(4 - WQ_CNT_W) {1'b0}}, wq_count_reg[h]}
          + {3'd0, new_write && set_reg[5][0] == h[0]};
      for (u = 1; u <= 4; u = u + 1) begin
        pressure[h] = pressure[h]
            + {3'd0, valid_reg[u] && kind_reg[u] != `HL_OP_READ && set_reg[u][0] == h[0]};
      end
      wq_hold[h] = pressure[h] >= WQ_DEPTH;
    end
  end

  // tag arrays: read in cycle 1, written from the queues

  reg inj_used_reg;
  wire inject = inj_arm && !inj_used_reg && |half_write;
  wire [1:0] inject_half = {inject && !half_write[0], inject && half_write[0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      inj_used_reg <= 1'b0;
      inj_done <= 1'b0;
    end else begin
      inj_done <= inject;
      if (inject) begin
        inj_used_reg <= 1'b1;
      end else if (!inj_arm) begin
        inj_used_reg <= 1'b0;
      end
    end
  end

  // with two sets the halves keep one set each at the address of bit 0
  function [HALF_W-1:0] half_addr;
    /* verilator lint_off UNUSEDSIGNAL */
    input [SET_W-1:0] set;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      half_addr = set[SET_W-1-:HALF_W];
    end
  endfunction

  // An off way reads as the empty codeword, because neither half is selected for it. The select
  // is kept per way so that the zeroing adds no gate after the RAM.
  reg [NUM_WAYS-1:0] rd_odd_reg;
  reg [NUM_WAYS-1:0] rd_even_reg;
  always @(posedge clk) begin
    rd_odd_reg  <= {NUM_WAYS{set_reg[1][0]}} & ~way_off;
    rd_even_reg <= {NUM_WAYS{!set_reg[1][0]}} & ~way_off;
  end

  wire [ NUM_WAYS*CODE_W-1:0] rd_code;
  wire [NUM_WAYS*CHECK_W-1:0] rd_syndrome;

  genvar g;
  genvar half;
  generate
    for (g = 0; g < NUM_WAYS; g = g + 1) begin : g_way
      wire [CODE_W-1:0] half_rdata[0:1];

      for (half = 0; half < 2; half = half + 1) begin : g_half
        wire [CODE_W-1:0] wr_code;
        wire [CODE_W-1:0] ram_wdata;
        wire ram_write = !init_done_reg || half_write[half] && write_ways[half][g];

        hl_secded_enc #(
            .DATA_W(ENTRY_W)
        ) u_enc (
            .data(write_entry[half][g*ENTRY_W+:ENTRY_W]),
            .code(wr_code)
        );

        assign ram_wdata = !init_done_reg ? {CODE_W{1'b0}}
            : inject_half[half] ? wr_code ^ inj_mask[CODE_W-1:0] : wr_code;

        hl_ram_sp #(
            .DEPTH(HALF_DEPTH),
            .WIDTH(CODE_W)
        ) u_ram (
            .clk(clk),
            .en(ram_write || half_read[half]),
            .we(ram_write),
            .addr(!init_done_reg ? half_addr(
                init_set_reg
            ) : ram_write ? half_addr(
                write_set[half]
            ) : half_addr(
                set_reg[1]
            )),
            .wdata(ram_wdata),
            .rdata(half_rdata[half]),
            .sleep(way_sleep[g])
        );
      end

      assign rd_code[g*CODE_W+:CODE_W] = {CODE_W{rd_odd_reg[g]}} & half_rdata[1]
          | {CODE_W{rd_even_reg[g]}} & half_rdata[0];

      hl_secded_check #(
          .DATA_W(ENTRY_W)
      ) u_check (
          .code(rd_code[g*CODE_W+:CODE_W]),
          .syndrome(rd_syndrome[g*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  // replacement state and placement

  wire [ROW_W-1:0] rd_row;
  wire [TAG_W-1:0] tag3 = line_reg[3][`HL_LINE_ADDR_W-1-:TAG_W];
  wire [TAG_W-1:0] tag4 = line_reg[4][`HL_LINE_ADDR_W-1-:TAG_W];
  reg [EN_W-1:0] entry3;
  reg [ROW_W-1:0] row3;
  wire [NUM_WAYS-1:0] place_onehot;
  wire [WAY_W-1:0] place_way;
  wire [`HL_SLOT_W-1:0] place_slot;
  wire place_any;
  wire [`HL_PLACE_W-1:0] place_kind;
  wire place_evict;
  wire [LINES-1:0] place_evict_lines;
  wire [`HL_VICS_W-1:0] place_victims;
  wire [ROW_W-1:0] place_row;
  wire [NUM_WAYS-1:0] port_mask3 = part_mask[port_reg[3]*`HL_WAY_MASK_W+:NUM_WAYS];
  wire [NUM_WAYS-1:0] alloc_mask3 =
      (valid_reg[3] && kind_reg[3] == `HL_OP_FILL) ? port_mask3 & ~way_off : {NUM_WAYS{1'b0}};

  hl_repl #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_repl (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(valid_reg[1]),
      .rd_set(set_reg[1]),
      .rd_row(rd_row),
      .wr_en(!init_done_reg || wr_row_en_reg),
      .wr_set(!init_done_reg ? init_set_reg : set_reg[5]),
      .wr_row(!init_done_reg ? {ROW_W{1'b0}} : row5),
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
    if (!rst_n) begin
      old_row_en_reg <= 1'b0;
    end else begin
      old_row_en_reg <= wr_row_en_reg;
    end
    old_row_set_reg <= set_reg[5];
    old_row_reg <= row5;
  end

  // cycle 2: forward, keep codewords and syndromes

  // the syndrome is taken from the RAM output before the cycle 2 register, so the placement
  // costs of cycle 3 already see corrected entries and a single-bit error never moves a victim

  wire fwd2 = valid_reg[5] && set_reg[5] == set_reg[2];
  wire fwd3 = valid_reg[5] && set_reg[5] == set_reg[3];
  wire fwd4 = valid_reg[5] && set_reg[5] == set_reg[4];

  reg [NUM_WAYS*CODE_W-1:0] code3_reg;
  reg [NUM_WAYS*CHECK_W-1:0] syn3_reg;
  reg [ROW_W-1:0] row3_reg;

  // queued writes of the set that cycle 1 read around, the youngest last
  reg [NUM_WAYS-1:0] queue_fwd;
  reg [EN_W-1:0] queue_entry;
  integer b;
  always @* begin
    queue_fwd   = {NUM_WAYS{1'b0}};
    queue_entry = {EN_W{1'b0}};
    for (q = 0; q < WQ_SLOTS; q = q + 1) begin
      for (b = 0; b < NUM_WAYS; b = b + 1) begin
        if (q % WQ_DEPTH < wq_count_reg[q/WQ_DEPTH] && wq_set_reg[q] == set_reg[2]
            && wq_ways_reg[q][b]) begin
          queue_fwd[b] = 1'b1;
          queue_entry[b*ENTRY_W+:ENTRY_W] = wq_entry_reg[q][b*ENTRY_W+:ENTRY_W];
        end
      end
    end
  end

  integer a;
  always @(posedge clk) begin
    for (a = 0; a < NUM_WAYS; a = a + 1) begin
      if (fwd2 && wr_ways_reg[a]) begin
        code3_reg[a*CODE_W+:CODE_W]  <= {{CHECK_W{1'b0}}, wr_entry_reg[a*ENTRY_W+:ENTRY_W]};
        syn3_reg[a*CHECK_W+:CHECK_W] <= {CHECK_W{1'b0}};
      end else if (queue_fwd[a]) begin
        code3_reg[a*CODE_W+:CODE_W]  <= {{CHECK_W{1'b0}}, queue_entry[a*ENTRY_W+:ENTRY_W]};
        syn3_reg[a*CHECK_W+:CHECK_W] <= {CHECK_W{1'b0}};
      end else begin
        code3_reg[a*CODE_W+:CODE_W]  <= rd_code[a*CODE_W+:CODE_W];
        syn3_reg[a*CHECK_W+:CHECK_W] <= rd_syndrome[a*CHECK_W+:CHECK_W];
      end
    end
    if (fwd2 && wr_row_en_reg) begin
      row3_reg <= row5;
    end else if (old_row_en_reg && old_row_set_reg == set_reg[2]) begin
      row3_reg <= old_row_reg;
    end else begin
      row3_reg <= rd_row;
    end
  end

  // cycle 3: correct, forward, compare

  wire [EN_W-1:0] fixed3;
  wire [NUM_WAYS-1:0] corrected3;
  wire [NUM_WAYS-1:0] uncorrectable3;

  generate
    for (g = 0; g < NUM_WAYS; g = g + 1) begin : g_dec
      hl_secded_dec #(
          .DATA_W(ENTRY_W)
      ) u_dec (
          .code(code3_reg[g*CODE_W+:CODE_W]),
          .syndrome(syn3_reg[g*CHECK_W+:CHECK_W]),
          .data(fixed3[g*ENTRY_W+:ENTRY_W]),
          .corrected(corrected3[g]),
          .uncorrectable(uncorrectable3[g])
      );
    end
  endgenerate

  reg [NUM_WAYS-1:0] match3;
  reg [NUM_WAYS-1:0] corr3;
  reg [NUM_WAYS-1:0] unc3;
  integer c;
  always @* begin
    entry3 = fixed3;
    corr3  = corrected3;
    unc3   = uncorrectable3;
    for (c = 0; c < NUM_WAYS; c = c + 1) begin
      if (fwd3 && wr_ways_reg[c]) begin
        entry3[c*ENTRY_W+:ENTRY_W] = wr_entry_reg[c*ENTRY_W+:ENTRY_W];
        corr3[c] = 1'b0;
        unc3[c] = 1'b0;
      end
      match3[c] = entry3[c*ENTRY_W+:TAG_W] == tag3;
    end
    row3 = (fwd3 && wr_row_en_reg) ? row5 : row3_reg;
  end

  // A hit in cycle 3 is decided as the same hit in cycle 4 unless the operation ahead of it, of
  // the same set, forwards its tag writes. A read hit, and a write hit on an uncompressed line,
  // take no MSHR, so admission need not hold one for them in cycle 4.
  wire read3 = kind_reg[3] == `HL_OP_READ;
  wire write3 = kind_reg[3] == `HL_OP_WRITE;
  wire [1:0] line3 = line_reg[3][1:0];
  reg [NUM_WAYS-1:0] plain3;
  integer v;
  always @* begin
    for (v = 0; v < NUM_WAYS; v = v + 1) begin
      plain3[v] = match3[v] && entry3[v*ENTRY_W+LS_LO+line3*`HL_LSTATE_W+`HL_LSTATE_VALID]
          && (read3 || (!entry3[v*ENTRY_W+LS_LO+line3*`HL_LSTATE_W+`HL_LSTATE_ZERO]
          && entry3[v*ENTRY_W+TAG_W+:`HL_CLASS_W] == `HL_CLASS_64));
    end
  end

  reg plain_hit4_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      plain_hit4_reg <= 1'b0;
    end else begin
      plain_hit4_reg <= valid_reg[3] && (read3 || write3) && |plain3
          && !(valid_reg[4] && set_reg[4] == set_reg[3]);
    end
  end
  assign plain_hit4 = plain_hit4_reg;

  reg [EN_W-1:0] entry4_reg;
  reg [NUM_WAYS-1:0] match4_reg;
  reg [NUM_WAYS-1:0] corr4_reg;
  reg [NUM_WAYS-1:0] unc4_reg;
  reg [NUM_WAYS*CHECK_W-1:0] syn4_reg;
  reg [ROW_W-1:0] row4_reg;
  reg [NUM_WAYS-1:0] alloc_mask4_reg;

  always @(posedge clk) begin
    entry4_reg <= entry3;
    match4_reg <= match3;
    corr4_reg <= corr3;
    unc4_reg <= unc3;
    syn4_reg <= syn3_reg;
    row4_reg <= row3;
    alloc_mask4_reg <= alloc_mask3;
  end

  // cycle 4: forward, hit, decide

  reg [EN_W-1:0] entry4;
  reg [NUM_WAYS-1:0] match4;
  reg [NUM_WAYS-1:0] corr4;
  reg [NUM_WAYS-1:0] unc4;
  reg [ROW_W-1:0] row4;
  integer d;
  always @* begin
    entry4 = entry4_reg;
    match4 = match4_reg;
    corr4  = corr4_reg;
    unc4   = unc4_reg;
    for (d = 0; d < NUM_WAYS; d = d + 1) begin
      if (fwd4 && wr_ways_reg[d]) begin
        entry4[d*ENTRY_W+:ENTRY_W] = wr_entry_reg[d*ENTRY_W+:ENTRY_W];
        match4[d] = wr_entry_reg[d*ENTRY_W+:TAG_W] == tag4;
        corr4[d] = 1'b0;
        unc4[d] = 1'b0;
      end
    end
    row4 = (fwd4 && wr_row_en_reg) ? row5 : row4_reg;
  end

  wire [`HL_OP_W-1:0] kind4 = kind_reg[4];
  wire port_op4 = kind4 == `HL_OP_READ || kind4 == `HL_OP_WRITE;
  wire [NUM_WAYS-1:0] port_mask4 = part_mask[port_reg[4]*`HL_WAY_MASK_W+:NUM_WAYS];

  // decision
  wire n_uncorrectable;
  wire [WAY_W-1:0] n_error_way;
  wire [NUM_WAYS-1:0] n_wr_ways;
  wire [EN_W-1:0] n_wr_entry;
  wire n_row_en;
  wire [ROW_W-1:0] n_row;
  wire n_dop_a;
  wire [DOP_ENTRY_W-1:0] n_dop_a_data;
  wire n_dop_b;
  wire [DOP_ENTRY_W-1:0] n_dop_b_data;
  wire n_mq;
  wire n_fill_done;
  wire n_placed;
  wire n_vic;
  wire [2:0] n_vic_count;
  wire [LINES*`HL_LINE_ADDR_W-1:0] n_vic_lines;
  wire n_release;
  wire [2:0] n_vb_return;
  wire n_rsp_error;
  wire n_record;
  wire [WAY_W-1:0] n_way;
  wire n_dw;
  wire [WAY_W-1:0] n_dw_way;
  wire [LINES-1:0] n_dw_lines;
  wire [`HL_RESULT_W-1:0] n_result;
  wire n_victim_valid;
  wire [`HL_SB_ADDR_W-1:0] n_victim_sb;
  wire [LINES-1:0] n_victim_lines;
  wire [LINES-1:0] n_victim_dirty;
  wire [LINES-1:0] n_victim_zero;
  wire [LINES*`HL_SLOT_W-1:0] n_victim_slots;
  wire [`HL_CLASS_W-1:0] n_class;
  wire [`HL_SLOT_W-1:0] n_slot;
  wire n_extract;
  wire n_extract_read;
  wire n_extract_poison;
  wire [NUM_WAYS-1:0] n_invalidate;
  wire [`HL_EV_W-1:0] n_ev;
  wire [`HL_HIT_MACROS_W-1:0] n_hit_macros;
  wire n_terr;
  wire [`HL_SYNDROME_W-1:0] n_syndrome;
  wire [`HL_ADDR_W-1:0] n_terr_addr;
  wire [`HL_LINE_ADDR_W-1:0] n_mnt_line;
  wire [LINES-1:0] n_mnt_wb;
  wire [LINES-1:0] n_mnt_drop;
  wire n_mnt_repeat;
  wire n_mnt_error;

  wire [LINES-1:0] lines4 = kept_lines[4];

  hl_tag_decide #(
      .BANK_ID (BANK_ID),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_decide (
      .valid(valid_reg[4]),
      .kind(kind_reg[4]),
      .set(set_reg[4]),
      .line_addr(line_reg[4]),
      .port(port_reg[4]),
      .index(index_reg[4]),
      .wdata(wdata_reg[4]),
      .wmask(wmask_reg[4]),
      .fill_dirty(fill_dirty_reg[4]),
      .fill_poison(fill_poison_reg[4]),
      .fill_class(fill_class_reg[4]),
      .way(way_reg[4]),
      .macro(macro_reg[4]),
      .lines(lines4),
      .mnt_op(mnt_reg[4][1:0]),
      .mnt_range(mnt_reg[4][MNT_RANGE]),
      .mnt_clear(mnt_reg[4][MNT_CLEAR]),
      .entry(entry4),
      .match(match4),
      .corr(corr4),
      .unc(unc4),
      .syndrome(syn4_reg),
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
      .dec_row_en(n_row_en),
      .dec_row(n_row),
      .dec_dop_a(n_dop_a),
      .dec_dop_a_data(n_dop_a_data),
      .dec_dop_b(n_dop_b),
      .dec_dop_b_data(n_dop_b_data),
      .dec_mq(n_mq),
      .dec_fill_done(n_fill_done),
      .dec_placed(n_placed),
      .dec_vic(n_vic),
      .dec_vic_count(n_vic_count),
      .dec_vic_lines(n_vic_lines),
      .dec_release(n_release),
      .dec_vb_return(n_vb_return),
      .dec_rsp_error(n_rsp_error),
      .dec_record(n_record),
      .dec_way(n_way),
      .dec_dw(n_dw),
      .dec_dw_way(n_dw_way),
      .dec_dw_lines(n_dw_lines),
      .dec_result(n_result),
      .dec_victim_valid(n_victim_valid),
      .dec_victim_sb(n_victim_sb),
      .dec_victim_lines(n_victim_lines),
      .dec_victim_dirty(n_victim_dirty),
      .dec_victim_zero(n_victim_zero),
      .dec_victim_slots(n_victim_slots),
      .dec_class(n_class),
      .dec_slot(n_slot),
      .dec_extract(n_extract),
      .dec_extract_read(n_extract_read),
      .dec_extract_poison(n_extract_poison),
      .dec_invalidate(n_invalidate),
      .dec_ev(n_ev),
      .dec_hit_macros(n_hit_macros),
      .dec_terr(n_terr),
      .dec_syndrome(n_syndrome),
      .dec_terr_addr(n_terr_addr),
      .dec_mnt_line(n_mnt_line),
      .dec_mnt_wb(n_mnt_wb),
      .dec_mnt_drop(n_mnt_drop),
      .dec_mnt_repeat(n_mnt_repeat),
      .dec_mnt_error(n_mnt_error)
  );

  // predictor lookup and samples

  `include "hl_pred_sampled.vh"

  function [`HL_SIZE_W-1:0] line_size;
    input [`HL_CLASS_W-1:0] line_class;
    begin
      case (line_class)
        `HL_CLASS_64: line_size = 3'd4;
        `HL_CLASS_32: line_size = 3'd2;
        `HL_CLASS_16: line_size = 3'd1;
        default: line_size = 3'd0;
      endcase
    end
  endfunction

  wire [`HL_OP_W-1:0] kind3 = kind_reg[3];
  assign lk_valid = valid_reg[3]
      && (kind3 == `HL_OP_READ || kind3 == `HL_OP_WRITE || kind3 == `HL_OP_FILL);
  assign lk_sig = sig_reg[3];

  // The predicted RRPV replaces the SRRIP value of the decision only in cycle 5, behind a
  // registered select, so the lookup result stays off the cycle-4 placement minimum.
  wire sample_kind4 = port_op4 || kind4 == `HL_OP_FILL;
  wire access4 = port_op4 && (n_result == `HL_RESULT_HIT || n_result == `HL_RESULT_MISS);
  wire [LINES-1:0] line_onehot4 = {{(LINES - 1) {1'b0}}, 1'b1} << line_reg[4][1:0];
  wire [NUM_WAYS-1:0] way_onehot4 = {{(NUM_WAYS - 1) {1'b0}}, 1'b1} << n_way;

  reg [NUM_WAYS*LINES-1:0] rrpv_field_reg;
  reg [`HL_RRPV_W-1:0] rrpv_value_reg;
  integer r;
  integer o;

  always @(posedge clk) begin
    if (!rst_n) begin
      rrpv_field_reg <= {NUM_WAYS * LINES{1'b0}};
      pred_op_valid <= 1'b0;
      duel_valid <= 1'b0;
    end else begin
      for (r = 0; r < NUM_WAYS * LINES; r = r + 1) begin
        rrpv_field_reg[r] <= valid_reg[4] && n_row_en && sample_kind4 && way_onehot4[r/LINES]
            && line_onehot4[r%LINES];
      end
      pred_op_valid <= valid_reg[4];
      duel_valid <= valid_reg[4] && access4;
    end
    rrpv_value_reg <= kind4 == `HL_OP_FILL ? lk_insert_rrpv : lk_promote_rrpv;
    pred_op_rsv <= sample_kind4 && sampled_set(set_reg[4]);
    pred_op_access <= sample_kind4 && sampled_set(set_reg[4]) && access4;
    pred_op_fill <= kind4 == `HL_OP_FILL && sampled_set(set_reg[4]) && n_placed;
    pred_op_hit <= n_result == `HL_RESULT_HIT;
    pred_op_size <= line_size(n_class);
    duel_hit <= n_result == `HL_RESULT_HIT;
    duel_write <= kind4 == `HL_OP_WRITE;
  end

  always @* begin
    row5 = wr_row_reg;
    for (o = 0; o < NUM_WAYS * LINES; o = o + 1) begin
      if (rrpv_field_reg[o]) row5[o*`HL_RRPV_W+:`HL_RRPV_W] = rrpv_value_reg;
    end
  end

  assign mq_comp = duel_compress;

  // cycle 5

  reg dop_a_reg;
  reg [DOP_ENTRY_W-1:0] dop_a_data_reg;
  reg dop_b_reg;
  reg [DOP_ENTRY_W-1:0] dop_b_data_reg;

  // log of every decision, read by the bound logger
  /* verilator lint_off UNUSEDSIGNAL */
  reg log_valid;
  reg [`HL_OP_W-1:0] log_op;
  reg [`HL_LINE_ADDR_W-1:0] log_line_addr;
  reg [`HL_PORT_W-1:0] log_port;
  reg [`HL_IDX_W-1:0] log_index;
  reg [`HL_RESULT_W-1:0] log_result;
  reg [3:0] log_way;
  reg log_placed;
  reg [15:0] log_alloc_mask;
  reg log_victim_valid;
  reg [31:0] log_victim_sb;
  reg [3:0] log_victim_lines;
  reg [3:0] log_victim_dirty;
  reg [3:0] log_victim_zero;
  reg [7:0] log_victim_slots;
  reg [1:0] log_class;
  reg [1:0] log_slot;
  reg log_zero;
  reg log_extract;
  reg [15:0] log_invalidate_ways;
  reg log_fill_dirty;
  reg log_fill_poison;
  reg log_fill_comp;
  reg log_fill_zdet;
  reg [63:0] log_wmask;
  reg [511:0] log_wdata;
  reg [2:0] log_mnt;
  reg [`HL_SET_LOG_W-1:0] log_set;
  reg [3:0] log_wb;
  reg [3:0] log_drop;
  reg log_repeat;
  /* verilator lint_on UNUSEDSIGNAL */

  wire decide = valid_reg[4];
  wire maint4 = kind4 == `HL_OP_MAINT;

  reg [3:0] wide_way;
  reg [15:0] wide_alloc;
  reg [15:0] wide_invalidate;
  reg [`HL_SET_LOG_W-1:0] wide_set;
  always @* begin
    wide_set = {`HL_SET_LOG_W{1'b0}};
    wide_set[SET_W-1:0] = set_reg[4];
    wide_way = 4'd0;
    wide_way[WAY_W-1:0] = n_way;
    wide_alloc = 16'd0;
    wide_alloc[NUM_WAYS-1:0] = port_op4 ? port_mask4 : alloc_mask4_reg;
    wide_invalidate = 16'd0;
    wide_invalidate[NUM_WAYS-1:0] = n_invalidate;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ways_reg <= {NUM_WAYS{1'b0}};
      wr_row_en_reg <= 1'b0;
      dop_a_reg <= 1'b0;
      dop_b_reg <= 1'b0;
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
      log_valid <= 1'b0;
      mnt_done <= 1'b0;
      mnt_tag_error <= 1'b0;
      mnt_repeat <= 1'b0;
    end else begin
      wr_ways_reg <= decide ? n_wr_ways : {NUM_WAYS{1'b0}};
      wr_row_en_reg <= decide && n_row_en;
      dop_a_reg <= decide && n_dop_a;
      dop_b_reg <= decide && n_dop_b;
      mq_valid <= decide && n_mq;
      fill_done_valid <= decide && n_fill_done;
      vic_alloc_valid <= decide && n_vic;
      res_release <= decide && n_release;
      res_vb_return <= decide ? n_vb_return : 3'd0;
      res_rsp_error <= decide && n_rsp_error;
      res_record <= decide && n_record;
      dw_valid <= decide && n_dw;
      terr_valid <= decide && n_terr;
      ev_pulse <= decide ? n_ev : {`HL_EV_W{1'b0}};
      ev_hit_macros <= decide ? n_hit_macros : {`HL_HIT_MACROS_W{1'b0}};
      log_valid <= decide;
      mnt_done <= decide && maint4;
      mnt_tag_error <= decide && maint4 && n_mnt_error;
      mnt_repeat <= decide && maint4 && n_mnt_repeat;
    end
    wr_entry_reg <= n_wr_entry;
    wr_row_reg <= n_row;
    dop_a_data_reg <= n_dop_a_data;
    dop_b_data_reg <= n_dop_b_data;
    mq_no_alloc <= port_mask4 == {NUM_WAYS{1'b0}};
    mq_zdet <= zero_en;
    mq_extract <= n_extract;
    mq_extract_read <= n_extract_read;
    mq_poison <= n_extract_poison;
    fill_done_placed <= n_placed;
    vic_alloc_count <= n_vic_count;
    vic_alloc_line_addr <= n_vic_lines;
    res_way <= n_way;
    dw_way <= n_dw_way;
    dw_lines <= n_dw_lines;
    terr_uncorrectable <= n_uncorrectable;
    terr_way <= n_error_way;
    terr_syndrome <= n_syndrome;
    terr_addr <= n_terr_addr;
    terr_addr_valid <= !n_uncorrectable;

    log_op <= kind4;
    log_line_addr <= maint4 ? n_mnt_line : line_reg[4];
    log_port <= (port_op4 || kind4 == `HL_OP_FILL) ? port_reg[4] : {`HL_PORT_W{1'b0}};
    log_index <= port_op4 ? index_reg[4] : {`HL_IDX_W{1'b0}};
    log_result <= n_result;
    log_way <= wide_way;
    log_placed <= n_placed;
    log_alloc_mask <= wide_alloc;
    log_victim_valid <= n_victim_valid;
    log_victim_sb <= n_victim_sb;
    log_victim_lines <= n_victim_lines;
    log_victim_dirty <= n_victim_dirty;
    log_victim_zero <= n_victim_zero;
    log_victim_slots <= n_victim_slots;
    log_class <= n_class;
    log_slot <= n_slot;
    log_zero <= n_class == `HL_CLASS_NONE;
    log_extract <= n_extract;
    log_invalidate_ways <= wide_invalidate;
    log_fill_dirty <= kind4 == `HL_OP_FILL && fill_dirty_reg[4];
    log_fill_poison <= kind4 == `HL_OP_FILL && fill_poison_reg[4];
    log_fill_comp <= kind4 == `HL_OP_FILL && fill_comp_reg[4];
    log_fill_zdet <= kind4 == `HL_OP_FILL && fill_zdet_reg[4];
    log_wmask <= kind4 == `HL_OP_WRITE ? wmask_reg[4] : {`HL_MASK_W{1'b0}};
    log_wdata <= kind4 == `HL_OP_WRITE ? wdata_reg[4] : {`HL_LINE_W{1'b0}};
    log_mnt <= mnt_reg[4][MNT_CLEAR] ? 3'd4 : {1'b0, mnt_reg[4][1:0]};
    log_set <= wide_set;
    log_wb <= n_mnt_wb;
    log_drop <= n_mnt_drop;
    log_repeat <= n_mnt_repeat;
  end

  assign res_set = set_reg[5];
  assign mq_write = kind_reg[5] == `HL_OP_WRITE;
  assign mq_line_addr = line_reg[5];
  assign mq_port = port_reg[5];
  assign mq_index = index_reg[5];
  assign mq_signature = sig_reg[5];
  assign mq_wdata = wdata_reg[5];
  assign mq_wmask = wmask_reg[5];
  assign fill_done_id = fill_id_reg[5];

  // data operation issue, victim read ahead of the fill write

  // an extraction read names the MSHR its miss takes in this cycle, so its data finds it
  localparam INDEX_LO = `HL_PORT_W + 1 + `HL_LINE_ADDR_W + `HL_MASK_W + `HL_LINE_W +
      `HL_MACROS_PER_WAY + WAY_W + SET_W + `HL_DOP_W;
  wire extract_issue = dop_b_data_reg[`HL_DOP_W-1:0] == `HL_DOP_EXTRACT;
  wire [DOP_ENTRY_W-1:0] dop_b_issue = dop_b_data_reg | (extract_issue ?
      {{(DOP_ENTRY_W - INDEX_LO - `HL_MSHR_ID_W) {1'b0}}, mq_alloc_id, {INDEX_LO{1'b0}}} :
      {DOP_ENTRY_W{1'b0}});

  // a fill with a dirty victim decides two data operations in one cycle, so a short queue
  // spreads them, and the admission count of owed operations bounds it

  wire [DOP_ENTRY_W-1:0] queue_head;
  wire queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [$clog2(DOPQ_DEPTH + 1)-1:0] queue_count;
  wire bypass = queue_empty;
  wire [DOP_ENTRY_W-1:0] issue = !queue_empty ? queue_head : dop_a_reg ? dop_a_data_reg
      : dop_b_issue;

  hl_bank_mpq #(
      .WIDTH (DOP_ENTRY_W),
      .DEPTH (DOPQ_DEPTH),
      .PUSHES(2)
  ) u_dop_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push({dop_b_reg && !(bypass && !dop_a_reg), dop_a_reg && !bypass}),
      .push_data({dop_b_issue, dop_a_data_reg}),
      .pop(!queue_empty),
      .head(queue_head),
      .empty(queue_empty),
      .count(queue_count),
      .overflow(queue_overflow)
  );

  assign dop_valid = !queue_empty || dop_a_reg || dop_b_reg;

  // operations decided but not yet taken by the data array
  reg [3:0] backlog;
  always @* begin
    backlog = 4'd0;
    backlog[$clog2(DOPQ_DEPTH+1)-1:0] = queue_count;
    backlog = backlog + {3'd0, dop_a_reg} + {3'd0, dop_b_reg};
  end
  assign dop_backlog = backlog;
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
