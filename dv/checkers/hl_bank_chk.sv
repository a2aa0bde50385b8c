`include "hl_defs.vh"

module hl_bank_chk #(
    parameter NUM_SETS = 1024,
    parameter RSPQ_DEPTH = 16,
    parameter VB_ENTRIES = 16,
    parameter IQ_TAG_DEPTH = 8,
    parameter IQ_DATA_DEPTH = 16,
    parameter DOPQ_DEPTH = 8,
    parameter DATA_QUEUE_DEPTH = 8,
    parameter SET_W = $clog2(NUM_SETS),
    parameter RSP_CNT_W = $clog2(RSPQ_DEPTH + 1),
    parameter VB_CNT_W = $clog2(VB_ENTRIES + 1),
    parameter IQ_TAG_CNT_W = $clog2(IQ_TAG_DEPTH + 1),
    parameter IQ_DATA_CNT_W = $clog2(IQ_DATA_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic [`HL_NUM_PORTS-1:0] req_valid,
    input logic [`HL_NUM_PORTS-1:0] req_ready,
    input logic rsp_valid,
    input logic rsp_ready,
    input logic [`HL_PORT_W+`HL_IDX_W+`HL_LINE_W:0] rsp_payload,
    input logic iq_go,
    input logic fill_go,
    input logic port_go,
    input logic adm_valid,
    input logic [1:0] wq_hold,
    input logic [`HL_OP_W-1:0] adm_kind,
    input logic adm_half,
    input logic [RSP_CNT_W:0] rsp_reserved,
    input logic [RSP_CNT_W-1:0] rspq_count,
    input logic [VB_CNT_W:0] vb_credit,
    input logic [2:0] in_flight,
    input logic plain_hit4,
    input logic mq_valid,
    input logic mp_rsp_valid,
    input logic res_release,
    input logic rspq_overflow,
    input logic errq_overflow,
    input logic dopq_overflow,
    input logic [4:0] dop_claim,
    input logic iq_overflow,
    input logic [IQ_TAG_CNT_W:0] iq_tag_claim,
    input logic [IQ_DATA_CNT_W:0] iq_data_claim,
    input logic rec_overflow,
    input logic rec_mismatch,
    input logic wbq_valid,
    input logic wbq_credit,
    input logic [`HL_NUM_PORTS-1:0] eligible,
    input logic [(`HL_QOS_W+1)*`HL_NUM_PORTS-1:0] prio,
    input logic [`HL_NUM_PORTS-1:0] port_top,
    input logic maint_go,
    input logic [`HL_NUM_PORTS-1:0] maint_hold,
    input logic [`HL_NUM_PORTS-1:0] probe_hit,
    input logic maint_probe_hit,
    input logic [`HL_LINE_ADDR_W-1:0] maint_probe_line_addr,
    input logic [`HL_LINE_ADDR_W-1:0] maint_probe_mask,
    input logic [`HL_LINE_ADDR_W-1:0] adm_line_addr,
    input logic [VB_CNT_W:0] vb_credit_before,
    input logic [$clog2(DATA_QUEUE_DEPTH+1)-1:0] data_queue_count,
    input logic [5:0] dop_flight,
    input logic [5:0] older_dops,
    input logic fill_way_go,
    input logic fill_way_half,
    input logic iq_valid,
    input logic fill_valid,
    input logic fill_credit,
    input logic fill_urgent,
    input logic maint_urgent,
    input logic maint_waiting,
    input logic maint_clear,
    input logic miss_room,
    input logic [SET_W-1:0] adm_set,
    input logic [SET_W-1:0] fill_set
);

  // the granted port has the highest priority among eligible ports, promotion included
  logic qos_order;
  always_comb begin
    qos_order = 1'b1;
    for (int g = 0; g < `HL_NUM_PORTS; g++) begin
      for (int o = 0; o < `HL_NUM_PORTS; o++) begin
        if (req_ready[g] && eligible[o]
            && prio[o*(`HL_QOS_W+1)+:`HL_QOS_W+1] > prio[g*(`HL_QOS_W+1)+:`HL_QOS_W+1]) begin
          qos_order = 1'b0;
        end
      end
    end
  end

  a_qos_order :
  assert property (@(posedge clk) disable iff (!rst_n) qos_order);

  // promoted ports tie whatever their AxQOS, and a promoted port among the candidates is
  // passed by at most three grants before its own
  localparam int PRIO_W = `HL_QOS_W + 1;
  localparam logic [PRIO_W-1:0] PROMOTED_PRIO = {1'b1, {`HL_QOS_W{1'b0}}};
  logic [`HL_NUM_PORTS-1:0] promoted;
  logic [1:0] passed_reg[`HL_NUM_PORTS];
  logic [`HL_NUM_PORTS-1:0] passed_over;
  always_comb begin
    for (int p = 0; p < `HL_NUM_PORTS; p++) begin
      promoted[p] = prio[p*PRIO_W+PRIO_W-1];
      passed_over[p] = port_top[p] && promoted[p] && |req_ready && !req_ready[p];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < `HL_NUM_PORTS; p++) begin
      if (!rst_n || !promoted[p] || req_ready[p] || |req_ready && !port_top[p]) passed_reg[p] <= '0;
      else if (passed_over[p]) passed_reg[p] <= passed_reg[p] + 1'b1;
    end
  end

  for (genvar p = 0; p < `HL_NUM_PORTS; p++) begin : g_promoted
    a_promoted_tie :
    assert property (@(posedge clk) disable iff (!rst_n)
        promoted[p] |-> prio[p*PRIO_W+:PRIO_W] == PROMOTED_PRIO);

    a_promoted_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        passed_over[p] |-> passed_reg[p] != 2'd3);
  end

  // wait limits

  // Derived bounds with the memory terms left out: a cycle without victim-buffer credit, MSHR or
  // read target is not counted, nor is a cycle taken by a poison or scrub operation or the cycle
  // after one.
  localparam int DRAIN_CYCLES = 64;
  localparam int INTERNAL_WAIT_BOUND = DRAIN_CYCLES;
  localparam int FILL_WAIT_BOUND = `HL_FILL_WAIT_LIMIT + 5 * DRAIN_CYCLES + 44;
  localparam int MAINT_WAIT_BOUND = `HL_MAINT_WAIT_LIMIT + DRAIN_CYCLES + 1;
  localparam int PORT_WAIT_BOUND = 38129;
  localparam int COUNT_W = 16;

  logic internal_before_reg;
  always_ff @(posedge clk) internal_before_reg <= rst_n && iq_go;
  wire internal_cycle = iq_go || internal_before_reg;

  logic [COUNT_W-1:0] internal_wait_reg;
  logic [COUNT_W-1:0] fill_wait_reg;
  logic [COUNT_W-1:0] maint_wait_reg;
  logic [COUNT_W-1:0] port_wait_reg[`HL_NUM_PORTS];
  always_ff @(posedge clk) begin
    if (!rst_n || !iq_valid || iq_go) internal_wait_reg <= '0;
    else internal_wait_reg <= internal_wait_reg + 1'b1;

    if (!rst_n || !fill_valid || fill_go || fill_way_go) fill_wait_reg <= '0;
    else if (fill_credit && !internal_cycle) fill_wait_reg <= fill_wait_reg + 1'b1;

    if (!rst_n || !maint_waiting || maint_go) maint_wait_reg <= '0;
    else if (maint_clear && fill_credit && !internal_cycle) maint_wait_reg <= maint_wait_reg + 1'b1;

    for (int p = 0; p < `HL_NUM_PORTS; p++) begin
      if (!rst_n || !req_valid[p] || req_ready[p]) port_wait_reg[p] <= '0;
      else if (miss_room && fill_credit && !internal_cycle)
        port_wait_reg[p] <= port_wait_reg[p] + 1'b1;
    end
  end

  a_internal_wait_limit :
  assert property (@(posedge clk) disable iff (!rst_n) internal_wait_reg <= INTERNAL_WAIT_BOUND)
  else $error("poison or scrub operation waits %0d cycles", $sampled(internal_wait_reg));

  a_fill_wait_limit :
  assert property (@(posedge clk) disable iff (!rst_n) fill_wait_reg <= FILL_WAIT_BOUND)
  else $error("fill waits %0d counted cycles", $sampled(fill_wait_reg));

  a_maint_wait_limit :
  assert property (@(posedge clk) disable iff (!rst_n) maint_wait_reg <= MAINT_WAIT_BOUND)
  else $error("maintenance operation waits %0d counted cycles", $sampled(maint_wait_reg));

  for (genvar p = 0; p < `HL_NUM_PORTS; p++) begin : g_port_wait
    a_port_wait_limit :
    assert property (@(posedge clk) disable iff (!rst_n) port_wait_reg[p] <= PORT_WAIT_BOUND)
    else $error("port %0d waits %0d counted cycles", p, $sampled(port_wait_reg[p]));
  end

  // no fill follows an operation on its set by one cycle, urgent or not
  logic last_valid_reg;
  logic last_fill_way_reg;
  logic [SET_W-1:0] last_set_reg;
  logic [SET_W-1:0] last_fill_set_reg;
  always_ff @(posedge clk) begin
    last_valid_reg <= rst_n && adm_valid;
    last_fill_way_reg <= rst_n && fill_way_go;
    last_set_reg <= adm_set;
    last_fill_set_reg <= fill_set;
  end

  a_fill_after_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_go || fill_way_go |-> !(last_valid_reg && last_set_reg == fill_set)
      && !(last_fill_way_reg && last_fill_set_reg == fill_set));

  // an urgent source holds the sources that could keep it out
  a_fill_urgent_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fill_urgent |-> !port_go && !maint_go);

  a_maint_urgent_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_urgent |-> !port_go && !fill_go && !fill_way_go);

  // while a port is promoted, a grant goes to a promoted port, and only when every promoted port
  // was a candidate, so that no grant passes a promoted port while it is held
  wire [`HL_NUM_PORTS-1:0] promoted_waiting = promoted & req_valid;
  a_promoted_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      |req_ready && |promoted_waiting |-> (req_ready & ~promoted_waiting) == '0
      && (promoted_waiting & ~port_top) == '0);

  // a promoted port is passed by at most three grants, held cycles included
  logic [2:0] passes_reg[`HL_NUM_PORTS];
  always_ff @(posedge clk) begin
    for (int p = 0; p < `HL_NUM_PORTS; p++) begin
      if (!rst_n || !promoted_waiting[p] || req_ready[p]) passes_reg[p] <= '0;
      else if (|req_ready) passes_reg[p] <= passes_reg[p] + 1'b1;
    end
  end

  for (genvar p = 0; p < `HL_NUM_PORTS; p++) begin : g_promoted_passes
    a_promoted_pass_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        promoted_waiting[p] && |req_ready && !req_ready[p] |-> passes_reg[p] < 3'd3);
  end

  // one operation per cycle from one source
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {iq_go, fill_go, maint_go, port_go}
  ));

  // a maintenance operation meets no line of its superblock or set in cycles 1 to 5, in an MSHR
  // or in the fill buffer, and a held port request is never granted
  logic [`HL_TAG_WRITE_STAGE-1:0] port_stage;
  logic [`HL_LINE_ADDR_W-1:0] port_stage_line[`HL_TAG_WRITE_STAGE];
  always_ff @(posedge clk) begin
    if (!rst_n) port_stage <= '0;
    else port_stage <= {port_stage[`HL_TAG_WRITE_STAGE-2:0], port_go};
    port_stage_line[0] <= adm_line_addr;
    for (int s = 1; s < `HL_TAG_WRITE_STAGE; s++) port_stage_line[s] <= port_stage_line[s-1];
  end

  logic maint_meets_stage;
  always_comb begin
    maint_meets_stage = 1'b0;
    for (int s = 0; s < `HL_TAG_WRITE_STAGE; s++) begin
      if (port_stage[s] && ((port_stage_line[s] ^ maint_probe_line_addr) & maint_probe_mask) == '0)
        maint_meets_stage = 1'b1;
    end
  end

  a_maint_clear_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) maint_go |-> !maint_meets_stage);

  a_maint_clear_mshrs :
  assert property (@(posedge clk) disable iff (!rst_n) maint_go |-> !maint_probe_hit);

  a_maint_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & maint_hold) == '0);

  // the registered holds cover the fill-buffer probe of the heads in this cycle
  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & probe_hit) == '0);

  a_maint_credit :
  assert property (@(posedge clk) disable iff (!rst_n) maint_go |-> vb_credit_before >= 4);

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready));

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);

  a_no_port_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> req_ready == '0);

  // nothing enters a half of the sets whose tag write queue may fill
  a_write_queue_hold :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> !wq_hold[adm_half]);

  a_fill_way_write_queue_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fill_way_go |-> !wq_hold[fill_way_half]);

  // a fill of the fill way is paired only with an operation of the other half that evicts nothing
  a_fill_way_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_way_go && adm_valid |-> adm_half != fill_way_half && !fill_go && !maint_go);

  a_fill_way_credit :
  assert property (@(posedge clk) disable iff (!rst_n) fill_way_go |-> vb_credit_before >= 4);

  // reservation counters stay inside their sizes
  a_rsp_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_reserved + rspq_count <= RSPQ_DEPTH);

  a_vb_credit :
  assert property (@(posedge clk) disable iff (!rst_n) vb_credit <= VB_ENTRIES);

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 5);

  // a request counted as a hit from cycle 4 never reaches the MSHR stage
  a_plain_hit4 :
  assert property (@(posedge clk) disable iff (!rst_n) plain_hit4 |=> !mq_valid);

  a_mp_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) mp_rsp_valid |-> res_release);

  a_wbq_credit :
  assert property (@(posedge clk) disable iff (!rst_n) wbq_valid |-> wbq_credit);

  // queues
  a_rspq :
  assert property (@(posedge clk) disable iff (!rst_n) !rspq_overflow);

  a_errq :
  assert property (@(posedge clk) disable iff (!rst_n) !errq_overflow);

  a_dopq :
  assert property (@(posedge clk) disable iff (!rst_n) !dopq_overflow);

  // data operations owed to the data-operation queue, data scrubs included
  a_dop_claim :
  assert property (@(posedge clk) disable iff (!rst_n) dop_claim <= DOPQ_DEPTH);

  a_iq :
  assert property (@(posedge clk) disable iff (!rst_n) !iq_overflow);

  // dq_ready leaves the data array's queue at three operations
  localparam int DATA_QUEUE_USED = 3;

  a_queue_three :
  assert property (@(posedge clk) disable iff (!rst_n) data_queue_count <= DATA_QUEUE_USED)
  else $error("data queue holds %0d operations", data_queue_count);

  // the power-down drain counts only operations that are still on the data path
  a_older_dops :
  assert property (@(posedge clk) disable iff (!rst_n) older_dops <= dop_flight)
  else $error("%0d older data operations counted with %0d on the path", older_dops, dop_flight);

  // internal queue places held by queued and admitted operations stay inside the queues
  a_iq_tag_claim :
  assert property (@(posedge clk) disable iff (!rst_n) iq_tag_claim <= IQ_TAG_DEPTH);

  a_iq_data_claim :
  assert property (@(posedge clk) disable iff (!rst_n) iq_data_claim <= IQ_DATA_DEPTH);

  a_records :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_overflow && !rec_mismatch);

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_payload
  ));

endmodule

bind hl_bank hl_bank_chk #(
    .NUM_SETS(NUM_SETS),
    .RSPQ_DEPTH(RSPQ_DEPTH),
    .VB_ENTRIES(VB_ENTRIES),
    .IQ_TAG_DEPTH(IQ_TAG_DEPTH),
    .IQ_DATA_DEPTH(IQ_DATA_DEPTH),
    .DOPQ_DEPTH(DOPQ_DEPTH)
) u_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp_payload({rsp_port, rsp_index, rsp_data, rsp_error}),
    .iq_go(iq_go),
    .fill_go(fill_go),
    .port_go(port_go),
    .adm_valid(adm_valid),
    .wq_hold(wq_hold),
    .adm_kind(adm_kind),
    .adm_half(adm_set[0]),
    .rsp_reserved(rsp_reserved),
    .rspq_count(rspq_count),
    .vb_credit(vb_credit),
    .in_flight(in_flight),
    .plain_hit4(plain_hit4),
    .mq_valid(mq_valid),
    .mp_rsp_valid(mp_rsp_valid),
    .res_release(res_release),
    .rspq_overflow(rspq_overflow),
    .errq_overflow(errq_overflow),
    .dopq_overflow(dopq_overflow),
    .dop_claim(u_adm.dop_owed),
    .iq_overflow(iq_overflow),
    .iq_tag_claim(iq_tag_claim),
    .iq_data_claim(iq_data_claim),
    .rec_overflow(rec_overflow),
    .rec_mismatch(rec_mismatch),
    .wbq_valid(wbq_valid),
    .wbq_credit(wbq_credit),
    .eligible(eligible),
    .prio(prio),
    .port_top(u_adm.top),
    .maint_go(maint_go),
    .maint_hold(maint_hold),
    .probe_hit(probe_hit),
    .maint_probe_hit(maint_probe_hit),
    .maint_probe_line_addr(maint_probe_line_addr),
    .maint_probe_mask(maint_probe_mask),
    .adm_line_addr(adm_line_addr),
    .vb_credit_before(vb_credit),
    .data_queue_count(u_data.queue_count),
    .dop_flight(dop_flight),
    .older_dops(older_dops_reg),
    .fill_way_go(fill_way_go),
    .fill_way_half(fill_line_addr[`HL_LINE_IDX_W+2]),
    .iq_valid(u_adm.iq_valid),
    .fill_valid(u_adm.fill_valid),
    .fill_credit(u_adm.fill_credit),
    .fill_urgent(u_adm.fill_urgent),
    .maint_urgent(u_adm.maint_urgent),
    .maint_waiting(u_adm.u_mnt.waiting_reg),
    .maint_clear(u_adm.u_mnt.clear_of_lines),
    .miss_room(u_adm.mshr_ok && u_adm.target_ok),
    .adm_set(adm_set),
    .fill_set(fill_line_addr[`HL_LINE_IDX_W+2+:SET_W])
);
