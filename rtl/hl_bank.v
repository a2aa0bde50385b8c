`include "hl_defs.vh"

module hl_bank #(
    parameter BANK_ID = 0,
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter NUM_MSHRS = 32,
    parameter FILL_ENTRIES = 8,
    parameter NUM_TARGETS = 64,
    parameter VB_ENTRIES = 16,
    parameter RSPQ_DEPTH = 16,
    parameter QOS_WAIT_LIMIT = 32,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS)
) (
    input wire clk,
    input wire rst_n,

    // port requests, one queue head per slave port, port 0 lowest
    input wire [`HL_NUM_PORTS-1:0] req_valid,
    output wire [`HL_NUM_PORTS-1:0] req_ready,
    input wire [`HL_NUM_PORTS-1:0] req_write,
    input wire [`HL_NUM_PORTS*`HL_LINE_ADDR_W-1:0] req_line_addr,
    input wire [`HL_NUM_PORTS*`HL_IDX_W-1:0] req_index,
    input wire [`HL_NUM_PORTS*`HL_SIG_W-1:0] req_signature,
    input wire [`HL_NUM_PORTS*`HL_QOS_W-1:0] req_qos,
    input wire [`HL_NUM_PORTS*`HL_LINE_W-1:0] req_wdata,
    input wire [`HL_NUM_PORTS*`HL_MASK_W-1:0] req_wmask,

    // responses toward the response crossbar
    output wire rsp_valid,
    input wire rsp_ready,
    output wire [`HL_PORT_W-1:0] rsp_port,
    output wire [`HL_IDX_W-1:0] rsp_index,
    output wire [`HL_LINE_W-1:0] rsp_data,
    output wire rsp_error,

    // memory reads toward the write-back unit
    output wire mem_rd_valid,
    input wire mem_rd_ready,
    output wire [`HL_LINE_ADDR_W-1:0] mem_rd_line_addr,
    output wire [`HL_MSHR_ID_W-1:0] mem_rd_mshr,
    input wire mem_rsp_valid,
    input wire [`HL_MSHR_ID_W-1:0] mem_rsp_mshr,
    input wire [`HL_LINE_W-1:0] mem_rsp_data,
    input wire mem_rsp_error,

    // dirty victims: address at the tag write, data later in the same order
    output wire vic_alloc_valid,
    output wire [2:0] vic_alloc_count,
    output wire [`HL_LINES_PER_SB*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr,
    output wire vic_data_valid,
    output wire [`HL_LINE_W-1:0] vic_data,
    output wire vic_data_poison,
    output wire [`HL_CLASS_W-1:0] vic_data_class,

    // whole-line write-backs of lines that are not placed
    output wire wbq_valid,
    input wire wbq_ready,
    output wire [`HL_LINE_ADDR_W-1:0] wbq_line_addr,
    output wire [`HL_LINE_W-1:0] wbq_data,
    output wire wbq_poison,

    // one pulse per victim-buffer entry freed at its B
    input wire vb_release,

    // maintenance operations from the register block
    input wire mnt_valid,
    output wire mnt_ready,
    input wire [1:0] mnt_op,
    input wire mnt_range,
    input wire mnt_clear,
    input wire [`HL_LINE_ADDR_W-1:0] mnt_line_addr,
    input wire [SET_W-1:0] mnt_set,
    input wire [WAY_W-1:0] mnt_way,
    output wire mnt_passed,
    output wire mnt_error,

    // way power
    input wire [NUM_WAYS-1:0] way_off,
    input wire [NUM_WAYS-1:0] way_sleep,

    // register block
    input wire [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_mask,
    input wire zero_en,
    input wire pred_en,
    input wire inj_arm,
    input wire inj_target_data,
    input wire [`HL_INJ_MASK_W-1:0] inj_mask,
    output wire inj_done,
    output wire init_done,
    output wire [`HL_EV_W-1:0] ev_pulse,
    output wire [`HL_HIT_MACROS_W-1:0] ev_hit_macros,
    output wire err_valid,
    output wire [`HL_ERR_TYPE_W-1:0] err_type,
    output wire [`HL_SET_LOG_W-1:0] err_set,
    output wire [`HL_WAY_LOG_W-1:0] err_way,
    output wire [1:0] err_macro,
    output wire [`HL_SYNDROME_W-1:0] err_syndrome,
    output wire [`HL_ADDR_W-1:0] err_addr,
    output wire err_addr_valid,

    // set dueling, cycle 5
    output wire duel_valid,
    output wire [SET_W-1:0] duel_set,
    output wire duel_hit,
    output wire duel_write,
    output wire [`HL_HIT_MACROS_W-1:0] duel_macros,
    input wire duel_compress
);
  localparam FB_W = $clog2(FILL_ENTRIES);
  localparam MSHR_CNT_W = $clog2(NUM_MSHRS + 1);
  localparam TGT_CNT_W = $clog2(NUM_TARGETS + 1);
  localparam RSP_CNT_W = $clog2(RSPQ_DEPTH + 1);
  localparam VB_CNT_W = $clog2(VB_ENTRIES + 1);
  localparam WAIT_W = $clog2(QOS_WAIT_LIMIT + 1);
  localparam RSP_W = `HL_PORT_W + `HL_IDX_W + `HL_LINE_W + 1;
  localparam ERR_W = `HL_ERR_TYPE_W + `HL_SET_LOG_W + `HL_WAY_LOG_W + 2 +
  `HL_SYNDROME_W
  + `HL_ADDR_W + 1;
  localparam ERRQ_DEPTH = 8;
  localparam IQ_TAG_DEPTH = 8;
  localparam IQ_DATA_DEPTH = 16;
  localparam PRIO_W = `HL_QOS_W + 1;
  localparam [WAIT_W-1:0] WAIT_LIMIT = QOS_WAIT_LIMIT;
  localparam [RSP_CNT_W:0] RSP_LIMIT = RSPQ_DEPTH;
  localparam [VB_CNT_W:0] VB_LIMIT = VB_ENTRIES;
  localparam [VB_CNT_W:0] FILL_CREDITS = 4;
  localparam DOPQ_DEPTH = 8;
  localparam DOPQ_CNT_W = $clog2(DOPQ_DEPTH + 1);
  localparam [4:0] DOPQ_ROOM = DOPQ_DEPTH;
  localparam REC_DEPTH = 32;
  localparam REC_W = $clog2(REC_DEPTH);
  localparam [REC_W:0] REC_LIMIT = REC_DEPTH;
  localparam DOP_W = `HL_CLASS_W + `HL_VICS_W + `HL_DOP_W + SET_W + WAY_W + `HL_MACROS_PER_WAY + `HL_LINE_W +
  `HL_MASK_W
  + `HL_LINE_ADDR_W + 1 + `HL_PORT_W + `HL_IDX_W + 1 + REC_W;

  // unit wiring

  wire tag_init_done;
  wire pred_init_done;
  wire plain_hit4;
  wire sq_full;

  wire adm_valid;
  reg [`HL_OP_W-1:0] adm_kind;
  reg [SET_W-1:0] adm_set;
  reg [`HL_LINE_ADDR_W-1:0] adm_line_addr;
  reg [`HL_PORT_W-1:0] adm_port;
  reg [`HL_IDX_W-1:0] adm_index;
  reg [`HL_SIG_W-1:0] adm_signature;
  reg [`HL_LINE_W-1:0] adm_wdata;
  reg [`HL_MASK_W-1:0] adm_wmask;
  reg [WAY_W-1:0] adm_way;
  reg [1:0] adm_macro;
  reg [`HL_LINES_PER_SB-1:0] adm_lines;

  wire dop_valid;
  wire [`HL_DOP_W-1:0] dop_kind;
  wire [SET_W-1:0] dop_set;
  wire [WAY_W-1:0] dop_way;
  wire [`HL_MACROS_PER_WAY-1:0] dop_macro_mask;
  wire [`HL_LINE_W-1:0] dop_wdata;
  wire [`HL_MASK_W-1:0] dop_wmask;
  wire [`HL_LINE_ADDR_W-1:0] dop_line_addr;
  wire dop_respond;
  wire [`HL_PORT_W-1:0] dop_port;
  wire [`HL_IDX_W-1:0] dop_index;
  wire dop_poison;
  wire [`HL_CLASS_W-1:0] dop_class;
  wire [`HL_VICS_W-1:0] dop_victims;
  wire [REC_W-1:0] dop_record;
  wire tag_dop_valid;
  wire [`HL_DOP_W-1:0] tag_dop_kind;
  wire [SET_W-1:0] tag_dop_set;
  wire [WAY_W-1:0] tag_dop_way;
  wire [`HL_MACROS_PER_WAY-1:0] tag_dop_macro_mask;
  wire [`HL_LINE_W-1:0] tag_dop_wdata;
  wire [`HL_MASK_W-1:0] tag_dop_wmask;
  wire [`HL_LINE_ADDR_W-1:0] tag_dop_line_addr;
  wire tag_dop_respond;
  wire [`HL_PORT_W-1:0] tag_dop_port;
  wire [`HL_IDX_W-1:0] tag_dop_index;
  wire tag_dop_poison;
  wire [`HL_CLASS_W-1:0] tag_dop_class;
  wire [`HL_VICS_W-1:0] tag_dop_victims;
  wire [REC_W-1:0] tag_dop_record;
  wire dq_ready;
  wire [3:0] dop_backlog;

  wire drsp_valid;
  wire [`HL_PORT_W-1:0] drsp_port;
  wire [`HL_IDX_W-1:0] drsp_index;
  wire [`HL_LINE_W-1:0] drsp_data;
  wire drsp_error;
  wire [`HL_CLASS_W-1:0] drsp_class;
  wire drsp_extract;
  wire drsp_direct;
  wire dcmp_read;

  wire ecc_valid;
  wire ecc_uncorrectable;
  wire [`HL_DOP_W-1:0] ecc_kind;
  wire [SET_W-1:0] ecc_set;
  wire [WAY_W-1:0] ecc_way;
  wire [1:0] ecc_macro;
  wire [`HL_SYNDROME_W-1:0] ecc_syndrome;
  wire [`HL_LINE_ADDR_W-1:0] ecc_line_addr;
  wire ecc_recorded;
  wire [REC_W-1:0] ecc_record;
  wire ecc_last;
  wire done_valid;
  wire [REC_W-1:0] done_record;
  wire [REC_W:0] rec_count;

  wire mq_valid;
  wire mq_write;
  wire [`HL_LINE_ADDR_W-1:0] mq_line_addr;
  wire [`HL_PORT_W-1:0] mq_port;
  wire [`HL_IDX_W-1:0] mq_index;
  wire [`HL_SIG_W-1:0] mq_signature;
  wire [`HL_LINE_W-1:0] mq_wdata;
  wire [`HL_MASK_W-1:0] mq_wmask;
  wire mq_no_alloc;
  wire mq_comp;
  wire mq_zdet;
  wire mq_extract;
  wire mq_extract_read;
  wire mq_poison;
  wire [`HL_MSHR_ID_W-1:0] mq_alloc_id;
  wire ext_valid;
  wire [`HL_MSHR_ID_W-1:0] ext_mshr;
  wire [`HL_LINE_W-1:0] ext_data;
  wire ext_error;

  wire mp_rsp_valid;
  wire [`HL_PORT_W-1:0] mp_rsp_port;
  wire [`HL_IDX_W-1:0] mp_rsp_index;
  wire [`HL_LINE_W-1:0] mp_rsp_data;
  wire mp_rsp_error;

  wire sv_rsp_valid;
  wire sv_rsp_ready;
  wire [`HL_PORT_W-1:0] sv_rsp_port;
  wire [`HL_IDX_W-1:0] sv_rsp_index;
  wire [`HL_LINE_W-1:0] sv_rsp_data;
  wire sv_rsp_error;

  wire [MSHR_CNT_W-1:0] mshr_free;
  wire [TGT_CNT_W-1:0] target_free;
  wire [`HL_NUM_PORTS-1:0] probe_hit;

  wire fill_valid;
  wire fill_take;
  wire [FB_W-1:0] fill_id;
  wire [`HL_LINE_ADDR_W-1:0] fill_line_addr;
  wire [`HL_LINE_W-1:0] fill_data;
  wire fill_dirty;
  wire fill_poison;
  wire fill_comp;
  wire [`HL_CLASS_W-1:0] fill_class;
  wire fill_zdet;
  wire [`HL_PORT_W-1:0] fill_port;
  wire [`HL_SIG_W-1:0] fill_signature;
  wire fill_done_valid;
  wire [FB_W-1:0] fill_done_id;
  wire fill_done_placed;

  wire mshr_wbq_valid;
  wire mshr_wbq_ready;

  wire res_release;
  wire [2:0] res_vb_return;
  wire res_rsp_error;
  wire res_record;
  wire [SET_W-1:0] res_set;
  wire [WAY_W-1:0] res_way;
  wire dw_valid;
  wire [WAY_W-1:0] dw_way;
  wire [`HL_LINES_PER_SB-1:0] dw_lines;
  wire terr_valid;
  wire terr_uncorrectable;
  wire [WAY_W-1:0] terr_way;
  wire [`HL_SYNDROME_W-1:0] terr_syndrome;
  wire [`HL_ADDR_W-1:0] terr_addr;
  wire terr_addr_valid;
  wire tag_inj_done;
  wire data_inj_done;

  wire iq_valid;
  wire [`HL_OP_W-1:0] iq_kind;
  wire [SET_W-1:0] iq_set;
  wire [WAY_W-1:0] iq_way;
  wire [1:0] iq_macro;
  wire [`HL_LINE_ADDR_W-1:0] iq_line_addr;
  wire [`HL_LINES_PER_SB-1:0] iq_lines;
  wire iq_scrub_queued;
  wire iq_tag_room;
  wire iq_data_room;
  // overflow flags are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire iq_overflow;
  wire rec_overflow;
  wire rec_mismatch;
  wire rspq_overflow;
  wire errq_overflow;
  wire dopq_overflow;
  wire [$clog2(IQ_TAG_DEPTH + 1):0] iq_tag_claim;
  wire [$clog2(IQ_DATA_DEPTH + 1):0] iq_data_claim;
  /* verilator lint_on UNUSEDSIGNAL */

  // predictor wiring

  `include "hl_pred_sampled.vh"

  wire lk_valid;
  wire [`HL_SIG_W-1:0] lk_sig;
  wire [`HL_RRPV_W-1:0] lk_insert_rrpv;
  wire [`HL_RRPV_W-1:0] lk_promote_rrpv;
  wire pred_op_valid;
  wire pred_op_rsv;
  wire pred_op_access;
  wire pred_op_fill;
  wire pred_op_hit;
  wire [`HL_SIZE_W-1:0] pred_op_size;

  // reservations

  reg [4:0] port_op_sr;
  reg [7:0] dop_sr;
  reg [4:0] scrub_sr;
  reg [SET_W-1:0] scrub_set_sr[0:4];
  reg last_valid_reg;
  reg [SET_W-1:0] last_set_reg;
  reg [RSP_CNT_W:0] rsp_reserved_reg;
  reg [VB_CNT_W:0] vb_credit_reg;

  wire [RSP_CNT_W-1:0] rspq_count;
  wire [RSP_CNT_W:0] rsp_used = {1'b0, rspq_count} + rsp_reserved_reg;
  wire sv_take = sv_rsp_valid && rsp_used < RSP_LIMIT;
  wire rsp_ok = (rsp_used + {{RSP_CNT_W{1'b0}}, sv_take}) < RSP_LIMIT;

  // port requests in cycles 1 to 5, and those of them that may still take an MSHR and a target:
  // every request in cycles 1 to 3, one in cycle 4 unless it is known to hit without one, and a
  // miss in cycle 5
  reg [2:0] in_flight;
  reg [2:0] miss_owed;
  integer f;
  always @* begin
    in_flight = 3'd0;
    for (f = 0; f < 5; f = f + 1) begin
      in_flight = in_flight + {2'b00, port_op_sr[f]};
    end
    miss_owed = {2'b00, port_op_sr[0]} + {2'b00, port_op_sr[1]} + {2'b00, port_op_sr[2]}
        + {2'b00, port_op_sr[3] && !plain_hit4} + {2'b00, mq_valid};
  end

  wire mshr_ok = {{MSHR_CNT_W{1'b0}}, miss_owed} < {3'b000, mshr_free};
  wire target_ok = {{TGT_CNT_W{1'b0}}, miss_owed} < {3'b000, target_free};
  wire record_ok = rec_count + {{(REC_W - 2) {1'b0}}, in_flight} < REC_LIMIT;
  wire wbq_credit = vb_credit_reg != {(VB_CNT_W + 1) {1'b0}};
  wire fill_credit = vb_credit_reg >= FILL_CREDITS + {{VB_CNT_W{1'b0}}, mshr_wbq_valid};

  // data operations owed to the bank queue: up to two per fill and one per request or data
  // scrub in cycles 1 to 4, the decided ones still in the tag unit, and those already queued
  wire [3:0] dop_pending = {2'b00, dop_sr[1:0]} + {2'b00, dop_sr[3:2]} + {2'b00, dop_sr[5:4]}
      + {2'b00, dop_sr[7:6]} + dop_backlog;
  wire [DOPQ_CNT_W-1:0] dopq_count;
  wire [4:0] dop_owed = {1'b0, dop_pending} + {{(5 - DOPQ_CNT_W) {1'b0}}, dopq_count};
  wire dq_one = dop_owed + 5'd1 <= DOPQ_ROOM;
  wire dq_two = dop_owed + 5'd2 <= DOPQ_ROOM;
  wire wbq_take = mshr_wbq_valid && wbq_ready && wbq_credit;

  // admission: internal operations, fills, then ports by qos

  wire [SET_W-1:0] fill_set = fill_line_addr[`HL_LINE_IDX_W+2+:SET_W];
  wire fill_sampled = sampled_set(fill_set);
  wire [1:0] wq_hold;
  wire open_slot = tag_init_done;
  wire iq_go = open_slot && iq_valid && !wq_hold[iq_set[0]]
      && (iq_kind != `HL_OP_SCRUB_DATA || dq_one);

  // a fill never follows an operation on its set in the next cycle, because placement costs are
  // formed in cycle 3, before the older decision can be forwarded
  wire maint_urgent;
  wire fill_go = open_slot && !iq_go && fill_valid && !wq_hold[fill_set[0]] && fill_credit && dq_two
      && iq_tag_room && !(last_valid_reg && last_set_reg == fill_set) && !(sq_full && fill_sampled)
      && !maint_urgent;

  // maintenance operations
  wire maint_request;
  wire [`HL_NUM_PORTS-1:0] maint_hold;
  wire [`HL_LINE_ADDR_W-1:0] maint_probe_line_addr;
  wire [`HL_LINE_ADDR_W-1:0] maint_probe_mask;
  wire maint_probe_hit;
  wire [1:0] maint_op;
  wire maint_range;
  wire maint_clear;
  wire [`HL_LINE_ADDR_W-1:0] maint_line_addr;
  wire [SET_W-1:0] maint_set;
  wire [WAY_W-1:0] maint_way;
  wire maint_done;
  wire maint_repeat;
  wire maint_tag_error;
  wire maint_room = open_slot && !wq_hold[maint_set[0]] && fill_credit && dq_one && iq_tag_room;
  wire maint_go = open_slot && !iq_go && !fill_go && maint_request;
  wire port_open = open_slot && !iq_go && !fill_go && !maint_go && dq_one && rsp_ok && mshr_ok
      && target_ok && record_ok && iq_tag_room && iq_data_room;

  reg [WAIT_W-1:0] wait_reg[0:`HL_NUM_PORTS-1];
  reg [PRIO_W*`HL_NUM_PORTS-1:0] prio;
  reg [PRIO_W-1:0] top_prio;
  reg [`HL_NUM_PORTS-1:0] top;
  reg [`HL_NUM_PORTS-1:0] port_held;
  integer e;
  always @* begin
    for (e = 0; e < `HL_NUM_PORTS; e = e + 1) begin
      port_held[e] = wq_hold[req_line_addr[e*`HL_LINE_ADDR_W+`HL_LINE_IDX_W+2]]
          || sq_full && sampled_set(req_line_addr[e*`HL_LINE_ADDR_W+`HL_LINE_IDX_W+2+:SET_W]);
    end
  end

  wire [`HL_NUM_PORTS-1:0] eligible = req_valid & ~probe_hit & ~port_held & ~maint_hold;
  wire [`HL_NUM_PORTS-1:0] grant;
  integer p;
  always @* begin
    top_prio = {PRIO_W{1'b0}};
    for (p = 0; p < `HL_NUM_PORTS; p = p + 1) begin
      prio[p*PRIO_W+:PRIO_W] = {wait_reg[p] == WAIT_LIMIT, req_qos[p*`HL_QOS_W+:`HL_QOS_W]};
      if (eligible[p] && prio[p*PRIO_W+:PRIO_W] > top_prio) begin
        top_prio = prio[p*PRIO_W+:PRIO_W];
      end
    end
    for (p = 0; p < `HL_NUM_PORTS; p = p + 1) begin
      top[p] = port_open && eligible[p] && prio[p*PRIO_W+:PRIO_W] == top_prio;
    end
  end

  hl_arb_rr #(
      .N(`HL_NUM_PORTS)
  ) u_port_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(top),
      .advance(|top),
      .grant(grant)
  );

  wire port_go = |grant;
  assign req_ready = grant;
  assign fill_take = fill_go;
  assign adm_valid = iq_go || fill_go || maint_go || port_go;

  hl_bank_mnt #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_mnt (
      .clk(clk),
      .rst_n(rst_n),
      .mnt_valid(mnt_valid),
      .mnt_ready(mnt_ready),
      .mnt_op(mnt_op),
      .mnt_range(mnt_range),
      .mnt_clear(mnt_clear),
      .mnt_line_addr(mnt_line_addr),
      .mnt_set(mnt_set),
      .mnt_way(mnt_way),
      .req_line_addr(req_line_addr),
      .req_hold(maint_hold),
      .port_go(port_go),
      .port_line_addr(adm_line_addr),
      .probe_line_addr(maint_probe_line_addr),
      .probe_mask(maint_probe_mask),
      .probe_hit(maint_probe_hit),
      .room(maint_room),
      .go(maint_go),
      .request(maint_request),
      .urgent(maint_urgent),
      .op(maint_op),
      .range(maint_range),
      .clear(maint_clear),
      .line_addr(maint_line_addr),
      .set(maint_set),
      .way(maint_way),
      .done(maint_done),
      .repeat_pass(maint_repeat),
      .tag_error(maint_tag_error),
      .mnt_passed(mnt_passed),
      .mnt_error(mnt_error)
  );

  integer w;
  always @(posedge clk) begin
    for (w = 0; w < `HL_NUM_PORTS; w = w + 1) begin
      if (!rst_n || !req_valid[w] || grant[w]) begin
        wait_reg[w] <= {WAIT_W{1'b0}};
      end else if (wait_reg[w] != WAIT_LIMIT) begin
        wait_reg[w] <= wait_reg[w] + 1'b1;
      end
    end
  end

  // admitted operation
  integer a;
  always @* begin
    adm_kind = `HL_OP_READ;
    adm_set = {SET_W{1'b0}};
    adm_line_addr = {`HL_LINE_ADDR_W{1'b0}};
    adm_port = {`HL_PORT_W{1'b0}};
    adm_index = {`HL_IDX_W{1'b0}};
    adm_signature = {`HL_SIG_W{1'b0}};
    adm_wdata = {`HL_LINE_W{1'b0}};
    adm_wmask = {`HL_MASK_W{1'b0}};
    adm_way = iq_way;
    adm_macro = iq_macro;
    adm_lines = iq_lines;
    if (iq_go) begin
      adm_kind = iq_kind;
      adm_set = iq_set;
      adm_line_addr = iq_line_addr;
    end else if (fill_go) begin
      adm_kind = `HL_OP_FILL;
      adm_set = fill_set;
      adm_line_addr = fill_line_addr;
      adm_port = fill_port;
      adm_signature = fill_signature;
      adm_wdata = fill_data;
      adm_wmask = {`HL_MASK_W{1'b1}};
    end else if (maint_go) begin
      adm_kind = `HL_OP_MAINT;
      adm_set = maint_set;
      adm_line_addr = maint_line_addr;
      adm_way = maint_way;
    end else begin
      for (a = 0; a < `HL_NUM_PORTS; a = a + 1) begin
        if (grant[a]) begin
          adm_kind = req_write[a] ? `HL_OP_WRITE : `HL_OP_READ;
          adm_line_addr = req_line_addr[a*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W];
          adm_set = adm_line_addr[`HL_LINE_IDX_W+2+:SET_W];
          adm_port = a[`HL_PORT_W-1:0];
          adm_index = req_index[a*`HL_IDX_W+:`HL_IDX_W];
          adm_signature = req_signature[a*`HL_SIG_W+:`HL_SIG_W];
          adm_wdata = req_wdata[a*`HL_LINE_W+:`HL_LINE_W];
          adm_wmask = req_wmask[a*`HL_MASK_W+:`HL_MASK_W];
        end
      end
    end
  end

  // data operations an admitted operation may issue
  reg [1:0] adm_dops;
  always @* begin
    adm_dops = 2'd0;
    if (adm_valid) begin
      case (adm_kind)
        `HL_OP_READ, `HL_OP_WRITE, `HL_OP_SCRUB_DATA, `HL_OP_MAINT: adm_dops = 2'd1;
        `HL_OP_FILL: adm_dops = 2'd2;
        default: adm_dops = 2'd0;
      endcase
    end
  end

  // reservation and slot state
  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      port_op_sr <= 5'd0;
      dop_sr <= 8'd0;
      scrub_sr <= 5'd0;
      last_valid_reg <= 1'b0;
      rsp_reserved_reg <= {(RSP_CNT_W + 1) {1'b0}};
      vb_credit_reg <= VB_LIMIT;
    end else begin
      port_op_sr <= {port_op_sr[3:0], port_go};
      dop_sr <= {dop_sr[5:0], adm_dops};
      scrub_sr <= {scrub_sr[3:0], iq_go && iq_kind == `HL_OP_SCRUB_TAG};
      last_valid_reg <= adm_valid;
      rsp_reserved_reg <= rsp_reserved_reg + {{RSP_CNT_W{1'b0}}, port_go}
          - {{RSP_CNT_W{1'b0}}, res_release} - {{RSP_CNT_W{1'b0}}, drsp_direct}
          - {{RSP_CNT_W{1'b0}}, dcmp_read};
      vb_credit_reg <= vb_credit_reg + {{VB_CNT_W{1'b0}}, vb_release}
          + {{(VB_CNT_W - 2) {1'b0}}, res_vb_return}
          - (fill_go || maint_go ? FILL_CREDITS : {(VB_CNT_W + 1) {1'b0}})
          - {{VB_CNT_W{1'b0}}, wbq_take};
    end
    last_set_reg <= adm_set;
    scrub_set_sr[0] <= iq_set;
    for (k = 1; k < 5; k = k + 1) begin
      scrub_set_sr[k] <= scrub_set_sr[k-1];
    end
  end

  // tag pipeline

  hl_tag #(
      .BANK_ID(BANK_ID),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .FB_W(FB_W)
  ) u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(tag_init_done),
      .adm_valid(adm_valid),
      .adm_kind(adm_kind),
      .adm_set(adm_set),
      .adm_line_addr(adm_line_addr),
      .adm_port(adm_port),
      .adm_index(adm_index),
      .adm_signature(adm_signature),
      .adm_wdata(adm_wdata),
      .adm_wmask(adm_wmask),
      .adm_fill_id(fill_id),
      .adm_fill_dirty(fill_dirty),
      .adm_fill_poison(fill_poison),
      .adm_fill_comp(fill_comp),
      .adm_fill_class(fill_class),
      .adm_fill_zdet(fill_zdet),
      .adm_way(adm_way),
      .adm_macro(adm_macro),
      .adm_lines(adm_lines),
      .adm_mnt_op(maint_op),
      .adm_mnt_range(maint_range),
      .adm_mnt_clear(maint_clear),
      .way_off(way_off),
      .way_sleep(way_sleep),
      .part_mask(part_mask),
      .zero_en(zero_en),
      .dop_valid(tag_dop_valid),
      .dop_kind(tag_dop_kind),
      .dop_set(tag_dop_set),
      .dop_way(tag_dop_way),
      .dop_macro_mask(tag_dop_macro_mask),
      .dop_wdata(tag_dop_wdata),
      .dop_wmask(tag_dop_wmask),
      .dop_line_addr(tag_dop_line_addr),
      .dop_respond(tag_dop_respond),
      .dop_port(tag_dop_port),
      .dop_index(tag_dop_index),
      .dop_poison(tag_dop_poison),
      .dop_class(tag_dop_class),
      .dop_victims(tag_dop_victims),
      .dop_backlog(dop_backlog),
      .mq_valid(mq_valid),
      .mq_write(mq_write),
      .mq_line_addr(mq_line_addr),
      .mq_port(mq_port),
      .mq_index(mq_index),
      .mq_signature(mq_signature),
      .mq_wdata(mq_wdata),
      .mq_wmask(mq_wmask),
      .mq_no_alloc(mq_no_alloc),
      .mq_comp(mq_comp),
      .mq_zdet(mq_zdet),
      .mq_extract(mq_extract),
      .mq_extract_read(mq_extract_read),
      .mq_poison(mq_poison),
      .mq_alloc_id(mq_alloc_id),
      .fill_done_valid(fill_done_valid),
      .fill_done_id(fill_done_id),
      .fill_done_placed(fill_done_placed),
      .vic_alloc_valid(vic_alloc_valid),
      .vic_alloc_count(vic_alloc_count),
      .vic_alloc_line_addr(vic_alloc_line_addr),
      .res_release(res_release),
      .res_vb_return(res_vb_return),
      .res_rsp_error(res_rsp_error),
      .res_record(res_record),
      .res_set(res_set),
      .res_way(res_way),
      .dw_valid(dw_valid),
      .dw_way(dw_way),
      .dw_lines(dw_lines),
      .mnt_done(maint_done),
      .mnt_tag_error(maint_tag_error),
      .mnt_repeat(maint_repeat),
      .terr_valid(terr_valid),
      .terr_uncorrectable(terr_uncorrectable),
      .terr_way(terr_way),
      .terr_syndrome(terr_syndrome),
      .terr_addr(terr_addr),
      .terr_addr_valid(terr_addr_valid),
      .ev_pulse(ev_pulse),
      .ev_hit_macros(ev_hit_macros),
      .inj_arm(inj_arm && !inj_target_data),
      .inj_mask(inj_mask),
      .inj_done(tag_inj_done),
      .lk_valid(lk_valid),
      .lk_sig(lk_sig),
      .lk_insert_rrpv(lk_insert_rrpv),
      .lk_promote_rrpv(lk_promote_rrpv),
      .pred_op_valid(pred_op_valid),
      .pred_op_rsv(pred_op_rsv),
      .pred_op_access(pred_op_access),
      .pred_op_fill(pred_op_fill),
      .pred_op_hit(pred_op_hit),
      .pred_op_size(pred_op_size),
      .duel_valid(duel_valid),
      .duel_hit(duel_hit),
      .duel_write(duel_write),
      .duel_compress(duel_compress),
      .wq_hold(wq_hold),
      .plain_hit4(plain_hit4)
  );

  assign init_done = tag_init_done;
  assign inj_done  = tag_inj_done || data_inj_done;

  // signature predictor

  // lookups and samples are served during the predictor sweep, so admission does not
  // wait for it
  wire unused_pred_init = pred_init_done;
  wire adm_sampled = sampled_set(adm_set);
  wire pred_rsv_valid = adm_valid && adm_sampled
      && (adm_kind == `HL_OP_READ || adm_kind == `HL_OP_WRITE || adm_kind == `HL_OP_FILL);

  // counter writes are read by the bound operation log only
  /* verilator lint_off UNUSEDSIGNAL */
  wire pred_cw_valid;
  wire [`HL_PRED_ENTRY_W-1:0] pred_cw_entry;
  wire [`HL_RRPV_W-1:0] pred_cw_value;
  /* verilator lint_on UNUSEDSIGNAL */

  hl_pred #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_pred (
      .clk(clk),
      .rst_n(rst_n),
      .pred_en(pred_en),
      .init_done(pred_init_done),
      .rsv_valid(pred_rsv_valid),
      .sq_full(sq_full),
      .lk_valid(lk_valid),
      .lk_sig(lk_sig),
      .lk_insert_rrpv(lk_insert_rrpv),
      .lk_promote_rrpv(lk_promote_rrpv),
      .op_valid(pred_op_valid),
      .op_rsv(pred_op_rsv),
      .op_access(pred_op_access),
      .op_fill(pred_op_fill),
      .op_hit(pred_op_hit),
      .op_set(res_set),
      .op_line_addr(mq_line_addr),
      .op_sig(mq_signature),
      .op_size(pred_op_size),
      .cw_valid(pred_cw_valid),
      .cw_entry(pred_cw_entry),
      .cw_value(pred_cw_value)
  );

  assign duel_set = res_set;
  assign duel_macros = ev_hit_macros;

  // data operations wait here while the data array has no room

  // The data queue only takes an operation while it reports room, so the admission
  // reservations count against this queue and a busy data array never holds a fill.
  wire [DOP_W-1:0] tag_dop = {
    tag_dop_class,
    tag_dop_victims,
    tag_dop_kind,
    tag_dop_set,
    tag_dop_way,
    tag_dop_macro_mask,
    tag_dop_wdata,
    tag_dop_wmask,
    tag_dop_line_addr,
    tag_dop_respond,
    tag_dop_port,
    tag_dop_index,
    tag_dop_poison,
    tag_dop_record
  };
  wire [DOP_W-1:0] dopq_head;
  wire dopq_empty;
  wire dop_bypass = dopq_empty && dq_ready;

  hl_bank_mpq #(
      .WIDTH (DOP_W),
      .DEPTH (DOPQ_DEPTH),
      .PUSHES(1)
  ) u_dopq (
      .clk(clk),
      .rst_n(rst_n),
      .push(tag_dop_valid && !dop_bypass),
      .push_data(tag_dop),
      .pop(!dopq_empty && dq_ready),
      .head(dopq_head),
      .empty(dopq_empty),
      .count(dopq_count),
      .overflow(dopq_overflow)
  );

  assign dop_valid = dq_ready && (!dopq_empty || tag_dop_valid);
  assign {
    dop_class,
    dop_victims,
    dop_kind,
    dop_set,
    dop_way,
    dop_macro_mask,
    dop_wdata,
    dop_wmask,
    dop_line_addr,
    dop_respond,
    dop_port,
    dop_index,
    dop_poison,
    dop_record
  } = dopq_empty ? tag_dop : dopq_head;

  // data array

  hl_data #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .RECORD_W(REC_W)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .dop_valid(dop_valid),
      .dop_kind(dop_kind),
      .dop_set(dop_set),
      .dop_way(dop_way),
      .dop_macro_mask(dop_macro_mask),
      .dop_wdata(dop_wdata),
      .dop_wmask(dop_wmask),
      .dop_line_addr(dop_line_addr),
      .dop_respond(dop_respond),
      .dop_port(dop_port),
      .dop_index(dop_index),
      .dop_poison(dop_poison),
      .dop_class(dop_class),
      .dop_victims(dop_victims),
      .dop_record(dop_record),
      .dq_ready(dq_ready),
      .drsp_valid(drsp_valid),
      .drsp_port(drsp_port),
      .drsp_index(drsp_index),
      .drsp_data(drsp_data),
      .drsp_error(drsp_error),
      .drsp_class(drsp_class),
      .drsp_extract(drsp_extract),
      .vic_valid(vic_data_valid),
      .vic_data(vic_data),
      .vic_poison(vic_data_poison),
      .vic_class(vic_data_class),
      .ecc_valid(ecc_valid),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_kind(ecc_kind),
      .ecc_set(ecc_set),
      .ecc_way(ecc_way),
      .ecc_macro(ecc_macro),
      .ecc_syndrome(ecc_syndrome),
      .ecc_line_addr(ecc_line_addr),
      .ecc_recorded(ecc_recorded),
      .ecc_record(ecc_record),
      .ecc_last(ecc_last),
      .done_valid(done_valid),
      .done_record(done_record),
      .inj_arm(inj_arm && inj_target_data),
      .inj_mask(inj_mask),
      .inj_done(data_inj_done),
      .way_sleep(way_sleep)
  );

  // misses and fill buffer

  hl_mshr #(
      .NUM_MSHRS(NUM_MSHRS),
      .FILL_ENTRIES(FILL_ENTRIES),
      .NUM_TARGETS(NUM_TARGETS)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .mq_valid(mq_valid),
      .mq_write(mq_write),
      .mq_line_addr(mq_line_addr),
      .mq_port(mq_port),
      .mq_index(mq_index),
      .mq_signature(mq_signature),
      .mq_wdata(mq_wdata),
      .mq_wmask(mq_wmask),
      .mq_no_alloc(mq_no_alloc),
      .mq_comp(mq_comp),
      .mq_zdet(mq_zdet),
      .mq_extract(mq_extract),
      .mq_extract_read(mq_extract_read),
      .mq_poison(mq_poison),
      .mq_alloc_id(mq_alloc_id),
      .ext_valid(ext_valid),
      .ext_mshr(ext_mshr),
      .ext_data(ext_data),
      .ext_error(ext_error),
      .mp_rsp_valid(mp_rsp_valid),
      .mp_rsp_port(mp_rsp_port),
      .mp_rsp_index(mp_rsp_index),
      .mp_rsp_data(mp_rsp_data),
      .mp_rsp_error(mp_rsp_error),
      .sv_rsp_valid(sv_rsp_valid),
      .sv_rsp_ready(sv_rsp_ready),
      .sv_rsp_port(sv_rsp_port),
      .sv_rsp_index(sv_rsp_index),
      .sv_rsp_data(sv_rsp_data),
      .sv_rsp_error(sv_rsp_error),
      .mshr_free(mshr_free),
      .target_free(target_free),
      .probe_line_addr(req_line_addr),
      .probe_hit(probe_hit),
      .mnt_probe_line_addr(maint_probe_line_addr),
      .mnt_probe_mask(maint_probe_mask),
      .mnt_probe_hit(maint_probe_hit),
      .fill_valid(fill_valid),
      .fill_take(fill_take),
      .fill_id(fill_id),
      .fill_line_addr(fill_line_addr),
      .fill_data(fill_data),
      .fill_dirty(fill_dirty),
      .fill_poison(fill_poison),
      .fill_comp(fill_comp),
      .fill_class(fill_class),
      .fill_zdet(fill_zdet),
      .fill_port(fill_port),
      .fill_signature(fill_signature),
      .fill_done_valid(fill_done_valid),
      .fill_done_id(fill_done_id),
      .fill_done_placed(fill_done_placed),
      .mem_rd_valid(mem_rd_valid),
      .mem_rd_ready(mem_rd_ready),
      .mem_rd_line_addr(mem_rd_line_addr),
      .mem_rd_mshr(mem_rd_mshr),
      .mem_rsp_valid(mem_rsp_valid),
      .mem_rsp_mshr(mem_rsp_mshr),
      .mem_rsp_data(mem_rsp_data),
      .mem_rsp_error(mem_rsp_error),
      .wbq_valid(mshr_wbq_valid),
      .wbq_ready(mshr_wbq_ready),
      .wbq_line_addr(wbq_line_addr),
      .wbq_data(wbq_data),
      .wbq_poison(wbq_poison)
  );

  // whole-line write-backs need a victim-buffer credit
  assign wbq_valid = mshr_wbq_valid && wbq_credit;
  assign mshr_wbq_ready = wbq_ready && wbq_credit;

  // compressed read hits and extraction reads pass the decompressor

  // The payload of a slot is the only part of the read line that is not zero, so folding the
  // macros together selects it.
  localparam DCMP_TAG_W = 1 + `HL_PORT_W + `HL_IDX_W + 1;
  localparam MACRO_DATA_W = `HL_MACRO_DATA_W;
  wire drsp_compressed = drsp_class == `HL_CLASS_32 || drsp_class == `HL_CLASS_16;
  assign drsp_direct = drsp_valid && !drsp_extract && !drsp_compressed;
  wire [2*MACRO_DATA_W-1:0] drsp_payload = drsp_class == `HL_CLASS_16 ? {
    {MACRO_DATA_W{1'b0}},
    drsp_data[0+:MACRO_DATA_W] | drsp_data[MACRO_DATA_W+:MACRO_DATA_W]
        | drsp_data[2*MACRO_DATA_W+:MACRO_DATA_W] | drsp_data[3*MACRO_DATA_W+:MACRO_DATA_W]
  } : drsp_data[0+:2*MACRO_DATA_W] | drsp_data[2*MACRO_DATA_W+:2*MACRO_DATA_W];
  wire dcmp_out_valid;
  wire [`HL_LINE_W-1:0] dcmp_out_line;
  wire [DCMP_TAG_W-1:0] dcmp_out_tag;

  hl_dcmp #(
      .TAG_W(DCMP_TAG_W)
  ) u_dcmp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(drsp_valid && (drsp_extract || drsp_compressed)),
      .in_payload(drsp_payload),
      .in_tag({drsp_extract, drsp_port, drsp_index, drsp_error}),
      .out_valid(dcmp_out_valid),
      .out_line(dcmp_out_line),
      .out_tag(dcmp_out_tag)
  );

  wire dcmp_extract = dcmp_out_tag[DCMP_TAG_W-1];
  assign dcmp_read = dcmp_out_valid && !dcmp_extract;
  wire [`HL_PORT_W-1:0] dcmp_port = dcmp_out_tag[1+`HL_IDX_W+:`HL_PORT_W];
  wire [`HL_IDX_W-1:0] dcmp_index = dcmp_out_tag[1+:`HL_IDX_W];
  wire dcmp_error = dcmp_out_tag[0];
  assign ext_valid = dcmp_out_valid && dcmp_extract;
  assign ext_mshr  = dcmp_index[`HL_MSHR_ID_W-1:0];
  assign ext_data  = dcmp_out_line;
  assign ext_error = dcmp_error;
  wire unused_dcmp_index = dcmp_index[`HL_IDX_W-1];

  // response queue

  wire [RSP_W-1:0] c5_rsp = mp_rsp_valid ? {mp_rsp_port, mp_rsp_index, mp_rsp_data, mp_rsp_error}
      : {mq_port, mq_index, {`HL_LINE_W{1'b0}}, 1'b1};
  wire [RSP_W-1:0] rspq_head;
  wire rspq_empty;

  assign sv_rsp_ready = sv_take;

  hl_bank_mpq #(
      .WIDTH (RSP_W),
      .DEPTH (RSPQ_DEPTH),
      .PUSHES(4)
  ) u_rspq (
      .clk(clk),
      .rst_n(rst_n),
      .push({dcmp_read, sv_take, drsp_direct, mp_rsp_valid || res_rsp_error}),
      .push_data({
        dcmp_port,
        dcmp_index,
        dcmp_out_line,
        dcmp_error,
        sv_rsp_port,
        sv_rsp_index,
        sv_rsp_data,
        sv_rsp_error,
        drsp_port,
        drsp_index,
        drsp_data,
        drsp_error,
        c5_rsp
      }),
      .pop(rsp_ready),
      .head(rspq_head),
      .empty(rspq_empty),
      .count(rspq_count),
      .overflow(rspq_overflow)
  );

  assign rsp_valid = !rspq_empty;
  assign {rsp_port, rsp_index, rsp_data, rsp_error} = rspq_head;

  // internal operations

  reg scrub_in_flight;
  integer s;
  always @* begin
    scrub_in_flight = 1'b0;
    for (s = 0; s < 5; s = s + 1) begin
      if (scrub_sr[s] && scrub_set_sr[s] == res_set) begin
        scrub_in_flight = 1'b1;
      end
    end
  end

  // one scrub and one report per set until the scrub has passed
  wire tag_report = terr_valid && !iq_scrub_queued && !scrub_in_flight;

  hl_bank_iq #(
      .BANK_ID(BANK_ID),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .TAG_DEPTH(IQ_TAG_DEPTH),
      .DATA_DEPTH(IQ_DATA_DEPTH),
      .REC_DEPTH(REC_DEPTH)
  ) u_iq (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(adm_valid),
      .port_go(port_go),
      .tag_room(iq_tag_room),
      .data_room(iq_data_room),
      .tag_claim(iq_tag_claim),
      .data_claim(iq_data_claim),
      .scrub_valid(tag_report),
      .scrub_set(res_set),
      .scrub_queued(iq_scrub_queued),
      .rec_push(res_record),
      .rec_set(res_set),
      .rec_way(res_way),
      .rec_count(rec_count),
      .rec_issue(tag_dop_valid && tag_dop_respond),
      .rec_issue_set(tag_dop_set),
      .rec_issue_way(tag_dop_way),
      .rec_issue_index(tag_dop_record),
      .done_valid(done_valid),
      .done_record(done_record),
      .dw_valid(dw_valid),
      .dw_set(res_set),
      .dw_way(dw_way),
      .dw_lines(dw_lines),
      .ecc_valid(ecc_valid),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_kind(ecc_kind),
      .ecc_set(ecc_set),
      .ecc_way(ecc_way),
      .ecc_macro(ecc_macro),
      .ecc_line_addr(ecc_line_addr),
      .ecc_recorded(ecc_recorded),
      .ecc_record(ecc_record),
      .ecc_last(ecc_last),
      .head_valid(iq_valid),
      .head_kind(iq_kind),
      .head_set(iq_set),
      .head_way(iq_way),
      .head_macro(iq_macro),
      .head_line_addr(iq_line_addr),
      .head_lines(iq_lines),
      .pop(iq_go),
      .overflow(iq_overflow),
      .rec_overflow(rec_overflow),
      .rec_mismatch(rec_mismatch)
  );

  // error reports

  reg [`HL_SET_LOG_W-1:0] terr_set_wide;
  reg [`HL_WAY_LOG_W-1:0] terr_way_wide;
  reg [`HL_SET_LOG_W-1:0] ecc_set_wide;
  reg [`HL_WAY_LOG_W-1:0] ecc_way_wide;
  always @* begin
    terr_set_wide = {`HL_SET_LOG_W{1'b0}};
    terr_set_wide[SET_W-1:0] = res_set;
    terr_way_wide = {`HL_WAY_LOG_W{1'b0}};
    terr_way_wide[WAY_W-1:0] = terr_way;
    ecc_set_wide = {`HL_SET_LOG_W{1'b0}};
    ecc_set_wide[SET_W-1:0] = ecc_set;
    ecc_way_wide = {`HL_WAY_LOG_W{1'b0}};
    ecc_way_wide[WAY_W-1:0] = ecc_way;
  end

  wire [ERR_W-1:0] tag_err = {
    terr_uncorrectable ? `HL_ERR_TAG_UNCORRECTABLE : `HL_ERR_TAG_CORRECTED,
    terr_set_wide,
    terr_way_wide,
    2'b00,
    terr_syndrome,
    terr_addr,
    terr_addr_valid
  };
  wire [ERR_W-1:0] data_err = {
    ecc_uncorrectable ? `HL_ERR_DATA_UNCORRECTABLE : `HL_ERR_DATA_CORRECTED,
    ecc_set_wide,
    ecc_way_wide,
    ecc_macro,
    ecc_syndrome,
    ecc_line_addr,
    {`HL_OFFSET_W{1'b0}},
    1'b1
  };
  wire [ERR_W-1:0] errq_head;
  wire errq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ERRQ_DEPTH + 1)-1:0] errq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hl_bank_mpq #(
      .WIDTH (ERR_W),
      .DEPTH (ERRQ_DEPTH),
      .PUSHES(2)
  ) u_errq (
      .clk(clk),
      .rst_n(rst_n),
      .push({ecc_valid, tag_report}),
      .push_data({data_err, tag_err}),
      .pop(1'b1),
      .head(errq_head),
      .empty(errq_empty),
      .count(errq_count),
      .overflow(errq_overflow)
  );

  assign err_valid = !errq_empty;
  assign {err_type, err_set, err_way, err_macro, err_syndrome, err_addr, err_addr_valid} = errq_head;

endmodule
