`include "hl_defs.vh"

module hl_pf_chk #(
    parameter ENTRIES = 32,
    parameter INDEX_W = 8,
    parameter DROP_W  = 4,
    parameter TRAINS  = 3
) (
    input logic clk,
    input logic rst_n,
    input logic pf_en,
    input logic pf_en_reg,
    input logic active,

    input logic trig_valid,
    input logic [`HL_LINE_ADDR_W-1:0] trig_line_addr,
    input logic [`HL_LINES_PER_SB-1:0] trig_cand,

    input logic pf_valid,
    input logic pf_second_valid,
    input logic pf_push_valid,
    input logic pf_take,
    input logic pf_drop,
    input logic [DROP_W-1:0] ev_pf_dropped,
    input logic busy,

    input logic evaluate,
    input logic [1:0] cand_count,
    input logic cand_active,
    input logic trig_full,
    input logic [3:0] queue_count,
    input logic [2:0] queue_rd,
    input logic [2:0] queue_wr,

    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] prefetch,
    input logic [`HL_LINE_ADDR_W-1:0] lines[ENTRIES],
    input logic [ENTRIES-1:0] take,
    input logic [ENTRIES-1:0] invalidate,
    input logic room,
    input logic [ENTRIES-1:0] f1_match[4],

    input logic log_load_valid,
    input logic log_flush_valid,
    input logic log_pft_valid,
    input logic log_lost_valid,
    input logic log_cand_valid,
    input logic log_drop_valid,
    input logic [TRAINS-1:0] log_pfc_valid
);

  localparam int QUEUE_DEPTH = 8;
  localparam int EVENTS = 4;
  localparam int MOST_DROPPED = QUEUE_DEPTH + 3;

  // queue handshake
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) pf_take || pf_drop |-> pf_valid)
  else $error("head taken or dropped while none is offered");

  a_take_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(pf_take && pf_drop))
  else $error("head taken and dropped in one cycle");

  a_second_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) pf_second_valid |-> pf_valid)
  else $error("second entry offered without a head");

  a_nothing_offered_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pf_en |-> !pf_valid && !pf_second_valid && !pf_push_valid)
  else $error("queue offers a line while the enable is clear");

  // trigger record
  a_demand_not_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_valid |-> !trig_cand[trig_line_addr[`HL_LINE_IDX_W-1:0]])
  else $error("trigger names its own demand line as a candidate");

  // evaluation and candidates
  a_candidates_range :
  assert property (@(posedge clk) disable iff (!rst_n) cand_count <= 2'd3)
  else $error("candidate register over three lines");

  a_evaluate_alone :
  assert property (@(posedge clk) disable iff (!rst_n) evaluate |-> !cand_active && trig_full)
  else $error("evaluation beside a candidate or without a trigger");

  // queue
  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) <= QUEUE_DEPTH)
  else $error("queue holds %0d lines", queue_count);

  a_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(queue_wr - queue_rd) == queue_count[2:0])
  else $error("queue pointers disagree with the count");

  a_push_has_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_push_valid |-> int'(queue_count) < QUEUE_DEPTH && room)
  else $error("push into a full queue or without a filter entry");

  // filter
  logic duplicate;
  always_comb begin
    duplicate = 1'b0;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (valid[a] && valid[b] && lines[a] == lines[b]) duplicate = 1'b1;
      end
    end
  end

  a_filter_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("two filter entries hold one line");

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take))
  else $error("insertion takes more than one filter entry");

  a_prefetch_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (take & valid & prefetch) == '0)
  else $error("insertion replaces a prefetch entry");

  a_pending_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (take & invalidate) == '0)
  else $error("insertion takes an entry with a pending update");

  a_invalidate_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (invalidate & ~valid) == '0)
  else $error("F2 removes an entry that is not valid");

  logic match_many;
  always_comb begin
    match_many = 1'b0;
    for (int e = 0; e < EVENTS; e++) begin
      if (!$onehot0(f1_match[e])) match_many = 1'b1;
    end
  end

  a_match_one :
  assert property (@(posedge clk) disable iff (!rst_n) !match_many)
  else $error("one event matches several filter entries");

  // enable and clock gate
  a_disabled_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pf_en && !pf_en_reg |-> !trig_full && cand_count == 2'd0 && queue_count == 4'd0 && valid == '0)
  else $error("work held while the prefetcher is disabled");

  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pf_en && !pf_en_reg |-> !log_pft_valid && !log_cand_valid && log_pfc_valid == '0)
  else $error("record written while the prefetcher is disabled");

  // the bank counts and logs these outputs on the free clock
  a_gate_closed_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !active |-> ev_pf_dropped == '0 && !busy && !pf_valid && !pf_push_valid && !log_load_valid
      && !log_flush_valid && !log_pft_valid && !log_lost_valid && !log_cand_valid
      && !log_drop_valid && log_pfc_valid == '0)
  else $error("output of hl_pf not zero while its clock is stopped");

  c_insert_beside_invalidate :
  cover property (@(posedge clk) disable iff (!rst_n) take != '0 && invalidate != '0);

  c_insert_matched :
  cover property (@(posedge clk) disable iff (!rst_n) (take & f1_match[0]) != '0);

  c_shadow_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) (take & valid) != '0);

  a_dropped_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ev_pf_dropped) <= MOST_DROPPED)
  else $error("%0d lines dropped in one cycle", ev_pf_dropped);

endmodule

bind hl_pf hl_pf_chk #(
    .INDEX_W(INDEX_W),
    .DROP_W (DROP_W),
    .TRAINS (TRAINS)
) u_hl_pf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pf_en(pf_en),
    .pf_en_reg(pf_en_reg),
    .active(active),
    .trig_valid(trig_valid),
    .trig_line_addr(trig_line_addr),
    .trig_cand(trig_cand),
    .pf_valid(pf_valid),
    .pf_second_valid(pf_second_valid),
    .pf_push_valid(pf_push_valid),
    .pf_take(pf_take),
    .pf_drop(pf_drop),
    .ev_pf_dropped(ev_pf_dropped),
    .busy(busy),
    .evaluate(evaluate),
    .cand_count(cand_count_reg),
    .cand_active(cand_active),
    .trig_full(trig_full_reg),
    .queue_count(queue_count_reg),
    .queue_rd(queue_rd_reg),
    .queue_wr(queue_wr_reg),
    .valid(u_filter.valid_reg),
    .prefetch(u_filter.prefetch_reg),
    .lines(u_filter.line_reg),
    .take(u_filter.take),
    .invalidate(u_filter.invalidate),
    .room(u_filter.room),
    .f1_match(u_filter.f1_match),
    .log_load_valid(log_load_valid),
    .log_flush_valid(log_flush_valid),
    .log_pft_valid(log_pft_valid),
    .log_lost_valid(log_lost_valid),
    .log_cand_valid(log_cand_valid),
    .log_drop_valid(log_drop_valid),
    .log_pfc_valid(log_pfc_valid)
);
