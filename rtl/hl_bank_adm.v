`include "hl_defs.vh"

module hl_bank_adm #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter NUM_MSHRS = 32,
    parameter NUM_TARGETS = 64,
    parameter VB_ENTRIES = 16,
    parameter RSPQ_DEPTH = 16,
    parameter QOS_WAIT_LIMIT = 32,
    parameter REC_DEPTH = 32,
    parameter DOPQ_DEPTH = 8,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS),
    parameter MSHR_CNT_W = $clog2(NUM_MSHRS + 1),
    parameter TGT_CNT_W = $clog2(NUM_TARGETS + 1),
    parameter RSP_CNT_W = $clog2(RSPQ_DEPTH + 1),
    parameter VB_CNT_W = $clog2(VB_ENTRIES + 1),
    parameter REC_W = $clog2(REC_DEPTH),
    parameter DOPQ_CNT_W = $clog2(DOPQ_DEPTH + 1),
    parameter PRIO_W = `HL_QOS_W + 1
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
    input wire [`HL_NUM_PORTS-1:0] req_second_valid,
    input wire [`HL_NUM_PORTS*`HL_LINE_ADDR_W-1:0] req_second_line_addr,
    input wire [`HL_NUM_PORTS*`HL_LINE_ADDR_W-1:0] req_push_line_addr,

    // internal operation queue head
    input wire iq_valid,
    input wire [`HL_OP_W-1:0] iq_kind,
    input wire [SET_W-1:0] iq_set,
    input wire [WAY_W-1:0] iq_way,
    input wire [1:0] iq_macro,
    input wire [`HL_LINE_ADDR_W-1:0] iq_line_addr,
    input wire [`HL_LINES_PER_SB-1:0] iq_lines,
    input wire iq_tag_room,
    input wire iq_tag_room_fill,
    input wire iq_data_room,
    output wire iq_go,

    // fill offer
    input wire fill_valid,
    input wire [`HL_LINE_ADDR_W-1:0] fill_line_addr,
    input wire [`HL_LINE_W-1:0] fill_data,
    input wire [`HL_PORT_W-1:0] fill_port,
    input wire [`HL_SIG_W-1:0] fill_signature,
    output wire fill_go,
    output wire fill_way_go,
    output wire [`HL_LINE_W-1:0] fill_way_wdata,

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
    output wire maint_go,
    output wire [1:0] maint_op,
    output wire maint_range,
    output wire maint_clear,
    output wire [`HL_LINE_ADDR_W-1:0] maint_probe_line_addr,
    output wire [`HL_LINE_ADDR_W-1:0] maint_probe_mask,
    input wire maint_probe_hit,
    input wire maint_done,
    input wire maint_repeat,
    input wire maint_tag_error,

    // tag pipeline state
    input wire tag_init_done,
    input wire [1:0] wq_hold,
    input wire plain_hit4,
    input wire sq_full,
    input wire [3:0] dop_backlog,
    input wire [DOPQ_CNT_W-1:0] dopq_count,
    input wire res_release,
    input wire [2:0] res_vb_return,

    // misses and records
    input wire mq_valid,
    input wire [MSHR_CNT_W-1:0] mshr_free,
    input wire [TGT_CNT_W-1:0] target_free,
    output reg [3*`HL_NUM_PORTS*`HL_LINE_ADDR_W-1:0] next_line_addr,
    input wire [3*`HL_NUM_PORTS-1:0] next_fill_hit,
    input wire [REC_W:0] rec_count,

    // response queue
    input wire [RSP_CNT_W-1:0] rspq_count,
    input wire sv_rsp_valid,
    output wire sv_take,
    input wire drsp_direct,
    input wire dcmp_read,

    // whole-line write-backs and victim-buffer credits
    input  wire mshr_wbq_valid,
    output wire mshr_wbq_ready,
    output wire wbq_valid,
    input  wire wbq_ready,
    input  wire vb_release,

    // admitted operation
    output wire adm_valid,
    output reg [`HL_OP_W-1:0] adm_kind,
    output reg [SET_W-1:0] adm_set,
    output reg [`HL_LINE_ADDR_W-1:0] adm_line_addr,
    output reg [`HL_PORT_W-1:0] adm_port,
    output reg [`HL_IDX_W-1:0] adm_index,
    output reg [`HL_SIG_W-1:0] adm_signature,
    output wire [`HL_LINE_W-1:0] adm_wdata,
    output wire [`HL_MASK_W-1:0] adm_wmask,
    output reg [WAY_W-1:0] adm_way,
    output reg [1:0] adm_macro,
    output reg [`HL_LINES_PER_SB-1:0] adm_lines,
    output wire port_go,

    // checker view
    output reg [2:0] in_flight,
    output wire [`HL_NUM_PORTS-1:0] eligible,
    output reg [PRIO_W*`HL_NUM_PORTS-1:0] prio,
    output wire [`HL_NUM_PORTS-1:0] maint_hold,
    output wire [RSP_CNT_W:0] rsp_reserved,
    output wire [VB_CNT_W:0] vb_credit,
    output wire wbq_credit
);
  localparam WAIT_W = $clog2(QOS_WAIT_LIMIT + 1);
  localparam [WAIT_W-1:0] WAIT_LIMIT = QOS_WAIT_LIMIT;
  localparam [RSP_CNT_W:0] RSP_LIMIT = RSPQ_DEPTH;
  localparam [VB_CNT_W:0] VB_LIMIT = VB_ENTRIES;
  localparam [VB_CNT_W:0] FILL_CREDITS = 4;
  localparam [4:0] DOPQ_ROOM = DOPQ_DEPTH;
  localparam [REC_W:0] REC_LIMIT = REC_DEPTH;

  `include "hl_pred_sampled.vh"

  // reservations

  reg [4:0] port_op_sr;
  reg [7:0] dop_sr;
  reg last_valid_reg;
  reg [SET_W-1:0] last_set_reg;
  reg last_fill_valid_reg;
  reg [SET_W-1:0] last_fill_set_reg;
  reg [RSP_CNT_W:0] rsp_reserved_reg;
  reg [VB_CNT_W:0] vb_credit_reg;

  wire [RSP_CNT_W:0] rsp_used = {1'b0, rspq_count} + rsp_reserved_reg;
  assign sv_take = sv_rsp_valid && rsp_used < RSP_LIMIT;
  wire rsp_ok = (rsp_used + {{RSP_CNT_W{1'b0}}, sv_take}) < RSP_LIMIT;

  // port requests in cycles 1 to 5, and those of them that may still take an MSHR and a target:
  // every request in cycles 1 to 3, one in cycle 4 unless it is known to hit without one, and a
  // miss in cycle 5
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
  assign wbq_credit = vb_credit_reg != {(VB_CNT_W + 1) {1'b0}};
  wire fill_credit = vb_credit_reg >= FILL_CREDITS + {{VB_CNT_W{1'b0}}, mshr_wbq_valid};

  // data operations owed to the bank queue: up to two per fill and one per request or data
  // scrub in cycles 1 to 4, the decided ones still in the tag unit, and those already queued
  wire [3:0] dop_pending = {2'b00, dop_sr[1:0]} + {2'b00, dop_sr[3:2]} + {2'b00, dop_sr[5:4]}
      + {2'b00, dop_sr[7:6]} + dop_backlog;
  wire [4:0] dop_owed = {1'b0, dop_pending} + {{(5 - DOPQ_CNT_W) {1'b0}}, dopq_count};
  wire dq_one = dop_owed + 5'd1 <= DOPQ_ROOM;
  wire dq_two = dop_owed + 5'd2 <= DOPQ_ROOM;
  wire dq_three = dop_owed + 5'd3 <= DOPQ_ROOM;
  wire wbq_take = mshr_wbq_valid && wbq_ready && wbq_credit;

  // whole-line write-backs need a victim-buffer credit
  assign wbq_valid = mshr_wbq_valid && wbq_credit;
  assign mshr_wbq_ready = wbq_ready && wbq_credit;

  // admission: internal operations, fills, then ports by qos

  wire [SET_W-1:0] fill_set = fill_line_addr[`HL_LINE_IDX_W+2+:SET_W];
  wire fill_sampled = sampled_set(fill_set);
  wire open_slot = tag_init_done;
  assign iq_go = open_slot && iq_valid && !wq_hold[iq_set[0]]
      && (iq_kind != `HL_OP_SCRUB_DATA || dq_one) && (iq_kind == `HL_OP_SCRUB_TAG || iq_tag_room);

  // A fill never follows an operation on its set in the next cycle, because placement costs are
  // formed in cycle 3, before the older decision can be forwarded. Fills of sampled sets take the
  // operation way and the others the fill way. An operation admitted beside a fill of the fill
  // way needs room for both.
  wire maint_urgent;
  wire fill_follows = last_valid_reg && last_set_reg == fill_set
      || last_fill_valid_reg && last_fill_set_reg == fill_set;
  assign fill_go = open_slot && !iq_go && fill_valid && fill_sampled && !wq_hold[fill_set[0]]
      && fill_credit && dq_two && iq_tag_room && !fill_follows && !sq_full && !maint_urgent;
  wire fill_way_ready = open_slot && fill_valid && !fill_sampled && !wq_hold[fill_set[0]]
      && !(iq_valid && iq_set[0] == fill_set[0]) && !fill_follows && !maint_urgent;
  wire fill_way_room = fill_credit && (iq_go && iq_kind == `HL_OP_SCRUB_DATA ? dq_three : dq_two)
      && (iq_go && iq_kind != `HL_OP_SCRUB_TAG ? iq_tag_room_fill : iq_tag_room);
  assign fill_way_go = fill_way_ready && fill_way_room;

  // A fill offered for FILL_WAIT_LIMIT cycles holds the port requests and maintenance until it
  // goes, because operations admitted beside it, on its set or not, can otherwise keep it out for
  // as long as they last. An urgent maintenance operation still goes first, so that maintenance
  // keeps its share of the slots.
  localparam FILL_WAIT_W = $clog2(`HL_FILL_WAIT_LIMIT + 1);
  localparam [FILL_WAIT_W-1:0] FILL_WAIT_LIMIT = `HL_FILL_WAIT_LIMIT;
  reg [FILL_WAIT_W-1:0] fill_wait_reg;
  wire fill_urgent = fill_valid && fill_wait_reg == FILL_WAIT_LIMIT && !maint_urgent;
  always @(posedge clk) begin
    if (!rst_n || !fill_valid || fill_go || fill_way_go) begin
      fill_wait_reg <= {FILL_WAIT_W{1'b0}};
    end else if (fill_wait_reg != FILL_WAIT_LIMIT) begin
      fill_wait_reg <= fill_wait_reg + 1'b1;
    end
  end

  // maintenance operations
  wire maint_request;
  wire [`HL_LINE_ADDR_W-1:0] maint_line_addr;
  wire [SET_W-1:0] maint_set;
  wire [WAY_W-1:0] maint_way;
  wire maint_room = open_slot && !wq_hold[maint_set[0]] && fill_credit && dq_one && iq_tag_room;
  assign maint_go = open_slot && !iq_go && !fill_go && !fill_way_go && !fill_urgent
      && maint_request;
  wire port_open = open_slot && !iq_go && !fill_go && !maint_go && !fill_urgent && !maint_urgent
      && (fill_way_go ? dq_three && iq_tag_room_fill : dq_one && iq_tag_room) && rsp_ok && mshr_ok
      && target_ok && record_ok && iq_data_room;

  reg [WAIT_W-1:0] wait_reg[0:`HL_NUM_PORTS-1];
  reg [PRIO_W-1:0] top_prio;
  reg [`HL_NUM_PORTS-1:0] top;
  wire [`HL_NUM_PORTS-1:0] grant;
  wire [`HL_NUM_PORTS-1:0] candidate;

  // holds of the port requests

  // Every hold of a queue head is formed in the cycle before and registered. The views are the
  // head, the entry behind it and the line entering the queue, each compared with the fill buffer
  // and the waiting maintenance operation as they will be in the next cycle. This cycle's grant
  // picks the view that will be the head.
  localparam VIEWS = 3;
  localparam FLAGS = 4;
  wire maint_next_held;
  wire [`HL_LINE_ADDR_W-1:0] maint_next_line_addr;
  wire [`HL_LINE_ADDR_W-1:0] maint_next_mask;
  integer v;
  integer k;
  integer pick_port;
  integer hold_port;

  always @* begin
    for (v = 0; v < `HL_NUM_PORTS; v = v + 1) begin
      next_line_addr[VIEWS*v*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] =
          req_line_addr[v*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W];
      next_line_addr[(VIEWS*v+1)*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] =
          req_second_line_addr[v*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W];
      next_line_addr[(VIEWS*v+2)*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] =
          req_push_line_addr[v*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W];
    end
  end

  // fill buffer, maintenance, odd half and sampled set of each view
  reg [FLAGS-1:0] view_flags[0:VIEWS*`HL_NUM_PORTS-1];
  always @* begin
    for (k = 0; k < VIEWS * `HL_NUM_PORTS; k = k + 1) begin
      view_flags[k] = {
        next_fill_hit[k],
        maint_next_held && ((next_line_addr[k*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W] ^ maint_next_line_addr)
            & maint_next_mask) == {`HL_LINE_ADDR_W{1'b0}},
        next_line_addr[k*`HL_LINE_ADDR_W+`HL_LINE_IDX_W+2],
        sampled_set(next_line_addr[k*`HL_LINE_ADDR_W+`HL_LINE_IDX_W+2+:SET_W])
      };
    end
  end

  reg [FLAGS-1:0] flags_next[0:`HL_NUM_PORTS-1];
  always @* begin
    for (pick_port = 0; pick_port < `HL_NUM_PORTS; pick_port = pick_port + 1) begin
      if (req_valid[pick_port] && !grant[pick_port]) begin
        flags_next[pick_port] = view_flags[VIEWS*pick_port];
      end else if (req_valid[pick_port] && req_second_valid[pick_port]) begin
        flags_next[pick_port] = view_flags[VIEWS*pick_port+1];
      end else begin
        flags_next[pick_port] = view_flags[VIEWS*pick_port+2];
      end
    end
  end

  reg [`HL_NUM_PORTS-1:0] fill_hold_reg;
  reg [`HL_NUM_PORTS-1:0] maint_hold_reg;
  reg [`HL_NUM_PORTS-1:0] odd_reg;
  reg [`HL_NUM_PORTS-1:0] sampled_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_hold_reg <= {`HL_NUM_PORTS{1'b0}};
      maint_hold_reg <= {`HL_NUM_PORTS{1'b0}};
      odd_reg <= {`HL_NUM_PORTS{1'b0}};
      sampled_reg <= {`HL_NUM_PORTS{1'b0}};
    end else begin
      for (hold_port = 0; hold_port < `HL_NUM_PORTS; hold_port = hold_port + 1) begin
        {fill_hold_reg[hold_port], maint_hold_reg[hold_port], odd_reg[hold_port],
         sampled_reg[hold_port]} <= flags_next[hold_port];
      end
    end
  end

  reg [`HL_NUM_PORTS-1:0] port_held;
  integer e;
  always @* begin
    for (e = 0; e < `HL_NUM_PORTS; e = e + 1) begin
      port_held[e] = fill_hold_reg[e] || maint_hold_reg[e] || wq_hold[odd_reg[e]]
          || sq_full && sampled_reg[e];
    end
  end

  assign eligible = req_valid & ~port_held;

  // promoted ports tie, so that the round robin alone orders them
  reg [`HL_NUM_PORTS-1:0] promoted;
  integer q;
  always @* begin
    for (q = 0; q < `HL_NUM_PORTS; q = q + 1) begin
      promoted[q] = wait_reg[q] == WAIT_LIMIT;
    end
  end

  integer p;
  always @* begin
    top_prio = {PRIO_W{1'b0}};
    for (p = 0; p < `HL_NUM_PORTS; p = p + 1) begin
      prio[p*PRIO_W+:PRIO_W] = {
        promoted[p], req_qos[p*`HL_QOS_W+:`HL_QOS_W] & {`HL_QOS_W{!promoted[p]}}
      };
      if (eligible[p] && prio[p*PRIO_W+:PRIO_W] > top_prio) begin
        top_prio = prio[p*PRIO_W+:PRIO_W];
      end
    end
    for (p = 0; p < `HL_NUM_PORTS; p = p + 1) begin
      top[p] = port_open && eligible[p] && prio[p*PRIO_W+:PRIO_W] == top_prio
          && !(fill_way_go && odd_reg[p] == fill_set[0]);
    end
  end

  // A promoted port that is held or masked by the fill way stops every grant, so that no other
  // port passes it meanwhile. Both terms come from registers except the fill-way choice, which
  // enters last, as it does in the top set.
  reg [`HL_NUM_PORTS-1:0] in_fill_half;
  integer h;
  always @* begin
    for (h = 0; h < `HL_NUM_PORTS; h = h + 1) begin
      in_fill_half[h] = odd_reg[h] == fill_set[0];
    end
  end

  wire [`HL_NUM_PORTS-1:0] promoted_waiting = promoted & req_valid;
  wire promoted_held = |(promoted_waiting & ~eligible);
  wire promoted_masked = fill_way_go && |(promoted_waiting & in_fill_half);
  assign candidate = top & {`HL_NUM_PORTS{!promoted_held && !promoted_masked}};

  hl_arb_rr #(
      .N(`HL_NUM_PORTS)
  ) u_port_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(candidate),
      .advance(|candidate),
      .grant(grant)
  );

  assign port_go   = |grant;
  assign req_ready = grant;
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
      .next_held(maint_next_held),
      .next_line_addr(maint_next_line_addr),
      .next_mask(maint_next_mask),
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
        end
      end
    end
  end

  // payload of the operation admitted in the cycle before

  // The choice only names the source. Every write head and the fill offer are copied in every
  // cycle, and the copy of the chosen source goes to the tag unit in cycle 1, so no wide mux
  // waits for the choice.
  reg [`HL_LINE_W-1:0] port_wdata_reg[0:`HL_NUM_PORTS-1];
  reg [`HL_MASK_W-1:0] port_wmask_reg[0:`HL_NUM_PORTS-1];
  reg [`HL_LINE_W-1:0] fill_data_reg;
  reg [`HL_NUM_PORTS-1:0] payload_port_reg;
  reg payload_fill_reg;

  integer c;
  always @(posedge clk) begin
    for (c = 0; c < `HL_NUM_PORTS; c = c + 1) begin
      if (req_valid[c] && req_write[c]) begin
        port_wdata_reg[c] <= req_wdata[c*`HL_LINE_W+:`HL_LINE_W];
        port_wmask_reg[c] <= req_wmask[c*`HL_MASK_W+:`HL_MASK_W];
      end
    end
    if (fill_valid) begin
      fill_data_reg <= fill_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      payload_port_reg <= {`HL_NUM_PORTS{1'b0}};
      payload_fill_reg <= 1'b0;
    end else begin
      payload_port_reg <= grant & req_write;
      payload_fill_reg <= fill_go;
    end
  end

  reg [`HL_LINE_W-1:0] payload_wdata;
  reg [`HL_MASK_W-1:0] payload_wmask;
  integer u;
  always @* begin
    payload_wdata = payload_fill_reg ? fill_data_reg : {`HL_LINE_W{1'b0}};
    payload_wmask = {`HL_MASK_W{payload_fill_reg}};
    for (u = 0; u < `HL_NUM_PORTS; u = u + 1) begin
      if (payload_port_reg[u]) begin
        payload_wdata = payload_wdata | port_wdata_reg[u];
        payload_wmask = payload_wmask | port_wmask_reg[u];
      end
    end
  end

  assign adm_wdata = payload_wdata;
  assign adm_wmask = payload_wmask;
  assign fill_way_wdata = fill_data_reg;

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
    if (fill_way_go) begin
      adm_dops = adm_dops + 2'd2;
    end
  end

  // reservation and slot state
  always @(posedge clk) begin
    if (!rst_n) begin
      port_op_sr <= 5'd0;
      dop_sr <= 8'd0;
      last_valid_reg <= 1'b0;
      last_fill_valid_reg <= 1'b0;
      rsp_reserved_reg <= {(RSP_CNT_W + 1) {1'b0}};
      vb_credit_reg <= VB_LIMIT;
    end else begin
      port_op_sr <= {port_op_sr[3:0], port_go};
      dop_sr <= {dop_sr[5:0], adm_dops};
      last_valid_reg <= adm_valid;
      last_fill_valid_reg <= fill_way_go;
      rsp_reserved_reg <= rsp_reserved_reg + {{RSP_CNT_W{1'b0}}, port_go}
          - {{RSP_CNT_W{1'b0}}, res_release} - {{RSP_CNT_W{1'b0}}, drsp_direct}
          - {{RSP_CNT_W{1'b0}}, dcmp_read};
      vb_credit_reg <= vb_credit_reg + {{VB_CNT_W{1'b0}}, vb_release}
          + {{(VB_CNT_W - 2) {1'b0}}, res_vb_return}
          - (fill_go || fill_way_go || maint_go ? FILL_CREDITS : {(VB_CNT_W + 1) {1'b0}})
          - {{VB_CNT_W{1'b0}}, wbq_take};
    end
    last_set_reg <= adm_set;
    last_fill_set_reg <= fill_set;
  end

  assign rsp_reserved = rsp_reserved_reg;
  assign vb_credit = vb_credit_reg;

endmodule
