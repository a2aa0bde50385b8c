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
    input logic [$clog2(NUM_WAYS)-1:0] dop_a_way,
    input logic [$clog2(NUM_WAYS)-1:0] dop_b_way,
    input logic queue_overflow,
    input logic fill_done_valid,
    input logic [`HL_LINES_PER_SB-1:0] log_victim_dirty,
    input logic vic_alloc_valid,
    input logic [2:0] vic_alloc_count,
    input logic [`HL_OP_W-1:0] log_op,
    input logic [NUM_WAYS-1:0] way_off,
    input logic [NUM_WAYS-1:0] wr_ways5,
    input logic [`HL_OP_W-1:0] kind4,
    input logic [3:0] mnt4,
    input logic [$clog2(NUM_WAYS)-1:0] way4,
    input logic [`HL_LINE_ADDR_W-1:0] line4,
    input logic repeat4,
    input logic mnt_done,
    input logic [2:0] log_mnt,
    input logic [`HL_LINES_PER_SB-1:0] log_wb,
    input logic [`HL_RESULT_W-1:0] log_result,
    input logic [3:0] log_way,
    input logic [`HL_MASK_W-1:0] wmask5,
    input logic extract5,
    input logic dw_valid,

    // fill way
    input logic fadm_valid,
    input logic [SET_W-1:0] adm_set,
    input logic [SET_W-1:0] fadm_set,
    input logic [5:1] fill_valid,
    input logic fill_log_valid,
    input logic [NUM_WAYS-1:0] fill_unc4,
    input logic [NUM_WAYS*ENTRY_W-1:0] fill_state_after,
    input logic [NUM_WAYS-1:0] fill_wr_ways5,
    input logic fill_dop_a,
    input logic fill_dop_b,
    input logic [$clog2(NUM_WAYS)-1:0] fill_dop_a_way,
    input logic [$clog2(NUM_WAYS)-1:0] fill_dop_b_way,
    input logic fill_vic_valid,
    input logic [2:0] fill_vic_count,
    input logic [`HL_LINES_PER_SB-1:0] fill_log_victim_dirty
);

  localparam LINES = `HL_LINES_PER_SB;
  localparam LS_LO = TAG_W + `HL_CLASS_W;

  function automatic logic field_of(input logic [NUM_WAYS*ENTRY_W-1:0] state, input int way,
                                     input int line, input int bit_index);
    return state[way*ENTRY_W+LS_LO+line*`HL_LSTATE_W+bit_index];
  endfunction

  function automatic logic field(input int way, input int line, input int bit_index);
    return field_of(state_after, way, line, bit_index);
  endfunction

  function automatic logic resident_of(input logic [NUM_WAYS*ENTRY_W-1:0] state, input int way,
                                       input int line);
    return field_of(state, way, line, `HL_LSTATE_VALID) || field_of(state, way, line, `HL_LSTATE_ZERO);
  endfunction

  function automatic logic resident(input int way, input int line);
    return resident_of(state_after, way, line);
  endfunction

  // set state after each decision of either way, zero lines included
  function automatic logic lines_resident_once(input logic [NUM_WAYS*ENTRY_W-1:0] state,
                                               input logic [NUM_WAYS-1:0] unc);
    for (int a = 0; a < NUM_WAYS; a++) begin
      for (int b = a + 1; b < NUM_WAYS; b++) begin
        if (!unc[a] && !unc[b] && state[a*ENTRY_W+:TAG_W] == state[b*ENTRY_W+:TAG_W]) begin
          for (int l = 0; l < LINES; l++) begin
            if (resident_of(state, a, l) && resident_of(state, b, l)) return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic ways_fit(input logic [NUM_WAYS*ENTRY_W-1:0] state,
                                    input logic [NUM_WAYS-1:0] unc);
    for (int w = 0; w < NUM_WAYS; w++) begin
      logic [`HL_CLASS_W-1:0] class_code;
      logic [3:0] used;
      int bytes;
      int slots;
      class_code = state[w*ENTRY_W+TAG_W+:`HL_CLASS_W];
      used = 4'b0000;
      bytes = 0;
      slots = class_code == `HL_CLASS_64 ? 1 : class_code == `HL_CLASS_32 ? 2
          : class_code == `HL_CLASS_16 ? 4 : 0;
      if (!unc[w]) begin
        for (int l = 0; l < LINES; l++) begin
          if (field_of(state, w, l, `HL_LSTATE_VALID) && field_of(state, w, l, `HL_LSTATE_ZERO))
            return 1'b0;
          if (field_of(state, w, l, `HL_LSTATE_VALID)) begin
            int slot;
            slot = int'(state[w*ENTRY_W+LS_LO+l*`HL_LSTATE_W+`HL_LSTATE_SLOT+:`HL_SLOT_W]);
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
  logic fill_resident_once;
  logic fill_fit;
  always_comb begin
    resident_once = lines_resident_once(state_after, unc4);
    fit = ways_fit(state_after, unc4);
    fill_resident_once = lines_resident_once(fill_state_after, fill_unc4);
    fill_fit = ways_fit(fill_state_after, fill_unc4);
  end

  a_resident_once :
  assert property (@(posedge clk) disable iff (!rst_n) valid4 |-> resident_once);

  a_ways_fit :
  assert property (@(posedge clk) disable iff (!rst_n) valid4 |-> fit);

  a_fill_resident_once :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid[4] |-> fill_resident_once);

  a_fill_ways_fit :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid[4] |-> fill_fit);

  // the two ways admit together only on sets of different parity
  a_fill_way_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      fadm_valid && adm_valid |-> fadm_set[0] != adm_set[0]);

  a_fill_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) fadm_valid |-> ##5 fill_log_valid);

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

  // one lookup per way, on different halves
  a_read_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(half_read) == int'(valid1) + int'(fill_valid[1]));

  // each half RAM is read or written, never both
  a_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) (half_read & half_write) == 2'b00);


  // a write is queued only where there is room
  a_write_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(half_push[0] && wq_count_even == WQ_DEPTH) && !(half_push[1] && wq_count_odd == WQ_DEPTH));

  a_write_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wq_count_even <= WQ_DEPTH && wq_count_odd <= WQ_DEPTH);

  a_dop_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow);

  // one victim address for every dirty line a fill evicts
  a_victim_addresses :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid && log_op == `HL_OP_FILL |->
      (vic_alloc_valid ? int'(vic_alloc_count) : 0) == $countones(
      log_victim_dirty
  ));

  a_fill_victim_addresses :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_log_valid |-> (fill_vic_valid ? int'(fill_vic_count) : 0) == $countones(
      fill_log_victim_dirty
  ));

  a_victim_with_fill :
  assert property (@(posedge clk) disable iff (!rst_n) dop_a_reg |-> fill_done_valid || mnt_done);

  a_victims_read_with_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      vic_alloc_valid |-> (fill_vic_valid ? fill_dop_a : dop_a_reg));

  // victims of one way per cycle
  a_one_victim_list :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_vic_valid && (dop_a_reg || mnt_done)));

  // maintenance and way power

  logic [NUM_WAYS-1:0] off_history[1:3];
  always_ff @(posedge clk) begin
    off_history[1] <= way_off;
    off_history[2] <= off_history[1];
    off_history[3] <= off_history[2];
  end

  // ways off since the decision in cycle 5 read its set
  wire [NUM_WAYS-1:0] off_steady = way_off & off_history[3];
  wire clear5 = log_valid && log_op == `HL_OP_MAINT && log_mnt == 3'd4;
  wire maint4 = valid4 && kind4 == `HL_OP_MAINT && !mnt4[3];

  function automatic logic left_in_scope(input logic dirty_only);
    for (int w = 0; w < NUM_WAYS; w++) begin
      logic in_scope;
      in_scope = mnt4[2] ? state_after[w*ENTRY_W+:TAG_W] == line4[`HL_LINE_ADDR_W-1-:TAG_W]
          : w == int'(way4);
      for (int l = 0; l < LINES; l++) begin
        if (in_scope && resident(w, l) && (!dirty_only || field(w, l, `HL_LSTATE_DIRTY)))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic dirty_left;
  logic resident_left;
  always_comb begin
    dirty_left = left_in_scope(1'b1);
    resident_left = left_in_scope(1'b0);
  end

  a_off_way_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) !clear5 |-> (wr_ways5 & off_steady) == '0);

  // Once way_off is set, a decision touches neither the tag nor the data of an off way, so the
  // power-down drain need not wait for it. off_history[1] is way_off in the cycle of the decision.
  a_off_way_no_new_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear5 |-> (wr_ways5 & off_history[1]) == '0);

  a_off_way_no_data_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dop_a_reg && off_history[1][dop_a_way]) && !(dop_b_reg && off_history[1][dop_b_way]));

  a_off_way_no_fill_write :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_wr_ways5 & off_history[1]) == '0);

  a_off_way_no_fill_data_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fill_dop_a && off_history[1][fill_dop_a_way])
      && !(fill_dop_b && off_history[1][fill_dop_b_way]));

  a_off_way_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid && log_result == `HL_RESULT_HIT |-> !off_steady[log_way]);

  a_clean_leaves_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint4 && mnt4[0] && !repeat4 |-> !dirty_left);

  a_invalidate_leaves_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint4 && mnt4[1] && !repeat4 |-> !resident_left);

  a_maint_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_done == (log_valid && log_op == `HL_OP_MAINT));

  a_maint_victims :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid && log_op == `HL_OP_MAINT |->
      (vic_alloc_valid ? int'(vic_alloc_count) : 0) == $countones(
      log_wb
  ));

  // a full-line write hit clears its line in older records and poison operations
  wire write_hit5 = log_valid && log_op == `HL_OP_WRITE && log_result == `HL_RESULT_HIT && !extract5;

  a_full_write_clears_records :
  assert property (@(posedge clk) disable iff (!rst_n) write_hit5 && (&wmask5) |-> dw_valid);

  // a partial write hit leaves them, so a failing read still poisons the line
  a_partial_write_keeps_records :
  assert property (@(posedge clk) disable iff (!rst_n) write_hit5 && !(&wmask5) |-> !dw_valid);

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
    .log_valid(u_log.log_valid),
    .half_read(half_read),
    .half_write(half_write),
    .half_push(u_write_queue.half_push),
    .wq_count_even(u_write_queue.count_reg[0]),
    .wq_count_odd(u_write_queue.count_reg[1]),
    .unc4(unc4),
    .state_after(u_place.n_wr_entry),
    .dop_a_reg(op_dop_a),
    .dop_b_reg(op_dop_b),
    .dop_a_way(op_dop_a_data[`HL_DOP_W+SET_W+:WAY_W]),
    .dop_b_way(op_dop_b_data[`HL_DOP_W+SET_W+:WAY_W]),
    .queue_overflow(queue_overflow),
    .fill_done_valid(fill_done_valid),
    .log_victim_dirty(u_log.log_victim_dirty),
    .vic_alloc_valid(vic_alloc_valid),
    .vic_alloc_count(vic_alloc_count),
    .log_op(u_log.log_op),
    .way_off(way_off),
    .wr_ways5(op_wr_ways),
    .kind4(kind_reg[4]),
    .mnt4(mnt_reg[4]),
    .way4(way_reg[4]),
    .line4(line_reg[4]),
    .repeat4(n_mnt_repeat),
    .mnt_done(mnt_done),
    .log_mnt(u_log.log_mnt),
    .log_wb(u_log.log_wb),
    .log_result(u_log.log_result),
    .log_way(u_log.log_way),
    .wmask5(wmask_reg[5]),
    .extract5(mq_extract),
    .dw_valid(dw_valid),
    .fadm_valid(fadm_valid),
    .adm_set(adm_set),
    .fadm_set(fadm_line_addr[`HL_LINE_IDX_W+2+:SET_W]),
    .fill_valid(fill_valid),
    .fill_log_valid(u_fill_way.u_log.log_valid),
    .fill_unc4(way_unc4[NUM_WAYS+:NUM_WAYS]),
    .fill_state_after(u_fill_way.u_place.n_wr_entry),
    .fill_wr_ways5(fill_wr_ways),
    .fill_dop_a(fill_dop_a),
    .fill_dop_b(fill_dop_b),
    .fill_dop_a_way(fill_dop_a_data[`HL_DOP_W+SET_W+:WAY_W]),
    .fill_dop_b_way(fill_dop_b_data[`HL_DOP_W+SET_W+:WAY_W]),
    .fill_vic_valid(vic_alloc_valid_f),
    .fill_vic_count(vic_alloc_count_f),
    .fill_log_victim_dirty(u_fill_way.u_log.log_victim_dirty)
);
