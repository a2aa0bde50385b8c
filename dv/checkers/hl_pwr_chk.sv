`include "hl_defs.vh"

module hl_pwr_chk #(
    parameter NUM_SETS = 1024,
    parameter COUNT_W = 13,
    parameter MACRO_COUNT_W = 15,
    parameter EPOCH_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] comp_mode,
    input logic duel_valid,
    input logic duel_hit,
    input logic duel_write,
    input logic [`HL_HIT_MACROS_W-1:0] duel_macros,
    input logic duel_compress,
    input logic duel_log_valid,

    input logic leader_c,
    input logic leader_n,
    input logic comp,
    input logic dueling,
    input logic epoch_done,
    input logic [EPOCH_W-1:0] epoch,
    input logic [COUNT_W-1:0] miss_c,
    input logic [COUNT_W-1:0] miss_n,
    input logic [COUNT_W-1:0] hit_c,
    input logic [COUNT_W-1:0] hit_n,
    input logic [MACRO_COUNT_W-1:0] macro_c,
    input logic [MACRO_COUNT_W-1:0] macro_n,
    input logic stage1_valid,
    input logic multiply_busy,
    input logic decide_valid
);

  localparam int EPOCH = 4096;
  localparam int MAX_SETS = 1024;

  // sizes the leader rule and the counters are built for
  initial begin
    if (NUM_SETS < 2 || NUM_SETS > MAX_SETS || (NUM_SETS & (NUM_SETS - 1)) != 0)
      $error("set dueling needs a power of two from 2 to %0d sets, not %0d", MAX_SETS, NUM_SETS);
    if (EPOCH_W != $clog2(
            EPOCH
        ) || COUNT_W < $clog2(
            EPOCH + 1
        ) || MACRO_COUNT_W < $clog2(
            4 * EPOCH + 1
        ))
      $error("dueling counters too narrow for an epoch of %0d requests", EPOCH);
  end

  // request inputs
  a_read_hit_macros :
  assert property (@(posedge clk) disable iff (!rst_n)
    duel_valid && duel_hit && !duel_write |-> duel_macros inside {3'd0, 3'd1, 3'd2, 3'd4})
  else $error("read hit enables %0d data macros", duel_macros);

  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(duel_valid))
  else $error("request valid unknown");

  a_known_kind :
  assert property (@(posedge clk) disable iff (!rst_n) duel_valid |-> !$isunknown(
      {duel_hit, duel_write}
  ))
  else $error("request hit or write unknown");

  // leaders and choice
  a_leaders_disjoint :
  assert property (@(posedge clk) !$isunknown({leader_c, leader_n}) |-> !(leader_c && leader_n))
  else $error("set is a leader of both groups");

  a_mode_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_mode inside {2'd1, 2'd3} |-> !duel_compress)
  else $error("miss compresses while COMP_MODE is off");

  a_mode_on :
  assert property (@(posedge clk) disable iff (!rst_n) comp_mode == 2'd2 |-> duel_compress)
  else $error("miss stays uncompressed while COMP_MODE is on");

  a_leader_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_mode == 2'd0 && (leader_c || leader_n) |-> duel_compress == leader_c)
  else $error("leader set does not follow its group");

  a_follower_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_mode == 2'd0 && !leader_c && !leader_n |-> duel_compress == comp)
  else $error("follower set does not follow the dueling state");

  // counters
  a_counters_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dueling |=> epoch == '0 && miss_c == '0 && miss_n == '0 && hit_c == '0
      && hit_n == '0 && macro_c == '0 && macro_n == '0)
  else $error("dueling counters kept while COMP_MODE forces the choice");

  a_counts_within_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(miss_c) + int'(miss_n) + int'(hit_c) + int'(hit_n) <= int'(epoch))
  else $error("leader counts exceed the requests of the epoch");

  a_macros_per_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(macro_c) <= 4 * int'(hit_c) && int'(macro_n) <= 4 * int'(hit_n))
  else $error("more than 4 macros counted per read hit");

  // decision pipeline
  a_one_decision_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_done |-> !(stage1_valid || multiply_busy || decide_valid || duel_log_valid))
  else $error("epoch completes while a decision is in flight");

  a_log_delay :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_done |-> ##16 duel_log_valid)
  else $error("decision not reported 16 cycles after its epoch completed");

  a_comp_after_log :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && comp != $past(
      comp
  ) |-> $past(
      duel_log_valid
  ))
  else $error("dueling state changed without a decision");

  a_comp_reset :
  assert property (@(posedge clk) !rst_n |=> comp)
  else $error("dueling state not set by reset");

endmodule

bind hl_pwr_duel hl_pwr_chk #(
    .NUM_SETS(NUM_SETS),
    .COUNT_W(COUNT_W),
    .MACRO_COUNT_W(MACRO_COUNT_W),
    .EPOCH_W(EPOCH_W)
) u_hl_pwr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .comp_mode(comp_mode),
    .duel_valid(duel_valid),
    .duel_hit(duel_hit),
    .duel_write(duel_write),
    .duel_macros(duel_macros),
    .duel_compress(duel_compress),
    .duel_log_valid(duel_log_valid),
    .leader_c(leader_c),
    .leader_n(leader_n),
    .comp(comp_reg),
    .dueling(dueling_reg),
    .epoch_done(epoch_done),
    .epoch(epoch_reg),
    .miss_c(miss_c_reg),
    .miss_n(miss_n_reg),
    .hit_c(hit_c_reg),
    .hit_n(hit_n_reg),
    .macro_c(macro_c_reg),
    .macro_n(macro_n_reg),
    .stage1_valid(stage1_valid_reg),
    .multiply_busy(multiply_busy_reg),
    .decide_valid(decide_valid_reg)
);
