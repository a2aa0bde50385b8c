`include "hl_defs.vh"

module hl_tag_chk #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter SET_W = $clog2(NUM_SETS),
    parameter TAG_W = 30 - SET_W,
    parameter ENTRY_W = TAG_W + `HL_CLASS_W + `HL_LINE_STATE_W,
    parameter WQ_DEPTH = 4,
    parameter WQ_CNT_W = $clog2(WQ_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic adm_valid,
    input logic valid1,
    input logic valid4,
    input logic valid5,
    input logic log_valid,
    input logic [1:0] half_read,
    input logic [1:0] half_write,
    input logic [1:0] half_push,
    input logic [WQ_CNT_W-1:0] wq_count_even,
    input logic [WQ_CNT_W-1:0] wq_count_odd,
    input logic [NUM_WAYS-1:0] unc4,
    input logic [NUM_WAYS*ENTRY_W-1:0] state_after,
    input logic dop_a_reg,
    input logic dop_b_reg,
    input logic queue_overflow,
    input logic fill_done_valid,
    input logic [`HL_LINES_PER_SB-1:0] log_victim_dirty,
    input logic vic_alloc_valid,
    input logic [2:0] vic_alloc_count,
    input logic [`HL_OP_W-1:0] log_op
);

  localparam LINES = `HL_LINES_PER_SB;
  localparam LS_LO = TAG_W + `HL_CLASS_W;

  function automatic logic field(input int way, input int line, input int bit_index);
    return state_after[way*ENTRY_W+LS_LO+line*`HL_LSTATE_W+bit_index];
  endfunction

  function automatic int slot_of(input int way, input int line);
    return int'(state_after[way*ENTRY_W+LS_LO+line*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W]);
  endfunction

  function automatic logic resident(input int way, input int line);
    return field(way, line, `HL_LSTATE_VALID) || field(way, line, `HL_LSTATE_ZERO);
  endfunction

  // set state after each decision, zero lines included
  function automatic logic lines_resident_once();
    for (int a = 0; a < NUM_WAYS; a++) begin
      for (int b = a + 1; b < NUM_WAYS; b++) begin
        if (!unc4[a] && !unc4[b]
            && state_after[a*ENTRY_W+:TAG_W] == state_after[b*ENTRY_W+:TAG_W]) begin
          for (int l = 0; l < LINES; l++) begin
            if (resident(a, l) && resident(b, l)) return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic ways_fit();
    for (int w = 0; w < NUM_WAYS; w++) begin
      logic [`HL_CLASS_W-1:0] class_code;
      logic [3:0] used;
      int bytes;
      int slots;
      class_code = state_after[w*ENTRY_W+TAG_W+:`HL_CLASS_W];
      used = 4'b0000;
      bytes = 0;
      slots = class_code == `HL_CLASS_64 ? 1 : class_code == `HL_CLASS_32 ? 2
          : class_code == `HL_CLASS_16 ? 4 : 0;
      if (!unc4[w]) begin
        for (int l = 0; l < LINES; l++) begin
          if (field(w, l, `HL_LSTATE_VALID) && field(w, l, `HL_LSTATE_ZERO)) return 1'b0;
          if (field(w, l, `HL_LSTATE_VALID)) begin
            int slot;
            slot = slot_of(w, l);
            if (slot >= slots || used[slot]) return 1'b0;
            used[slot] = 1'b1;
            bytes = bytes + 64 / slots;
          end
        end
        if (bytes > 64) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic resident_once;
  logic fit;
  always_comb begin
    resident_once = lines_resident_once();
    fit = ways_fit();
  end

  a_resident_once :
  assert property (@(posedge clk) disable iff (!rst_n) valid4 |-> resident_once);

  a_ways_fit :
  assert property (@(posedge clk) disable iff (!rst_n) valid4 |-> fit);

  // every admitted operation leaves the decision once, five cycles later
  a_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> ##5 log_valid);

  a_leaves_once :
  assert property (@(posedge clk) disable iff (!rst_n) log_valid |-> valid5);

  int in_flight;
  always_ff @(posedge clk) begin
    if (!rst_n) in_flight <= 0;
    else in_flight <= in_flight + int'(adm_valid) - int'(log_valid);
  end

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight >= 0 && in_flight <= 5);

  // each half RAM is read or written, never both
  a_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) (half_read & half_write) == 2'b00);

  a_read_half :
  assert property (@(posedge clk) disable iff (!rst_n) valid1 |-> $onehot(half_read));

  // a write is queued only where there is room
  a_write_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(half_push[0] && wq_count_even == WQ_DEPTH) && !(half_push[1] && wq_count_odd == WQ_DEPTH));

  a_dop_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow);

  // one victim address for every dirty line a fill evicts
  a_victim_addresses :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid && log_op == `HL_OP_FILL |->
      (vic_alloc_valid ? int'(vic_alloc_count) : 0) == $countones(
      log_victim_dirty
  ));

  a_victim_with_fill :
  assert property (@(posedge clk) disable iff (!rst_n) dop_a_reg |-> fill_done_valid);

  a_victims_read_with_fill :
  assert property (@(posedge clk) disable iff (!rst_n) vic_alloc_valid |-> dop_a_reg);

endmodule

bind hl_tag hl_tag_chk #(
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .WQ_DEPTH(WQ_DEPTH)
) u_tag_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adm_valid(adm_valid),
    .valid1(valid_reg[1]),
    .valid4(valid_reg[4]),
    .valid5(valid_reg[5]),
    .log_valid(log_valid),
    .half_read(half_read),
    .half_write(half_write),
    .half_push(half_push),
    .wq_count_even(wq_count_reg[0]),
    .wq_count_odd(wq_count_reg[1]),
    .unc4(unc4),
    .state_after(n_wr_entry),
    .dop_a_reg(dop_a_reg),
    .dop_b_reg(dop_b_reg),
    .queue_overflow(queue_overflow),
    .fill_done_valid(fill_done_valid),
    .log_victim_dirty(log_victim_dirty),
    .vic_alloc_valid(vic_alloc_valid),
    .vic_alloc_count(vic_alloc_count),
    .log_op(log_op)
);
