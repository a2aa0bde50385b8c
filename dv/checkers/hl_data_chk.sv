`include "hl_defs.vh"

module hl_data_chk #(
    parameter SET_W = 10,
    parameter WAY_W = 4,
    parameter QUEUE_DEPTH = 8,
    parameter EVQ_DEPTH = 4,
    parameter NUM_WAYS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire dop_valid,
    input wire [`HL_DOP_W-1:0] dop_kind,
    input wire dop_respond,
    input wire dq_ready,
    input wire drsp_valid,
    input wire drsp_error,
    input wire vic_valid,
    input wire vic_poison,
    input wire ecc_valid,
    input wire ecc_uncorrectable,
    input wire inj_done,
    input wire queue_push,
    input wire queue_pop,
    input wire queue_full,
    input wire queue_empty,
    input wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input wire issue,
    input wire bypass,
    input wire evq_store,
    input wire evq_push,
    input wire [$clog2(EVQ_DEPTH+1)-1:0] evq_count,
    input wire [`HL_MACROS_PER_WAY-1:0] issue_read,
    input wire [`HL_MACROS_PER_WAY-1:0] issue_write,
    input wire [`HL_MACROS_PER_WAY-1:0] cand_touch,
    input wire [SET_W-1:0] cand_set,
    input wire [WAY_W-1:0] cand_way,
    input wire s1_valid_reg,
    input wire [SET_W-1:0] s1_set_reg,
    input wire [WAY_W-1:0] s1_way_reg,
    input wire [`HL_MACROS_PER_WAY-1:0] s1_late_mask_reg,
    input wire s2_valid_reg,
    input wire [SET_W-1:0] s2_set_reg,
    input wire [WAY_W-1:0] s2_way_reg,
    input wire [`HL_MACROS_PER_WAY-1:0] s2_late_mask_reg,
    input wire [`HL_DOP_W-1:0] s2_kind_reg,
    input wire s2_bad_any,
    input wire [SET_W-1:0] s3_set_reg,
    input wire [WAY_W-1:0] s3_way_reg,
    input wire [`HL_MACROS_PER_WAY-1:0] s3_late_mask_reg,
    input wire [`HL_MACROS_PER_WAY-1:0] s4_write_reg,
    input wire [`HL_MACROS_PER_WAY-1:0] late_load,
    input wire [NUM_WAYS*`HL_MACROS_PER_WAY-1:0] ram_en_reg,
    input wire [NUM_WAYS-1:0] way_sleep
);

  // dq_ready covers the operations of the next six cycles
  localparam READY_FREE = 6;

  wire pipe_idle = queue_empty && !s1_valid_reg && !s2_valid_reg && s3_late_mask_reg == 0 &&
      s4_write_reg == 0 && evq_count == 0;

  // queue never overflows and the ready promise holds
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("data queue push while full");

  a_ready_promise :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_ready |-> QUEUE_DEPTH - queue_count >= READY_FREE)
  else $error("dq_ready with fewer than %0d free entries", READY_FREE);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty)
  else $error("data queue pop while empty");

  // in order: the new operation passes the queue only when it is empty
  a_bypass_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> queue_empty && dop_valid)
  else $error("data operation bypassed a waiting one");

  a_event_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) evq_store |-> evq_count < EVQ_DEPTH)
  else $error("event queue store while full");

  a_event_push_stored :
  assert property (@(posedge clk) disable iff (!rst_n) evq_push |-> evq_store)
  else $error("event queue push without its store");

  // the late write owns its macro buses, both reach the macros in the next cycle
  a_late_write_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      (late_load & (issue_read | issue_write)) == 0)
  else $error("macro bus used by a late write and an issue");

  // one way per macro column in a cycle
  a_one_way_per_column :
  assert property (@(posedge clk) disable iff (!rst_n) column_ways_ok(ram_en_reg))
  else $error("two ways of one macro column enabled");

  function automatic bit column_ways_ok(logic [NUM_WAYS*`HL_MACROS_PER_WAY-1:0] enables);
    for (int column = 0; column < `HL_MACROS_PER_WAY; column++) begin
      int count = 0;
      for (int way = 0; way < NUM_WAYS; way++) count += enables[way*`HL_MACROS_PER_WAY+column];
      if (count > 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // no access to a macro whose read-modify-write is still to be written
  a_rmw_hazard_s1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && s1_valid_reg && s1_set_reg == cand_set && s1_way_reg == cand_way
      |-> (s1_late_mask_reg & cand_touch) == 0)
  else $error("access overtakes a pending read-modify-write");

  a_rmw_hazard_s2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && s2_valid_reg && s2_set_reg == cand_set && s2_way_reg == cand_way
      |-> (s2_late_mask_reg & cand_touch) == 0)
  else $error("access overtakes a pending read-modify-write");

  a_rmw_hazard_s3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && s3_late_mask_reg != 0 && s3_set_reg == cand_set && s3_way_reg == cand_way
      |-> (s3_late_mask_reg & cand_touch) == 0)
  else $error("access overtakes a pending read-modify-write");

  // an uncorrectable read cancels the writes of a partial write
  a_bad_rmw_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_reg && s2_kind_reg == `HL_DOP_WRITE && s2_bad_any |-> ##2 s4_write_reg == 0)
  else $error("write after an uncorrectable read-modify-write read");

  // unloaded read latency
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && dop_valid && dop_kind == `HL_DOP_READ && dop_respond && pipe_idle
      |-> ##3 drsp_valid)
  else $error("unloaded read not answered in 3 cycles");

  a_inj_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) inj_done |=> !inj_done)
  else $error("inj_done longer than one cycle");

  // outputs low in reset and known after it
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !dq_ready && !drsp_valid && !vic_valid &&
      !ecc_valid && !inj_done)
  else $error("data outputs active after reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dq_ready, drsp_valid, vic_valid, ecc_valid, inj_done, issue}
  ))
  else $error("data control output unknown");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {drsp_valid && drsp_error, vic_valid && vic_poison, ecc_valid && ecc_uncorrectable}
  ))
  else $error("data response flag unknown");

  // no macro access to a sleeping way
  // The wrapper enable is gated by way_sleep, so an access here would read stale data silently.
  wire [NUM_WAYS-1:0] way_access;
  genvar access_way;
  generate
    for (access_way = 0; access_way < NUM_WAYS; access_way = access_way + 1) begin : g_access
      assign way_access[access_way] =
          |ram_en_reg[access_way*`HL_MACROS_PER_WAY+:`HL_MACROS_PER_WAY];
    end
  endgenerate

  a_no_sleeping_access :
  assert property (@(posedge clk) disable iff (!rst_n) (way_access & way_sleep) == 0)
  else $error("data operation addresses sleeping way %h", way_access & way_sleep);

endmodule

bind hl_data hl_data_chk #(
    .SET_W(SET_W),
    .WAY_W(WAY_W),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .EVQ_DEPTH(EVQ_DEPTH),
    .NUM_WAYS(NUM_WAYS)
) u_hl_data_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dop_valid(dop_valid),
    .dop_kind(dop_kind),
    .dop_respond(dop_respond),
    .dq_ready(dq_ready),
    .drsp_valid(drsp_valid),
    .drsp_error(drsp_error),
    .vic_valid(vic_valid),
    .vic_poison(vic_poison),
    .ecc_valid(ecc_valid),
    .ecc_uncorrectable(ecc_uncorrectable),
    .inj_done(inj_done),
    .queue_push(queue_push),
    .queue_pop(queue_pop),
    .queue_full(queue_full),
    .queue_empty(queue_empty),
    .queue_count(queue_count),
    .issue(issue),
    .bypass(bypass),
    .evq_store(evq_store),
    .evq_push(evq_push),
    .evq_count(evq_count),
    .issue_read(issue_read),
    .issue_write(issue_write),
    .cand_touch(cand_touch),
    .cand_set(cand_set),
    .cand_way(cand_way),
    .s1_valid_reg(s1_valid_reg),
    .s1_set_reg(s1_set_reg),
    .s1_way_reg(s1_way_reg),
    .s1_late_mask_reg(s1_late_mask_reg),
    .s2_valid_reg(s2_valid_reg),
    .s2_set_reg(s2_set_reg),
    .s2_way_reg(s2_way_reg),
    .s2_late_mask_reg(s2_late_mask_reg),
    .s2_kind_reg(s2_kind_reg),
    .s2_bad_any(s2_bad_any),
    .s3_set_reg(s3_set_reg),
    .s3_way_reg(s3_way_reg),
    .s3_late_mask_reg(s3_late_mask_reg),
    .s4_write_reg(s4_write_reg),
    .late_load(late_load),
    .ram_en_reg(ram_en_reg),
    .way_sleep(way_sleep)
);
