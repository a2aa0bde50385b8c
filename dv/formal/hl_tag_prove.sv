`include "hl_defs.vh"

module hl_tag_prove #(
    parameter NUM_SETS   = 2,
    parameter NUM_WAYS   = 4,
    parameter LINE_LOW_W = 9,
    parameter MSHRS      = 2,
    parameter PENDING    = 4
) (
    input wire clk,
    input wire rst_n,
    input wire adm_valid,
    input wire [`HL_OP_W-1:0] adm_kind,
    input wire [LINE_LOW_W-1:0] adm_line_low,
    input wire [`HL_PORT_W-1:0] adm_port,
    input wire [`HL_MASK_W-1:0] adm_wmask,
    input wire adm_fill_dirty,
    input wire adm_fill_poison,
    input wire adm_fill_comp,
    input wire [`HL_CLASS_W-1:0] adm_fill_class,
    input wire adm_fill_zdet,
    input wire [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_mask,
    input wire zero_en,
    input wire [`HL_RRPV_W-1:0] lk_insert_rrpv,
    input wire [`HL_RRPV_W-1:0] lk_promote_rrpv,
    input wire duel_compress,
    input wire fadm_valid,
    input wire [LINE_LOW_W-1:0] fadm_line_low,
    input wire [`HL_PORT_W-1:0] fadm_port,
    input wire fadm_fill_dirty,
    input wire fadm_fill_poison,
    input wire fadm_fill_comp,
    input wire [`HL_CLASS_W-1:0] fadm_fill_class,
    input wire fadm_fill_zdet,
    input wire [`HL_RRPV_W-1:0] lk_fill_insert_rrpv,
    input wire [PENDING-1:0] move,

    // the set the induction job follows
    input wire [$clog2(NUM_SETS)-1:0] watch_set
);
  localparam SET_W = $clog2(NUM_SETS);
  localparam TAG_W = 30 - SET_W;
  localparam LS_LO = TAG_W + `HL_CLASS_W;
  localparam ENTRY_W = LS_LO + `HL_LINE_STATE_W;
  localparam LINES = `HL_LINES_PER_SB;
  localparam SLOT_W = $clog2(PENDING);
  localparam DEPTH = 5;

  // a window of lines keeps tags and sets colliding
  wire [`HL_LINE_ADDR_W-1:0] adm_line_addr = {
    {(`HL_LINE_ADDR_W - LINE_LOW_W) {1'b0}}, adm_line_low
  };
  wire [SET_W-1:0] adm_set = adm_line_addr[`HL_LINE_IDX_W+2+:SET_W];
  wire [`HL_LINE_ADDR_W-1:0] fadm_line_addr = {
    {(`HL_LINE_ADDR_W - LINE_LOW_W) {1'b0}}, fadm_line_low
  };
  wire [SET_W-1:0] fadm_set = fadm_line_addr[`HL_LINE_IDX_W+2+:SET_W];

  // bank 0 takes the lines whose superblock fields fold to 0
  reg [`HL_BANK_W-1:0] adm_bank;
  reg [`HL_BANK_W-1:0] fadm_bank;
  always @* begin
    adm_bank  = {`HL_BANK_W{1'b0}};
    fadm_bank = {`HL_BANK_W{1'b0}};
    for (int f = 0; f < `HL_SB_ADDR_W / 2; f = f + 1) begin
      adm_bank  = adm_bank ^ adm_line_addr[`HL_LINE_IDX_W+2*f+:2];
      fadm_bank = fadm_bank ^ fadm_line_addr[`HL_LINE_IDX_W+2*f+:2];
    end
  end

  wire init_done;
  wire mq_valid;
  wire [`HL_LINE_ADDR_W-1:0] mq_line_addr;
  wire mq_no_alloc;
  wire mq_extract;
  wire vic_alloc_valid;
  wire [1:0] wq_hold;

  hl_tag #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .FB_W(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .adm_valid(adm_valid),
      .adm_kind(adm_kind),
      .adm_set(adm_set),
      .adm_line_addr(adm_line_addr),
      .adm_port(adm_port),
      .adm_index(7'd0),
      .adm_signature(16'd0),
      .adm_wdata({`HL_LINE_W{1'b0}}),
      .adm_wmask(adm_wmask),
      .fadm_valid(fadm_valid),
      .fadm_line_addr(fadm_line_addr),
      .fadm_port(fadm_port),
      .fadm_signature(16'd0),
      .fadm_fill_id(1'b0),
      .fadm_fill_dirty(fadm_fill_dirty),
      .fadm_fill_poison(fadm_fill_poison),
      .fadm_fill_comp(fadm_fill_comp),
      .fadm_fill_class(fadm_fill_class),
      .fadm_fill_zdet(fadm_fill_zdet),
      .fadm_wdata({`HL_LINE_W{1'b0}}),
      .adm_fill_id(1'b0),
      .adm_fill_dirty(adm_fill_dirty),
      .adm_fill_poison(adm_fill_poison),
      .adm_fill_comp(adm_fill_comp),
      .adm_fill_class(adm_fill_class),
      .adm_fill_zdet(adm_fill_zdet),
      .adm_way(2'd0),
      .adm_macro(2'd0),
      .adm_lines(4'd0),
      .adm_mnt_op(2'd0),
      .adm_mnt_range(1'b0),
      .adm_mnt_clear(1'b0),
      .part_mask(part_mask),
      .zero_en(zero_en),
      .way_off(4'd0),
      .way_sleep(4'd0),
      .drain_load(1'b0),
      .older_writes_done(),
      .dop_valid(),
      .dop_kind(),
      .dop_set(),
      .dop_way(),
      .dop_macro_mask(),
      .dop_wdata(),
      .dop_wmask(),
      .dop_line_addr(),
      .dop_respond(),
      .dop_port(),
      .dop_index(),
      .dop_poison(),
      .dop_class(),
      .dop_victims(),
      .dop_backlog(),
      .mq_valid(mq_valid),
      .mq_write(),
      .mq_line_addr(mq_line_addr),
      .mq_port(),
      .mq_index(),
      .mq_signature(),
      .mq_wdata(),
      .mq_wmask(),
      .mq_no_alloc(mq_no_alloc),
      .mq_comp(),
      .mq_zdet(),
      .mq_extract(mq_extract),
      .mq_extract_read(),
      .mq_poison(),
      .mq_alloc_id(6'd0),
      .fill_done_valid(),
      .fill_done_id(),
      .fill_done_placed(),
      .vic_alloc_valid(vic_alloc_valid),
      .vic_alloc_count(),
      .vic_alloc_line_addr(),
      .res_release(),
      .res_vb_return(),
      .res_rsp_error(),
      .res_record(),
      .res_set(),
      .res_way(),
      .dw_valid(),
      .dw_way(),
      .dw_lines(),
      .fres_set(),
      .fdw_valid(),
      .fdw_way(),
      .fdw_lines(),
      .mnt_done(),
      .mnt_tag_error(),
      .mnt_repeat(),
      .terr_valid(),
      .terr_uncorrectable(),
      .terr_way(),
      .terr_syndrome(),
      .terr_addr(),
      .terr_addr_valid(),
      .fterr_valid(),
      .fterr_uncorrectable(),
      .fterr_way(),
      .fterr_syndrome(),
      .fterr_addr(),
      .fterr_addr_valid(),
      .ev_pulse(),
      .ev_hit_macros(),
      .inj_arm(1'b0),
      .inj_mask(64'd0),
      .inj_done(),
      .lk_valid(),
      .lk_sig(),
      .lk_insert_rrpv(lk_insert_rrpv),
      .lk_promote_rrpv(lk_promote_rrpv),
      .lk_fill_valid(),
      .lk_fill_sig(),
      .lk_fill_insert_rrpv(lk_fill_insert_rrpv),
      .pred_op_valid(),
      .pred_op_rsv(),
      .pred_op_access(),
      .pred_op_fill(),
      .pred_op_hit(),
      .pred_op_size(),
      .duel_valid(),
      .duel_hit(),
      .duel_write(),
      .duel_compress(duel_compress),
      .wq_hold(wq_hold),
      .plain_hit4()
  );

  // the RAMs of the proof never sleep, so the reset sweep starts without the wake-up wait
  defparam dut.u_read.WAKE_CYCLES = 0;

  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  // lines with an outstanding miss, in an MSHR until they move into the fill buffer
  reg [PENDING-1:0] pending_reg;
  reg [PENDING-1:0] moved_reg;
  reg [`HL_LINE_ADDR_W-1:0] pending_line_reg[0:PENDING-1];

  // operations in the tag pipeline, and fills in the fill way
  reg [DEPTH-1:0] flight_valid_reg;
  reg [DEPTH-1:0] flight_fill_reg;
  reg [`HL_LINE_ADDR_W-1:0] flight_line_reg[0:DEPTH-1];
  reg [DEPTH-1:0] fflight_valid_reg;
  reg [`HL_LINE_ADDR_W-1:0] fflight_line_reg[0:DEPTH-1];

  reg miss_known;
  reg miss_room;
  reg [SLOT_W-1:0] miss_slot;
  reg [SLOT_W:0] mshrs_held;
  reg fill_known;
  reg line_filling;
  reg line_busy;
  reg fline_busy;
  reg set_busy;
  reg ffill_known;
  reg fline_filling;
  reg fset_busy;

  always @* begin
    miss_known = 1'b0;
    miss_room  = 1'b0;
    miss_slot  = {SLOT_W{1'b0}};
    mshrs_held = {(SLOT_W + 1) {1'b0}};
    fill_known = 1'b0;
    for (int p = PENDING - 1; p >= 0; p = p - 1) begin
      if (pending_reg[p] && pending_line_reg[p] == mq_line_addr) miss_known = 1'b1;
      if (!pending_reg[p]) begin
        miss_room = 1'b1;
        miss_slot = p;
      end
      if (pending_reg[p] && moved_reg[p] && pending_line_reg[p] == adm_line_addr) fill_known = 1'b1;
      mshrs_held = mshrs_held + (pending_reg[p] && !moved_reg[p]);
    end
    if (mshrs_held >= MSHRS) miss_room = 1'b0;
    ffill_known = 1'b0;
    for (int p = PENDING - 1; p >= 0; p = p - 1)
    if (pending_reg[p] && moved_reg[p] && pending_line_reg[p] == fadm_line_addr) ffill_known = 1'b1;
    line_filling  = 1'b0;
    fline_filling = 1'b0;
    line_busy     = 1'b0;
    fline_busy    = 1'b0;
    for (int d = 0; d < DEPTH; d = d + 1) begin
      if (flight_valid_reg[d] && flight_line_reg[d] == adm_line_addr) line_busy = 1'b1;
      if (flight_valid_reg[d] && flight_line_reg[d] == fadm_line_addr) fline_busy = 1'b1;
      if (flight_valid_reg[d] && flight_fill_reg[d] && flight_line_reg[d] == adm_line_addr)
        line_filling = 1'b1;
      if (fflight_valid_reg[d] && fflight_line_reg[d] == adm_line_addr) line_filling = 1'b1;
      if (flight_valid_reg[d] && flight_fill_reg[d] && flight_line_reg[d] == fadm_line_addr)
        fline_filling = 1'b1;
      if (fflight_valid_reg[d] && fflight_line_reg[d] == fadm_line_addr) fline_filling = 1'b1;
    end
    set_busy = flight_valid_reg[0] && flight_line_reg[0][`HL_LINE_IDX_W+2+:SET_W] == adm_set
        || fflight_valid_reg[0] && fflight_line_reg[0][`HL_LINE_IDX_W+2+:SET_W] == adm_set;
    fset_busy = flight_valid_reg[0] && flight_line_reg[0][`HL_LINE_IDX_W+2+:SET_W] == fadm_set
        || fflight_valid_reg[0] && fflight_line_reg[0][`HL_LINE_IDX_W+2+:SET_W] == fadm_set;
  end

  wire miss_new = mq_valid && !mq_no_alloc && !miss_known;
  wire fill_admit = adm_valid && adm_kind == `HL_OP_FILL;

  // a fill's line leaves the list with its tag write in cycle 5, when the bank frees its
  // fill-buffer entry
  reg [PENDING-1:0] done;
  always @* begin
    for (int p = 0; p < PENDING; p = p + 1)
    done[p] = pending_reg[p] &&
        (flight_valid_reg[DEPTH-1] && flight_fill_reg[DEPTH-1] &&
         pending_line_reg[p] == flight_line_reg[DEPTH-1] ||
         fflight_valid_reg[DEPTH-1] && pending_line_reg[p] == fflight_line_reg[DEPTH-1]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {PENDING{1'b0}};
      flight_valid_reg <= {DEPTH{1'b0}};
      fflight_valid_reg <= {DEPTH{1'b0}};
    end else begin
      moved_reg   <= moved_reg | move;
      pending_reg <= pending_reg & ~done;
      if (miss_new) begin
        pending_reg[miss_slot] <= 1'b1;
        moved_reg[miss_slot] <= move[miss_slot];
        pending_line_reg[miss_slot] <= mq_line_addr;
      end
      flight_valid_reg <= {flight_valid_reg[DEPTH-2:0], adm_valid};
      flight_fill_reg <= {flight_fill_reg[DEPTH-2:0], fill_admit};
      flight_line_reg[0] <= adm_line_addr;
      for (int d = 1; d < DEPTH; d = d + 1) flight_line_reg[d] <= flight_line_reg[d-1];
      fflight_valid_reg   <= {fflight_valid_reg[DEPTH-2:0], fadm_valid};
      fflight_line_reg[0] <= fadm_line_addr;
      for (int d = 1; d < DEPTH; d = d + 1) fflight_line_reg[d] <= fflight_line_reg[d-1];
    end
  end

  // set state after a decision
  wire valid4 = dut.valid_reg[4];
  wire [NUM_WAYS-1:0] unc4 = dut.unc4;
  wire [NUM_WAYS*ENTRY_W-1:0] state_after = dut.u_place.n_wr_entry;

  wire fvalid4 = dut.fill_valid[4];
  wire [NUM_WAYS-1:0] func4 = dut.way_unc4[NUM_WAYS+:NUM_WAYS];
  wire [NUM_WAYS*ENTRY_W-1:0] fstate_after = dut.u_fill_way.u_place.n_wr_entry;

  reg resident_once;
  reg fit;
  reg fresident_once;
  reg ffit;
  reg [LINES-1:0] fpresent[0:NUM_WAYS-1];
  reg [LINES-1:0] fused;
  reg [LINES-1:0] present[0:NUM_WAYS-1];
  reg [LINES-1:0] used;
  reg [`HL_CLASS_W-1:0] class_code;
  reg [`HL_SLOT_W-1:0] slot;
  reg [2:0] slots;

  always @* begin
    resident_once = 1'b1;
    fit = 1'b1;
    for (int a = 0; a < NUM_WAYS; a = a + 1)
    for (int l = 0; l < LINES; l = l + 1)
    present[a][l] = state_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_VALID] ||
        state_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_ZERO];

    for (int a = 0; a < NUM_WAYS; a = a + 1)
    for (int b = a + 1; b < NUM_WAYS; b = b + 1)
    if (!unc4[a] && !unc4[b] &&
        state_after[a*ENTRY_W+:TAG_W] == state_after[b*ENTRY_W+:TAG_W] &&
        |(present[a] & present[b]))
      resident_once = 1'b0;

    for (int a = 0; a < NUM_WAYS; a = a + 1) begin
      class_code = state_after[a*ENTRY_W+TAG_W+:`HL_CLASS_W];
      slots = class_code == `HL_CLASS_64 ? 3'd1 : class_code == `HL_CLASS_32 ? 3'd2 :
          class_code == `HL_CLASS_16 ? 3'd4 : 3'd0;
      used = {LINES{1'b0}};
      if (!unc4[a]) begin
        for (int l = 0; l < LINES; l = l + 1) begin
          slot = state_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W];
          if (state_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_VALID]) begin
            if (state_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_ZERO]) fit = 1'b0;
            if ({1'b0, slot} >= slots || used[slot]) fit = 1'b0;
            used[slot] = 1'b1;
          end
        end
      end
    end

    fresident_once = 1'b1;
    ffit = 1'b1;
    for (int a = 0; a < NUM_WAYS; a = a + 1)
    for (int l = 0; l < LINES; l = l + 1)
    fpresent[a][l] = fstate_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_VALID] ||
        fstate_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_ZERO];

    for (int a = 0; a < NUM_WAYS; a = a + 1)
    for (int b = a + 1; b < NUM_WAYS; b = b + 1)
    if (!func4[a] && !func4[b] &&
        fstate_after[a*ENTRY_W+:TAG_W] == fstate_after[b*ENTRY_W+:TAG_W] &&
        |(fpresent[a] & fpresent[b]))
      fresident_once = 1'b0;

    for (int a = 0; a < NUM_WAYS; a = a + 1) begin
      class_code = fstate_after[a*ENTRY_W+TAG_W+:`HL_CLASS_W];
      slots = class_code == `HL_CLASS_64 ? 3'd1 : class_code == `HL_CLASS_32 ? 3'd2 :
          class_code == `HL_CLASS_16 ? 3'd4 : 3'd0;
      fused = {LINES{1'b0}};
      if (!func4[a]) begin
        for (int l = 0; l < LINES; l = l + 1) begin
          slot = fstate_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W];
          if (fstate_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_VALID]) begin
            if (fstate_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_ZERO]) ffit = 1'b0;
            if ({1'b0, slot} >= slots || fused[slot]) ffit = 1'b0;
            fused[slot] = 1'b1;
          end
        end
      end
    end
  end

`ifdef INDUCT
  // one set, chosen freely and then held
  localparam CHECK_W = `HL_SECDED_CHECK_W(ENTRY_W);
  localparam CODE_W = ENTRY_W + CHECK_W;
  localparam QUEUE_DEPTH = 5;
  localparam EN_W = NUM_WAYS * ENTRY_W;

  reg [SET_W-1:0] watch_set_reg;
  always @(posedge clk) watch_set_reg <= watch_set;

  function automatic holds_line(input [ENTRY_W-1:0] entry, input [`HL_LINE_ADDR_W-1:0] line);
    holds_line = entry[0+:TAG_W] == line[`HL_LINE_ADDR_W-1-:TAG_W] &&
        (entry[LS_LO+line[1:0]*`HL_LSTATE_W+`HL_LSTATE_VALID] ||
         entry[LS_LO+line[1:0]*`HL_LSTATE_W+`HL_LSTATE_ZERO]);
  endfunction

  // no two ways with one tag hold the same line
  function automatic set_once(input [EN_W-1:0] state);
    set_once = 1'b1;
    for (int a = 0; a < NUM_WAYS; a = a + 1)
    for (int b = a + 1; b < NUM_WAYS; b = b + 1)
    for (int l = 0; l < LINES; l = l + 1)
    if (state[a*ENTRY_W+:TAG_W] == state[b*ENTRY_W+:TAG_W] &&
        (state[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_VALID] ||
         state[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_ZERO]) &&
        (state[b*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_VALID] ||
         state[b*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_ZERO]))
      set_once = 1'b0;
  endfunction

  function automatic [`HL_BANK_W-1:0] bank_of(input [`HL_LINE_ADDR_W-1:0] line);
    bank_of = {`HL_BANK_W{1'b0}};
    for (int f = 0; f < `HL_SB_ADDR_W / 2; f = f + 1)
    bank_of = bank_of ^ line[`HL_LINE_IDX_W+2*f+:2];
  endfunction

  function automatic way_fits(input [ENTRY_W-1:0] entry);
    reg [`HL_CLASS_W-1:0] code;
    reg [2:0] count;
    reg [LINES-1:0] taken;
    reg [`HL_SLOT_W-1:0] place;
    way_fits = 1'b1;
    code = entry[TAG_W+:`HL_CLASS_W];
    count = code == `HL_CLASS_64 ? 3'd1 : code == `HL_CLASS_32 ? 3'd2 :
        code == `HL_CLASS_16 ? 3'd4 : 3'd0;
    taken = {LINES{1'b0}};
    for (int l = 0; l < LINES; l = l + 1) begin
      place = entry[LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W];
      if (entry[LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_VALID]) begin
        if (entry[LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_ZERO]) way_fits = 1'b0;
        if ({1'b0, place} >= count || taken[place]) way_fits = 1'b0;
        taken[place] = 1'b1;
      end
    end
  endfunction

  // tag RAM words of the watched set, and what the reads of cycle 1 returned
  wire sweep_done = dut.u_read.init_done_reg;
  wire [SET_W-1:0] sweep_set = dut.u_read.init_set_reg;
  wire [CODE_W-1:0] ram_word[0:NUM_WAYS-1][0:1];
  wire [CODE_W-1:0] ram_read[0:NUM_WAYS-1][0:1];
  wire [CODE_W-1:0] ram_code[0:NUM_WAYS-1][0:1];

  genvar g;
  genvar h;
  for (g = 0; g < NUM_WAYS; g = g + 1) begin : g_ram_way
    for (h = 0; h < 2; h = h + 1) begin : g_ram_half
      assign ram_word[g][h] = dut.u_read.g_way[g].g_half[h].u_ram.g_flops.mem[h];
      assign ram_read[g][h] = dut.u_read.g_way[g].g_half[h].u_ram.g_flops.rdata_reg;
      hl_secded_enc #(
          .DATA_W(ENTRY_W)
      ) u_enc (
          .data(ram_word[g][h][ENTRY_W-1:0]),
          .code(ram_code[g][h])
      );
    end
  end

  // write queues of both halves, each of which holds one set at two sets
  wire [2:0] queue_count[0:1];
  wire [SET_W-1:0] queue_set[0:2*QUEUE_DEPTH-1];
  wire [NUM_WAYS-1:0] queue_ways[0:2*QUEUE_DEPTH-1];
  wire [NUM_WAYS*ENTRY_W-1:0] queue_entry[0:2*QUEUE_DEPTH-1];
  for (h = 0; h < 2; h = h + 1) begin : g_queue_half
    assign queue_count[h] = dut.u_write_queue.count_reg[h];
  end
  for (g = 0; g < 2 * QUEUE_DEPTH; g = g + 1) begin : g_queue_slot
    assign queue_set[g]   = dut.u_write_queue.set_reg[g];
    assign queue_ways[g]  = dut.u_write_queue.ways_reg[g];
    assign queue_entry[g] = dut.u_write_queue.entry_reg[g];
  end

  // cycle-5 writes and the stages of both ways
  wire [NUM_WAYS-1:0] write_ways = dut.op_wr_ways;
  wire [NUM_WAYS-1:0] fwrite_ways = dut.fill_wr_ways;
  wire [SET_W-1:0] stage_set[1:5];
  wire [SET_W-1:0] fstage_set[1:5];
  wire [`HL_LINE_ADDR_W-1:0] stage_line[1:5];
  wire [`HL_LINE_ADDR_W-1:0] fstage_line[1:5];
  wire [`HL_OP_W-1:0] stage_kind[1:5];
  for (g = 1; g <= 5; g = g + 1) begin : g_stage
    assign stage_set[g]   = dut.set_reg[g];
    assign stage_line[g]  = dut.line_reg[g];
    assign stage_kind[g]  = dut.kind_reg[g];
    assign fstage_line[g] = dut.u_fill_way.line_reg[g];
  end
  assign fstage_set[1] = dut.fill_set1;
  assign fstage_set[2] = dut.fill_set2;
  assign fstage_set[3] = dut.fill_set3;
  assign fstage_set[4] = dut.fill_set4;
  assign fstage_set[5] = dut.fill_set5;

  // latest state of the watched set: the RAM word, then its queued writes from the oldest, then
  // the cycle-5 writes
  reg [ENTRY_W-1:0] latest[0:NUM_WAYS-1];
  reg [EN_W-1:0] latest_state;
  reg latest_fit;
  reg [3:0] late[0:1];
  reg [1:0] early[0:1];
  reg [1:0] lookup;
  reg [1:0] queue_ok;
  reg queue_sets_ok;
  always @* begin
    for (int a = 0; a < NUM_WAYS; a = a + 1) begin
      latest[a] = ram_word[a][watch_set][ENTRY_W-1:0];
      for (int q = 0; q < QUEUE_DEPTH; q = q + 1)
      if (q < queue_count[watch_set] && queue_ways[watch_set*QUEUE_DEPTH+q][a])
        latest[a] = queue_entry[watch_set*QUEUE_DEPTH+q][a*ENTRY_W+:ENTRY_W];
      if (write_ways[a] && stage_set[5] == watch_set)
        latest[a] = dut.op_wr_entry[a*ENTRY_W+:ENTRY_W];
      if (fwrite_ways[a] && fstage_set[5] == watch_set)
        latest[a] = dut.fill_wr_entry[a*ENTRY_W+:ENTRY_W];
    end
    latest_fit = 1'b1;
    for (int a = 0; a < NUM_WAYS; a = a + 1) begin
      latest_state[a*ENTRY_W+:ENTRY_W] = latest[a];
      if (!way_fits(latest[a])) latest_fit = 1'b0;
    end

    queue_sets_ok = 1'b1;
    for (int q = 0; q < 2 * QUEUE_DEPTH; q = q + 1)
    if (q % QUEUE_DEPTH < queue_count[q/QUEUE_DEPTH] && queue_set[q] != q / QUEUE_DEPTH)
      queue_sets_ok = 1'b0;

    // queued writes and tag writers in flight per half, as the queue counts them
    for (int s = 0; s < 2; s = s + 1) begin
      late[s] = {1'b0, queue_count[s]} + (|write_ways && stage_set[5][0] == s[0]) +
          (|fwrite_ways && fstage_set[5][0] == s[0]);
      for (int t = 2; t <= 4; t = t + 1)
      late[s] = late[s] + (dut.valid_reg[t] && stage_kind[t] != `HL_OP_READ &&
          stage_set[t][0] == s[0]) + (dut.fill_valid[t] && fstage_set[t][0] == s[0]);
      early[s] = (dut.valid_reg[1] && stage_kind[1] != `HL_OP_READ && stage_set[1][0] == s[0]) +
          (dut.fill_valid[1] && fstage_set[1][0] == s[0]);
      lookup[s] = dut.valid_reg[1] && stage_set[1][0] == s[0] ||
          dut.fill_valid[1] && fstage_set[1][0] == s[0];
      queue_ok[s] = queue_count[s] <= QUEUE_DEPTH && late[s] + early[s] <= QUEUE_DEPTH + 1 &&
          (!lookup[s] || late[s] <= QUEUE_DEPTH);
    end
  end

  // the watched line among the misses and fills the wrapper follows
  reg pending_absent;
  reg miss_absent;
  reg pending_apart;
  reg fills_listed;
  reg found;
  reg ffound;
  reg lines_banked;
  reg fills_alone;
  always @* begin
    // a listed line of the watched set is in no way, except in the cycle of its fill's tag write
    pending_absent = 1'b1;
    for (int p = 0; p < PENDING; p = p + 1)
    if (pending_reg[p] && pending_line_reg[p][`HL_LINE_IDX_W+2+:SET_W] == watch_set &&
        !(flight_valid_reg[DEPTH-1] && flight_fill_reg[DEPTH-1] &&
          flight_line_reg[DEPTH-1] == pending_line_reg[p]) &&
        !(fflight_valid_reg[DEPTH-1] && fflight_line_reg[DEPTH-1] == pending_line_reg[p]))
      for (int a = 0; a < NUM_WAYS; a = a + 1)
      if (holds_line(latest[a], pending_line_reg[p])) pending_absent = 1'b0;
    miss_absent = 1'b1;
    if (mq_valid && !mq_no_alloc && mq_line_addr[`HL_LINE_IDX_W+2+:SET_W] == watch_set)
      for (int a = 0; a < NUM_WAYS; a = a + 1)
      if (holds_line(latest[a], mq_line_addr)) miss_absent = 1'b0;
    pending_apart = 1'b1;
    for (int p = 0; p < PENDING; p = p + 1)
    for (int q = p + 1; q < PENDING; q = q + 1)
    if (pending_reg[p] && pending_reg[q] && pending_line_reg[p] == pending_line_reg[q])
      pending_apart = 1'b0;
    // every line in flight or listed is of bank 0, and every fill in flight is of a listed line
    // in the fill buffer
    fills_listed = 1'b1;
    lines_banked = 1'b1;
    for (int d = 0; d < DEPTH; d = d + 1) begin
      found  = 1'b0;
      ffound = 1'b0;
      for (int p = 0; p < PENDING; p = p + 1) begin
        if (pending_reg[p] && moved_reg[p] && pending_line_reg[p] == flight_line_reg[d])
          found = 1'b1;
        if (pending_reg[p] && moved_reg[p] && pending_line_reg[p] == fflight_line_reg[d])
          ffound = 1'b1;
      end
      if (flight_valid_reg[d] && flight_fill_reg[d] && !found || fflight_valid_reg[d] && !ffound)
        fills_listed = 1'b0;
      if (flight_valid_reg[d] && bank_of(
              flight_line_reg[d]
          ) != 0 || fflight_valid_reg[d] && bank_of(
              fflight_line_reg[d]
          ) != 0)
        lines_banked = 1'b0;
    end
    for (int p = 0; p < PENDING; p = p + 1)
    if (pending_reg[p] && bank_of(pending_line_reg[p]) != 0) lines_banked = 1'b0;

    // a fill in flight is the only operation of its line in either way
    fills_alone = 1'b1;
    for (int d = 0; d < DEPTH; d = d + 1)
    for (int e = 0; e < DEPTH; e = e + 1) begin
      if (flight_valid_reg[d] && flight_fill_reg[d] &&
          (e != d && flight_valid_reg[e] && flight_line_reg[e] == flight_line_reg[d] ||
           fflight_valid_reg[e] && fflight_line_reg[e] == flight_line_reg[d]))
        fills_alone = 1'b0;
      if (fflight_valid_reg[d] &&
          (flight_valid_reg[e] && flight_line_reg[e] == fflight_line_reg[d] ||
           e != d && fflight_valid_reg[e] && fflight_line_reg[e] == fflight_line_reg[d]))
        fills_alone = 1'b0;
    end
  end

  // views of the watched set in cycles 3 and 4 of both ways
  reg views_ok;
  reg reads_ok;
  reg ram_ok;
  reg flights_ok;
  reg stages_ok;
  always @* begin
    views_ok = 1'b1;
    for (int x = 0; x < 2; x = x + 1) begin
      if (x == 0 ? dut.valid_reg[3] && stage_set[3] == watch_set :
                   dut.fill_valid[3] && fstage_set[3] == watch_set)
        if (dut.way_entry3[x*EN_W+:EN_W] != latest_state) views_ok = 1'b0;
      if (x == 0 ? dut.valid_reg[4] && stage_set[4] == watch_set :
                   dut.fill_valid[4] && fstage_set[4] == watch_set)
        if (dut.way_entry4[x*EN_W+:EN_W] != latest_state ||
            dut.way_unc4[x*NUM_WAYS+:NUM_WAYS] != {NUM_WAYS{1'b0}})
          views_ok = 1'b0;
    end

    // a lookup in cycle 2 holds the RAM word it read, which no write has changed since
    reads_ok = 1'b1;
    if (dut.valid_reg[2] && stage_set[2] == watch_set ||
        dut.fill_valid[2] && fstage_set[2] == watch_set)
      for (int a = 0; a < NUM_WAYS; a = a + 1)
      if (ram_read[a][watch_set] != ram_word[a][watch_set]) reads_ok = 1'b0;

    ram_ok = 1'b1;
    for (int a = 0; a < NUM_WAYS; a = a + 1)
    if (ram_code[a][watch_set] != ram_word[a][watch_set]) ram_ok = 1'b0;

    // the wrapper's record of operations in flight against the stage registers
    flights_ok = 1'b1;
    for (int d = 0; d < DEPTH; d = d + 1) begin
      if (flight_valid_reg[d] != dut.valid_reg[d+1] || fflight_valid_reg[d] != dut.fill_valid[d+1])
        flights_ok = 1'b0;
      if (flight_valid_reg[d] && (flight_line_reg[d] != stage_line[d+1] ||
                                  flight_fill_reg[d] != (stage_kind[d+1] == `HL_OP_FILL) ||
                                  stage_set[d+1] != flight_line_reg[d][`HL_LINE_IDX_W+2+:SET_W]))
        flights_ok = 1'b0;
      if (fflight_valid_reg[d] && (fflight_line_reg[d] != fstage_line[d+1] ||
                                   fstage_set[d+1] != fflight_line_reg[d][`HL_LINE_IDX_W+2+:SET_W]))
        flights_ok = 1'b0;
    end

    // both ways at one stage are of different halves, and a fill never has an operation of its
    // set one stage ahead
    stages_ok = 1'b1;
    for (int t = 1; t <= 5; t = t + 1)
    if (dut.valid_reg[t] && dut.fill_valid[t] && stage_set[t] == fstage_set[t]) stages_ok = 1'b0;
    for (int t = 1; t <= 4; t = t + 1) begin
      if (dut.valid_reg[t] && stage_kind[t] == `HL_OP_FILL &&
          (dut.valid_reg[t+1] && stage_set[t+1] == stage_set[t] ||
           dut.fill_valid[t+1] && fstage_set[t+1] == stage_set[t]))
        stages_ok = 1'b0;
      if (dut.fill_valid[t] &&
          (dut.valid_reg[t+1] && stage_set[t+1] == fstage_set[t] ||
           dut.fill_valid[t+1] && fstage_set[t+1] == fstage_set[t]))
        stages_ok = 1'b0;
    end
    if (|write_ways && !dut.valid_reg[5] || |fwrite_ways && !dut.fill_valid[5]) stages_ok = 1'b0;
  end

  wire idle = !(|dut.valid_reg) && !(|dut.fill_valid) && queue_count[0] == 0 &&
      queue_count[1] == 0 && pending_reg == {PENDING{1'b0}} && !mq_valid && !(|write_ways) &&
      !(|fwrite_ways) && !(|flight_valid_reg) && !(|fflight_valid_reg);
`endif

`ifdef COVER
  // settings as first given
  reg [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_mask_reg;
  reg zero_en_reg;
  reg [`HL_RRPV_W-1:0] lk_insert_reg;
  reg [`HL_RRPV_W-1:0] lk_promote_reg;
  reg duel_compress_reg;
  always @(posedge clk) begin
    part_mask_reg <= part_mask;
    zero_en_reg <= zero_en;
    lk_insert_reg <= lk_insert_rrpv;
    lk_promote_reg <= lk_promote_rrpv;
    duel_compress_reg <= duel_compress;
  end

  // most data lines held by one 16 B way
  reg [2:0] most_siblings;
  reg [2:0] siblings;
  always @* begin
    most_siblings = 3'd0;
    for (int a = 0; a < NUM_WAYS; a = a + 1) begin
      siblings = 3'd0;
      for (int l = 0; l < LINES; l = l + 1)
      siblings = siblings + state_after[a*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_VALID];
      if (!unc4[a] && state_after[a*ENTRY_W+TAG_W+:`HL_CLASS_W] == `HL_CLASS_16 &&
          siblings > most_siblings)
        most_siblings = siblings;
    end
  end
`endif

  always @* begin
    if (!started_reg) assume (!rst_n);

    // admission as the bank does it
    if (adm_valid) begin
      assume (rst_n && init_done);
      assume (adm_bank == 0);
      assume (adm_kind == `HL_OP_READ || adm_kind == `HL_OP_WRITE || adm_kind == `HL_OP_FILL);
      assume (!wq_hold[adm_set[0]]);
      assume (!line_filling);
      if (adm_kind != `HL_OP_FILL) assume (!fill_known);
    end
    // the fill buffer offers a line only once every request of it has passed the MSHR stage
    if (fill_admit) assume (fill_known && !set_busy && !line_busy);

    // the fill way, beside an operation of the other half that is not a fill
    if (fadm_valid) begin
      assume (rst_n && init_done);
      assume (fadm_bank == 0);
      assume (!wq_hold[fadm_set[0]]);
      assume (ffill_known && !fset_busy && !fline_filling && !fline_busy);
      if (adm_valid) assume (adm_set[0] != fadm_set[0] && adm_kind != `HL_OP_FILL);
      if (!fadm_fill_comp)
        assume (fadm_fill_class == `HL_CLASS_64 || fadm_fill_class == `HL_CLASS_NONE);
      if (fadm_fill_class == `HL_CLASS_NONE) assume (fadm_fill_zdet);
    end

    // a fill carries a class its fill buffer can give
    if (fill_admit && !adm_fill_comp)
      assume (adm_fill_class == `HL_CLASS_64 || adm_fill_class == `HL_CLASS_NONE);
    if (fill_admit && adm_fill_class == `HL_CLASS_NONE) assume (adm_fill_zdet);

    // the MSHRs have room for every miss they take
    if (miss_new) assume (miss_room);

`ifdef COVER
    if (rst_n && started_reg) begin
      c_fill_placed : cover (valid4 && flight_fill_reg[DEPTH-2]);
      c_dirty_eviction : cover (vic_alloc_valid && flight_fill_reg[DEPTH-1]);
      c_three_siblings : cover (valid4 && most_siblings >= 3'd3);
      c_fill_way_pair : cover (fvalid4 && valid4);
`ifdef DEEP
      d_four_siblings : cover (valid4 && most_siblings >= 3'd4);
`endif
    end

    // reads and fills alone, with the settings held, find the traces sooner, and each of them
    // is also a trace of the proof's own inputs
    if (adm_valid) assume (adm_kind != `HL_OP_WRITE);
    if (started_reg)
      assume (part_mask == part_mask_reg && zero_en == zero_en_reg &&
              lk_insert_rrpv == lk_insert_reg && lk_promote_rrpv == lk_promote_reg &&
              duel_compress == duel_compress_reg);
`elsif INDUCT
    if (started_reg) assume (watch_set == watch_set_reg);
    if (started_reg) begin
      a_idle : assert (sweep_done || idle);
      a_ram_clean : assert (!(sweep_done || sweep_set > watch_set) || ram_ok);
      a_queue : assert (!sweep_done || queue_sets_ok && &queue_ok);
      a_reads : assert (!sweep_done || reads_ok);
      a_views : assert (!sweep_done || views_ok);
      a_flights : assert (flights_ok && stages_ok);
      a_latest_once : assert (!sweep_done || set_once(latest_state));
      a_latest_fits : assert (!sweep_done || latest_fit);
      a_pending_absent : assert (!sweep_done || pending_absent);
      a_pending_apart : assert (pending_apart);
      a_fill_pending : assert (fills_listed && lines_banked);
      a_fill_alone : assert (fills_alone);
      a_miss_absent : assert (!sweep_done || miss_absent);
    end
    if (rst_n && started_reg && valid4 && stage_set[4] == watch_set) begin
      a_resident_once : assert (resident_once);
      a_ways_fit : assert (fit);
    end
    if (rst_n && started_reg && fvalid4 && fstage_set[4] == watch_set) begin
      a_fill_resident_once : assert (fresident_once);
      a_fill_ways_fit : assert (ffit);
    end
`else
    if (rst_n && started_reg && valid4) begin
      a_resident_once : assert (resident_once);
      a_ways_fit : assert (fit);
    end
    if (rst_n && started_reg && fvalid4) begin
      a_fill_resident_once : assert (fresident_once);
      a_fill_ways_fit : assert (ffit);
    end
`endif
  end

endmodule
