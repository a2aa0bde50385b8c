`include "hl_defs.vh"

module hl_port_order_chk #(
    parameter ROB_LINES = 64,
    parameter WR_LINES = 16,
    parameter QOS_WAIT_LIMIT = 32
) (
    input logic clk,
    input logic rst_n,

    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic [`HL_S_ID_W-1:0] s_axi_arid,
    input logic [7:0] s_axi_arlen,
    input logic [`HL_QOS_W-1:0] s_axi_arqos,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic [`HL_S_ID_W-1:0] s_axi_rid,
    input logic s_axi_rlast,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic [`HL_S_ID_W-1:0] s_axi_awid,
    input logic [7:0] s_axi_awlen,
    input logic [`HL_QOS_W-1:0] s_axi_awqos,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [`HL_S_ID_W-1:0] s_axi_bid,

    input logic pick_read,
    input logic pick_write,
    input logic [`HL_IDX_W-2:0] rob_free_line,
    input logic [`HL_IDX_W-2:0] write_entry,
    input logic rsp_valid,
    input logic [`HL_IDX_W-1:0] rsp_index
);

  localparam IDS = 1 << `HL_S_ID_W;
  localparam INDEXES = 1 << `HL_IDX_W;
  localparam LINE_BEATS = 64;

  typedef struct {
    int beats;
    longint start;
    bit timed;
  } burst_t;

  burst_t reads[IDS][$];
  burst_t writes[IDS][$];
  int read_beat[IDS];
  longint cycle;

  // line requests from their push into a bank queue to their answer
  bit open_line[INDEXES];
  longint push_cycle[INDEXES];
  int open_count;

  // The response bound of the interface holds for bursts accepted while R and B were ready and
  // W was valid whenever beats were due, since the port was last idle. It is checked with the
  // largest burst and answer time seen since then, and with the mixed-AxQOS bound once two
  // AxQOS values have met in that time.
  bit timing;
  int outstanding;
  int w_due;
  bit qos_set;
  bit qos_mixed;
  logic [`HL_QOS_W-1:0] period_qos;
  int period_beats;
  int period_answer;
  int checked_reads;
  int checked_writes;
  int checked_mixed;
  real worst_fraction;

  // The same bounds with L as the number the interface derives from the parameters and the
  // memory terms. They leave out the cycles of poison, scrub and maintenance operations, so a
  // burst or line whose wait met one of those at any bank is not checked against them.
  int period_outside;
  bit line_armed[INDEXES];
  int line_outside[INDEXES];
  int checked_lines;
  int skipped_lines;
  int skipped_bursts;
  int worst_line;
  longint worst_line_limit;
  real worst_numeric;
  longint worst_numeric_taken;
  longint worst_numeric_limit;

  // largest fraction of the bound under one AxQOS (0) and under mixed AxQOS (1)
  real worst_share[2];
  longint worst_taken[2];
  longint worst_limit[2];
  int worst_answer[2];
  int worst_beats[2];
  bit worst_write[2];

  function automatic int answer_time();
    int most;
    most = period_answer;
    for (int i = 0; i < INDEXES; i++)
    if (open_line[i] && int'(cycle - push_cycle[i]) > most) most = int'(cycle - push_cycle[i]);
    return most;
  endfunction

  function automatic longint read_limit(int beats, int answer, bit mixed);
    longint line_beats;
    longint split_step;
    line_beats = beats < LINE_BEATS ? beats : LINE_BEATS;
    if (mixed) split_step = (QOS_WAIT_LIMIT + 2) * answer + line_beats + QOS_WAIT_LIMIT + 1;
    else split_step = 2 * answer + line_beats + 2;
    return 4 * line_beats * split_step + answer +
        line_beats * (ROB_LINES * (ROB_LINES + 1) / 2 + 1) + 1;
  endfunction

  function automatic longint write_limit(int beats, int answer, bit mixed);
    longint line_beats;
    longint place_turns;
    line_beats  = beats < LINE_BEATS ? beats : LINE_BEATS;
    place_turns = mixed ? QOS_WAIT_LIMIT + 1 : 1;
    return 4 * beats + 4 * line_beats * (place_turns + 1) * (answer + 1) +
        5 * WR_LINES * place_turns * (answer + 1) + 5 * answer + WR_LINES * (WR_LINES + 1) / 2 + 9;
  endfunction

  function automatic void note_worst(longint taken, longint limit, bit write);
    real share;
    share = real'(taken) / real'(limit);
    if (share > worst_fraction) worst_fraction = share;
    if (share > worst_share[qos_mixed]) begin
      worst_share[qos_mixed]  = share;
      worst_taken[qos_mixed]  = taken;
      worst_limit[qos_mixed]  = limit;
      worst_answer[qos_mixed] = answer_time();
      worst_beats[qos_mixed]  = period_beats;
      worst_write[qos_mixed]  = write;
    end
  endfunction

  wire ar_fire = s_axi_arvalid && s_axi_arready;
  wire aw_fire = s_axi_awvalid && s_axi_awready;
  wire w_fire = s_axi_wvalid && s_axi_wready;
  wire r_fire = s_axi_rvalid && s_axi_rready;
  wire b_fire = s_axi_bvalid && s_axi_bready;
  wire [`HL_IDX_W-1:0] push_index = pick_write ? {1'b1, write_entry} : {1'b0, rob_free_line};
  wire calm = s_axi_rready && s_axi_bready && (w_due == 0 || s_axi_wvalid);

  wire numeric_armed = hl_oplog_pkg::outside_ops == period_outside;

  logic r_spare;
  logic r_order;
  logic b_spare;
  logic r_timed;
  logic b_timed;
  longint r_taken;
  longint b_taken;
  longint r_limit;
  longint b_limit;
  longint answer_limit;
  longint r_numeric;
  longint b_numeric;
  logic line_answered;
  logic line_late;

  always_comb begin
    r_spare = r_fire && reads[s_axi_rid].size() == 0;
    b_spare = b_fire && writes[s_axi_bid].size() == 0;
    r_order = 1'b1;
    r_timed = 1'b0;
    b_timed = 1'b0;
    r_taken = 0;
    b_taken = 0;
    r_limit = 0;
    b_limit = 0;
    if (r_fire && !r_spare) begin
      r_order = s_axi_rlast == (read_beat[s_axi_rid] + 1 == reads[s_axi_rid][0].beats);
      r_timed = s_axi_rlast && reads[s_axi_rid][0].timed && timing && calm;
      r_taken = cycle - reads[s_axi_rid][0].start;
    end
    if (b_fire && !b_spare) begin
      b_timed = writes[s_axi_bid][0].timed && timing && calm;
      b_taken = cycle - writes[s_axi_bid][0].start;
    end
    r_numeric = 0;
    b_numeric = 0;
    answer_limit = 0;
    if (r_timed || b_timed) begin
      r_limit = read_limit(period_beats, answer_time(), qos_mixed);
      b_limit = write_limit(period_beats, answer_time(), qos_mixed);
    end
    line_answered = rsp_valid && open_line[rsp_index] && line_armed[rsp_index] &&
        hl_oplog_pkg::outside_ops == line_outside[rsp_index];
    if (((r_timed || b_timed) && numeric_armed) || line_answered)
      answer_limit = hl_oplog_pkg::answer_limit();
    if ((r_timed || b_timed) && numeric_armed) begin
      r_numeric = read_limit(period_beats, int'(answer_limit), qos_mixed);
      b_numeric = write_limit(period_beats, int'(answer_limit), qos_mixed);
    end
    line_late = line_answered && cycle - push_cycle[rsp_index] > answer_limit;
  end

  function automatic void note_numeric(longint taken, longint limit);
    if (real'(taken) / real'(limit) > worst_numeric) begin
      worst_numeric = real'(taken) / real'(limit);
      worst_numeric_taken = taken;
      worst_numeric_limit = limit;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        reads[i].delete();
        writes[i].delete();
        read_beat[i] = 0;
      end
      for (int i = 0; i < INDEXES; i++) open_line[i] = 1'b0;
      open_count = 0;
      outstanding = 0;
      w_due = 0;
      timing = 1'b0;
    end else begin
      // bound counts
      if (r_timed) begin
        checked_reads++;
        if (qos_mixed) checked_mixed++;
        note_worst(r_taken, r_limit, 1'b0);
      end
      if (b_timed) begin
        checked_writes++;
        if (qos_mixed) checked_mixed++;
        note_worst(b_taken, b_limit, 1'b1);
      end

      if (r_timed && numeric_armed) note_numeric(r_taken, r_numeric);
      if (b_timed && numeric_armed) note_numeric(b_taken, b_numeric);
      if ((r_timed || b_timed) && !numeric_armed) skipped_bursts++;

      // line requests
      if (rsp_valid && open_line[rsp_index]) begin
        if (line_answered) begin
          checked_lines++;
          if (int'(cycle - push_cycle[rsp_index]) > worst_line) begin
            worst_line = int'(cycle - push_cycle[rsp_index]);
            worst_line_limit = answer_limit;
          end
        end else begin
          skipped_lines++;
        end
        open_line[rsp_index] = 1'b0;
        open_count--;
        if (int'(cycle - push_cycle[rsp_index]) > period_answer)
          period_answer = int'(cycle - push_cycle[rsp_index]);
      end
      if (pick_read || pick_write) begin
        open_line[push_index] = 1'b1;
        push_cycle[push_index] = cycle;
        line_armed[push_index] = calm;
        line_outside[push_index] = hl_oplog_pkg::outside_ops;
        open_count++;
      end
      if (!calm) for (int i = 0; i < INDEXES; i++) line_armed[i] = 1'b0;

      // bursts
      if (r_fire && !r_spare) begin
        if (s_axi_rlast) begin
          void'(reads[s_axi_rid].pop_front());
          read_beat[s_axi_rid] = 0;
          outstanding--;
        end else begin
          read_beat[s_axi_rid]++;
        end
      end
      if (b_fire && !b_spare) begin
        void'(writes[s_axi_bid].pop_front());
        outstanding--;
      end
      if (w_fire) w_due--;

      // a new period starts whenever the port is idle and calm
      if (outstanding == 0 && open_count == 0 && calm) begin
        timing = 1'b1;
        qos_set = 1'b0;
        qos_mixed = 1'b0;
        period_beats = 0;
        period_answer = 0;
        period_outside = hl_oplog_pkg::outside_ops;
      end
      if (!calm) timing = 1'b0;
      if (ar_fire) begin
        if (qos_set && s_axi_arqos != period_qos) qos_mixed = 1'b1;
        qos_set = 1'b1;
        period_qos = s_axi_arqos;
        if (int'(s_axi_arlen) + 1 > period_beats) period_beats = int'(s_axi_arlen) + 1;
        reads[s_axi_arid].push_back('{int'(s_axi_arlen) + 1, cycle, timing});
        outstanding++;
      end
      if (aw_fire) begin
        if (qos_set && s_axi_awqos != period_qos) qos_mixed = 1'b1;
        qos_set = 1'b1;
        period_qos = s_axi_awqos;
        if (int'(s_axi_awlen) + 1 > period_beats) period_beats = int'(s_axi_awlen) + 1;
        writes[s_axi_awid].push_back('{int'(s_axi_awlen) + 1, cycle, timing});
        outstanding++;
        w_due += int'(s_axi_awlen) + 1;
      end
    end
    cycle <= cycle + 1;
  end

  initial begin
    cycle = 0;
    checked_reads = 0;
    checked_writes = 0;
    checked_mixed = 0;
    worst_fraction = 0.0;
    period_outside = 0;
    checked_lines = 0;
    skipped_lines = 0;
    skipped_bursts = 0;
    worst_line = 0;
    worst_line_limit = 0;
    worst_numeric = 0.0;
    worst_numeric_taken = 0;
    worst_numeric_limit = 0;
    for (int mixed = 0; mixed < 2; mixed++) begin
      worst_share[mixed]  = 0.0;
      worst_taken[mixed]  = 0;
      worst_limit[mixed]  = 0;
      worst_answer[mixed] = 0;
      worst_beats[mixed]  = 0;
      worst_write[mixed]  = 1'b0;
    end
  end

  final begin
    $display("response bound %m: %0d read and %0d write bursts checked, %0d of them mixed",
             checked_reads, checked_writes, checked_mixed);
    $display("response bound %m: at most %.3f of the bound", worst_fraction);
    for (int mixed = 0; mixed < 2; mixed++)
    if (worst_limit[mixed] > 0)
      $display(
          "response bound %m: worst %s %0d cycles of %0d, L %0d, P %0d, %s AxQOS",
          worst_write[mixed] ? "write" : "read",
          worst_taken[mixed],
          worst_limit[mixed],
          worst_answer[mixed],
          worst_beats[mixed],
          mixed ? "mixed" : "one"
      );
    $display(
        "answer bound %m: %0d line requests checked, %0d left out, worst %0d cycles of %0d (M %0d, V %0d)",
        checked_lines, skipped_lines, worst_line, worst_line_limit, hl_oplog_pkg::memory_term(),
        hl_oplog_pkg::victim_term());
    $display(
        "response bound %m: with the stated L at most %.6f of the bound, worst %0d cycles of %0d, %0d bursts left out",
        worst_numeric, worst_numeric_taken, worst_numeric_limit, skipped_bursts);
  end

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) !r_spare)
  else $error("R beat with no read burst of its ID outstanding");

  a_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) r_order)
  else $error("RLAST does not end the oldest read burst of its ID");

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) !b_spare)
  else $error("B with no write burst of its ID outstanding");

  a_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_timed && r_taken > r_limit) &&
                   !(b_timed && b_taken > b_limit))
  else $error("burst answered later than the response bound");

  a_response_bound_stated :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_timed && numeric_armed &&
                   r_taken > r_numeric) && !(b_timed && numeric_armed && b_taken > b_numeric))
  else $error("burst answered later than the response bound with the stated L");

  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !line_late)
  else
    $error(
        "line request answered %0d cycles after its push, stated L %0d",
        cycle - push_cycle[rsp_index],
        answer_limit
    );

endmodule

bind hl_port hl_port_order_chk #(
    .ROB_LINES(ROB_LINES),
    .WR_LINES(WR_LINES),
    .QOS_WAIT_LIMIT(QOS_WAIT_LIMIT)
) u_port_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_arid(s_axi_arid),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arqos(s_axi_arqos),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awid(s_axi_awid),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awqos(s_axi_awqos),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_bid(s_axi_bid),
    .pick_read(pick_read),
    .pick_write(pick_write),
    .rob_free_line(rob_free_line),
    .write_entry(write_entry),
    .rsp_valid(rsp_valid),
    .rsp_index(rsp_index)
);
