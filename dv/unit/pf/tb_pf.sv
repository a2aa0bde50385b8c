`include "hl_defs.vh"

module tb;

  parameter RANDOM_CYCLES = 400000;

  localparam LINE_W = `HL_LINE_ADDR_W;
  localparam SB_W = LINE_W - 2;
  localparam SIG_W = `HL_SIG_W;
  localparam PORT_W = `HL_PORT_W;
  localparam LINES = `HL_LINES_PER_SB;
  localparam NUM_PORTS = `HL_NUM_PORTS;
  localparam INDEX_W = 8;
  localparam COUNTERS = 256;
  localparam CTR_W = 3;
  localparam CTR_MAX = 7;
  localparam ACC_W = 5;
  localparam ACC_MAX = 31;
  localparam ACC_LOAD = 24;
  localparam ISSUE_RESET = 4;
  localparam ENTRIES = 32;
  localparam QUEUE_DEPTH = 8;
  localparam DEGREE_W = 2;
  localparam ROOM_W = 2;
  localparam OP_KIND_W = 2;
  localparam UNUSED_W = 3;
  localparam DROP_W = 4;
  localparam ACTION_W = 2;
  localparam PFC_SLOTS = 4;
  localparam FILTER_ENTRY_W = 5;
  localparam DELTA_W = 4;
  localparam SOURCES = 4;
  localparam IDLE_LIMIT = 3;
  localparam WATCHDOG = RANDOM_CYCLES + 100000;
  localparam MAX_REPORTS = 40;
  localparam RECENT = 64;
  localparam SIG_POOL = 8;
  localparam SB_POOL = 12;

  // filter event sources
  localparam SOURCE_OP = 0;
  localparam SOURCE_FILL = 1;
  localparam SOURCE_RELEASE = 2;
  localparam SOURCE_ADMISSION = 3;

  // op-way event kinds
  localparam [OP_KIND_W-1:0] KIND_DEMAND = 2'd0;
  localparam [OP_KIND_W-1:0] KIND_NO_MSHR = 2'd1;
  localparam [OP_KIND_W-1:0] KIND_PLACED = 2'd2;
  localparam [OP_KIND_W-1:0] KIND_NOT_PLACED = 2'd3;

  // pfcand actions, in the order the record lists them
  localparam [ACTION_W-1:0] ACTION_QUEUE = 2'd0;
  localparam [ACTION_W-1:0] ACTION_SHADOW = 2'd1;
  localparam [ACTION_W-1:0] ACTION_FULL = 2'd2;
  localparam [ACTION_W-1:0] ACTION_NOFILTER = 2'd3;

  // take policies
  localparam TAKE_NONE = 0;
  localparam TAKE_ALL = 1;
  localparam TAKE_RANDOM = 2;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  int errors = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // unit under test
  reg rst_n = 1'b0;
  reg pf_en = 1'b0;
  reg [NUM_PORTS-1:0] pf_port_mask = 4'hf;
  reg [DEGREE_W-1:0] pf_degree = 2'd3;
  reg [CTR_W-1:0] pf_issue_th = 3'd4;
  reg [CTR_W-1:0] pf_room_th = 3'd2;
  reg trig_valid = 1'b0;
  reg [LINE_W-1:0] trig_line_addr = '0;
  reg [SIG_W-1:0] trig_sig = '0;
  reg [PORT_W-1:0] trig_port = '0;
  reg [LINES-1:0] trig_cand = '0;
  reg [ROOM_W-1:0] trig_room = '0;
  reg op_ev_valid = 1'b0;
  reg [OP_KIND_W-1:0] op_ev_kind = '0;
  reg [LINE_W-1:0] op_ev_line_addr = '0;
  reg fill_ev_valid = 1'b0;
  reg fill_ev_placed = 1'b0;
  reg [LINE_W-1:0] fill_ev_line_addr = '0;
  reg rel_ev_valid = 1'b0;
  reg [LINE_W-1:0] rel_ev_line_addr = '0;
  reg used_valid = 1'b0;
  reg [SIG_W-1:0] used_sig = '0;
  reg late_valid = 1'b0;
  reg [UNUSED_W-1:0] unused_count = '0;
  reg pf_take = 1'b0;
  reg pf_drop = 1'b0;

  wire pf_valid;
  wire [LINE_W-1:0] pf_line_addr;
  wire [PORT_W-1:0] pf_port;
  wire pf_second_valid;
  wire [LINE_W-1:0] pf_second_line_addr;
  wire pf_push_valid;
  wire [LINE_W-1:0] pf_push_line_addr;
  wire [DROP_W-1:0] ev_pf_dropped;
  wire busy;
  wire gate_enable;
  wire log_load_valid;
  wire [CTR_W-1:0] log_load_value;
  wire log_flush_valid;
  wire [DROP_W-1:0] log_flush_dropped;
  wire log_pft_valid;
  wire log_pft_lost;
  wire [LINE_W-1:0] log_pft_line_addr;
  wire [PORT_W-1:0] log_pft_port;
  wire [INDEX_W-1:0] log_pft_entry;
  wire [CTR_W-1:0] log_pft_value;
  wire [ACC_W-1:0] log_pft_acc;
  wire [CTR_W-1:0] log_pft_issue;
  wire [CTR_W-1:0] log_pft_roomth;
  wire [DEGREE_W-1:0] log_pft_degree;
  wire [LINES-1:0] log_pft_cand;
  wire [ROOM_W-1:0] log_pft_room;
  wire [LINES-1:0] log_pft_held;
  wire [LINES-1:0] log_pft_queue;
  wire [LINES-1:0] log_pft_shadow;
  wire log_lost_valid;
  wire [LINE_W-1:0] log_lost_line_addr;
  wire [PORT_W-1:0] log_lost_port;
  wire log_cand_valid;
  wire [LINE_W-1:0] log_cand_line_addr;
  wire [ACTION_W-1:0] log_cand_action;
  wire log_cand_slot_valid;
  wire [FILTER_ENTRY_W-1:0] log_cand_slot;
  wire log_drop_valid;
  wire [LINE_W-1:0] log_drop_line_addr;
  wire [PFC_SLOTS-1:0] log_pfc_valid;
  wire [PFC_SLOTS*INDEX_W-1:0] log_pfc_entry;
  wire [PFC_SLOTS*CTR_W-1:0] log_pfc_value;
  wire [PFC_SLOTS*DELTA_W-1:0] log_pfc_delta;

  hl_pf dut (
      .clk(clk),
      .rst_n(rst_n),
      .pf_en(pf_en),
      .pf_port_mask(pf_port_mask),
      .pf_degree(pf_degree),
      .pf_issue_th(pf_issue_th),
      .pf_room_th(pf_room_th),
      .trig_valid(trig_valid),
      .trig_line_addr(trig_line_addr),
      .trig_sig(trig_sig),
      .trig_port(trig_port),
      .trig_cand(trig_cand),
      .trig_room(trig_room),
      .op_ev_valid(op_ev_valid),
      .op_ev_kind(op_ev_kind),
      .op_ev_line_addr(op_ev_line_addr),
      .fill_ev_valid(fill_ev_valid),
      .fill_ev_placed(fill_ev_placed),
      .fill_ev_line_addr(fill_ev_line_addr),
      .rel_ev_valid(rel_ev_valid),
      .rel_ev_line_addr(rel_ev_line_addr),
      .used_valid(used_valid),
      .used_sig(used_sig),
      .late_valid(late_valid),
      .unused_count(unused_count),
      .pf_valid(pf_valid),
      .pf_line_addr(pf_line_addr),
      .pf_port(pf_port),
      .pf_second_valid(pf_second_valid),
      .pf_second_line_addr(pf_second_line_addr),
      .pf_push_valid(pf_push_valid),
      .pf_push_line_addr(pf_push_line_addr),
      .pf_take(pf_take),
      .pf_drop(pf_drop),
      .ev_pf_dropped(ev_pf_dropped),
      .busy(busy),
      .gate_enable(gate_enable),
      .log_load_valid(log_load_valid),
      .log_load_value(log_load_value),
      .log_flush_valid(log_flush_valid),
      .log_flush_dropped(log_flush_dropped),
      .log_pft_valid(log_pft_valid),
      .log_pft_lost(log_pft_lost),
      .log_pft_line_addr(log_pft_line_addr),
      .log_pft_port(log_pft_port),
      .log_pft_entry(log_pft_entry),
      .log_pft_value(log_pft_value),
      .log_pft_acc(log_pft_acc),
      .log_pft_issue(log_pft_issue),
      .log_pft_roomth(log_pft_roomth),
      .log_pft_degree(log_pft_degree),
      .log_pft_cand(log_pft_cand),
      .log_pft_room(log_pft_room),
      .log_pft_held(log_pft_held),
      .log_pft_queue(log_pft_queue),
      .log_pft_shadow(log_pft_shadow),
      .log_lost_valid(log_lost_valid),
      .log_lost_line_addr(log_lost_line_addr),
      .log_lost_port(log_lost_port),
      .log_cand_valid(log_cand_valid),
      .log_cand_line_addr(log_cand_line_addr),
      .log_cand_action(log_cand_action),
      .log_cand_slot_valid(log_cand_slot_valid),
      .log_cand_slot(log_cand_slot),
      .log_drop_valid(log_drop_valid),
      .log_drop_line_addr(log_drop_line_addr),
      .log_pfc_valid(log_pfc_valid),
      .log_pfc_entry(log_pfc_entry),
      .log_pfc_value(log_pfc_value),
      .log_pfc_delta(log_pfc_delta)
  );

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic int signature_index(logic [SIG_W-1:0] signature);
    return signature[7:0] ^ signature[15:8];
  endfunction

  function automatic int clamp(int value, int high);
    if (value < 0) return 0;
    if (value > high) return high;
    return value;
  endfunction

  // candidate order, nearest the demand line first, the higher index first at equal distance
  function automatic int order_of(int demand, int position);
    case (demand)
      0: return position + 1;
      1: return position == 0 ? 2 : (position == 1 ? 0 : 3);
      2: return position == 0 ? 3 : (position == 1 ? 1 : 0);
      default: return 2 - position;
    endcase
  endfunction

  // reference model state
  bit model_en;
  bit trig_full;
  logic [LINE_W-1:0] trig_reg_line;
  logic [SIG_W-1:0] trig_reg_sig;
  logic [PORT_W-1:0] trig_reg_port;
  logic [LINES-1:0] trig_reg_cand;
  logic [ROOM_W-1:0] trig_reg_room;

  int cand_count;
  logic [LINE_W-1:0] cand_line[3];
  logic [PORT_W-1:0] cand_port[3];
  bit cand_queue[3];
  int cand_index[3];

  int queue_count;
  logic [LINE_W-1:0] queue_line[QUEUE_DEPTH];
  logic [PORT_W-1:0] queue_port[QUEUE_DEPTH];

  bit filter_valid[ENTRIES];
  bit filter_shadow[ENTRIES];
  logic [LINE_W-1:0] filter_line[ENTRIES];
  int filter_index[ENTRIES];
  int pointer;

  int counter[COUNTERS];
  int accuracy;
  bit accuracy_pending;
  int accuracy_delta;

  bit f1_valid[SOURCES];
  logic [LINE_W-1:0] f1_line[SOURCES];
  int f1_delta[SOURCES];
  bit f1_used;
  logic [SIG_W-1:0] f1_used_sig;
  bit f2_valid[SOURCES];
  int f2_entry[SOURCES];
  int f2_index[SOURCES];
  int f2_delta[SOURCES];
  bit f2_used;
  int f2_used_index;

  bit lost_valid;
  logic [LINE_W-1:0] lost_line;
  logic [PORT_W-1:0] lost_port;

  int idle_cycles;

  // statistics
  int evaluations;
  int evaluations_all_queued;
  int evaluations_room_split;
  int evaluations_all_shadow;
  int evaluations_held;
  int evaluations_by_raise[3];
  int queued_lines;
  int shadow_lines;
  int full_drops;
  int nofilter_drops;
  int replacements;
  int lost_triggers;
  int flush_drops;
  int flushes;
  int loads;
  int admission_drops;
  int trainings;
  int saturations;
  int gate_closed_cycles;
  int same_cycle_matches;
  int replace_hazards;
  int held_released;
  int replacement_skips;
  int most_dropped;
  int shadow_without_entry[4];
  int full_without_entry[4];
  int quiet_flushes;
  int event_flushes;
  int f2_used_disables;

  function automatic void model_clear();
    trig_full   = 1'b0;
    cand_count  = 0;
    queue_count = 0;
    for (int e = 0; e < ENTRIES; e++) filter_valid[e] = 1'b0;
    pointer = 0;
    accuracy_pending = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      f1_valid[s] = 1'b0;
      f2_valid[s] = 1'b0;
    end
    f1_used = 1'b0;
    f2_used = 1'b0;
    lost_valid = 1'b0;
  endfunction

  function automatic void model_reset();
    model_clear();
    model_en = 1'b0;
    for (int i = 0; i < COUNTERS; i++) counter[i] = ISSUE_RESET;
    accuracy = ACC_LOAD;
    idle_cycles = 0;
  endfunction

  function automatic bit model_work();
    bit work;
    work = trig_full || cand_count != 0 || queue_count != 0 || accuracy_pending || lost_valid ||
        f1_used || f2_used;
    for (int s = 0; s < SOURCES; s++)
    work = work || f1_valid[s] || (f2_valid[s] && f2_entry[s] >= 0);
    return work;
  endfunction

  function automatic string work_text();
    string text;
    text = "";
    if (trig_full) text = {text, " trigger"};
    if (cand_count != 0) text = {text, $sformatf(" %0d candidates", cand_count)};
    if (queue_count != 0) text = {text, $sformatf(" %0d queued", queue_count)};
    if (accuracy_pending) text = {text, " accuracy event"};
    if (lost_valid) text = {text, " lost trigger"};
    if (f1_used) text = {text, " used event in F1"};
    if (f2_used) text = {text, " used event in F2"};
    for (int s = 0; s < SOURCES; s++) begin
      if (f1_valid[s]) text = {text, $sformatf(" source %0d event in F1", s)};
      if (f2_valid[s] && f2_entry[s] >= 0) text = {text, $sformatf(" source %0d match in F2", s)};
    end
    return text;
  endfunction

  function automatic bit filter_holds_entries();
    for (int e = 0; e < ENTRIES; e++) if (filter_valid[e]) return 1'b1;
    return 1'b0;
  endfunction

  // events registered at the end of their cycle 5, or of the admission drop
  function automatic bit events_registered();
    bit held;
    held = f1_used || accuracy_pending;
    for (int s = 0; s < SOURCES; s++) held = held || f1_valid[s];
    return held;
  endfunction

  // what the disable empties, and so what gives the pfflush record
  function automatic bit flush_holds();
    return trig_full || cand_count != 0 || queue_count != 0 || events_registered() ||
        filter_holds_entries();
  endfunction

  function automatic bit inputs_present();
    return trig_valid || op_ev_valid || fill_ev_valid || rel_ev_valid || used_valid ||
        late_valid || unused_count != 0;
  endfunction

  function automatic void check_bit(string name, logic observed, bit expected);
    if (observed !== expected) report($sformatf("%s is %b, expected %b", name, observed, expected));
  endfunction

  function automatic void check_line(string name, logic [LINE_W-1:0] observed,
                                     logic [LINE_W-1:0] expected);
    if (observed !== expected)
      report($sformatf("%s is 0x%0h, expected 0x%0h", name, observed, expected));
  endfunction

  function automatic void check_value(string name, logic [31:0] observed, int expected);
    if (observed !== expected)
      report($sformatf("%s is %0d, expected %0d", name, observed, expected));
  endfunction

  // pfc records of one cycle, compared as a set of counters
  function automatic void check_trainings(int delta[COUNTERS], bit trained[COUNTERS], bit check);
    int expected_records;
    int observed_records;
    bit seen[COUNTERS];
    expected_records = 0;
    observed_records = 0;
    for (int i = 0; i < COUNTERS; i++) begin
      seen[i] = 1'b0;
      if (trained[i]) expected_records++;
    end
    if (!check) return;
    for (int slot = 0; slot < PFC_SLOTS; slot++) begin
      int index;
      int value;
      int change;
      if (log_pfc_valid[slot] !== 1'b1) continue;
      observed_records++;
      index  = log_pfc_entry[slot*INDEX_W+:INDEX_W];
      value  = log_pfc_value[slot*CTR_W+:CTR_W];
      change = $signed(log_pfc_delta[slot*DELTA_W+:DELTA_W]);
      if (!trained[index] || seen[index])
        report($sformatf("pfc record of counter %0d not expected", index));
      else if (value != counter[index] || change != delta[index])
        report($sformatf(
               "pfc record of counter %0d is value %0d delta %0d, expected value %0d delta %0d",
               index,
               value,
               change,
               counter[index],
               delta[index]
               ));
      seen[index] = 1'b1;
    end
    if (observed_records != expected_records)
      report($sformatf("%0d pfc records, expected %0d", observed_records, expected_records));
  endfunction

  function automatic void check_quiet_logs(bit check_lost);
    check_bit("pf_push_valid", pf_push_valid, 1'b0);
    check_bit("log_cand_valid", log_cand_valid, 1'b0);
    check_bit("log_drop_valid", log_drop_valid, 1'b0);
    check_bit("log_load_valid", log_load_valid, 1'b0);
    if (check_lost) check_bit("log_lost_valid", log_lost_valid, 1'b0);
  endfunction

  // events and accuracy inputs of this cycle into the F1 and accuracy registers
  function automatic void register_events(bit drop, logic [LINE_W-1:0] head_line);
    f1_valid[SOURCE_OP] = op_ev_valid;
    f1_line[SOURCE_OP] = op_ev_line_addr;
    f1_delta[SOURCE_OP] = op_ev_kind == KIND_DEMAND ? 1 : (op_ev_kind == KIND_NOT_PLACED ? -1 : 0);
    f1_valid[SOURCE_FILL] = fill_ev_valid;
    f1_line[SOURCE_FILL] = fill_ev_line_addr;
    f1_delta[SOURCE_FILL] = fill_ev_placed ? 0 : -1;
    f1_valid[SOURCE_RELEASE] = rel_ev_valid;
    f1_line[SOURCE_RELEASE] = rel_ev_line_addr;
    f1_delta[SOURCE_RELEASE] = -1;
    f1_valid[SOURCE_ADMISSION] = drop;
    f1_line[SOURCE_ADMISSION] = head_line;
    f1_delta[SOURCE_ADMISSION] = 0;
    f1_used = used_valid;
    f1_used_sig = used_sig;
    accuracy_pending = used_valid || late_valid || unused_count != 0;
    accuracy_delta = int'(used_valid) + int'(late_valid) - int'(unused_count);
  endfunction

  // one clock cycle of the model: outputs of this cycle are checked, then the state advances
  function automatic void model_cycle();
    bit rise;
    bit fall;
    bit active;
    bit gate_expected;
    bit evaluate;
    bit process;
    bit push;
    bit take;
    bit drop;
    int dropped;
    int slot;
    bit replaced;
    bit f2_clear[ENTRIES];
    int delta[COUNTERS];
    bit trained[COUNTERS];
    int f1_next_entry[SOURCES];
    int f1_next_index[SOURCES];
    logic [LINE_W-1:0] head_line;
    logic [PORT_W-1:0] head_port;
    logic [LINE_W-1:0] insert_line;
    int insert_index;
    bit insert_shadow;

    rise = pf_en && !model_en;
    fall = !pf_en && model_en;
    active = pf_en && model_en;

    // gate enable and busy
    gate_expected = (pf_en != model_en) || (pf_en && (busy === 1'b1 || inputs_present()));
    check_bit("gate_enable", gate_enable, gate_expected);
    if (pf_probe_pkg::gates == 1)
      check_bit("enable of the clock gate", pf_probe_pkg::gate_enable, gate_expected);
    if (gate_enable === 1'b0) begin
      gate_closed_cycles++;
      if (ev_pf_dropped !== '0 || log_pft_valid !== 1'b0 || log_lost_valid !== 1'b0 ||
          log_cand_valid !== 1'b0 || log_drop_valid !== 1'b0 || log_load_valid !== 1'b0 ||
          log_flush_valid !== 1'b0 || log_pfc_valid !== '0)
        report("an event or log output is non-zero while the clock gate is closed");
    end
    if (model_en && model_work() && busy !== 1'b1) report({"busy is low with ", work_text()});
    if (model_work() || inputs_present()) idle_cycles = 0;
    else idle_cycles++;
    if (idle_cycles >= IDLE_LIMIT) check_bit("busy while idle", busy, 1'b0);

    for (int i = 0; i < COUNTERS; i++) begin
      delta[i]   = 0;
      trained[i] = 1'b0;
    end
    for (int e = 0; e < ENTRIES; e++) f2_clear[e] = 1'b0;

    // disabled
    if (!pf_en && !model_en) begin
      check_bit("pf_valid", pf_valid, 1'b0);
      check_bit("pf_second_valid", pf_second_valid, 1'b0);
      check_value("ev_pf_dropped", ev_pf_dropped, 0);
      check_bit("log_pft_valid", log_pft_valid, 1'b0);
      check_bit("log_flush_valid", log_flush_valid, 1'b0);
      check_bit("busy", busy, 1'b0);
      check_quiet_logs(1'b1);
      check_trainings(delta, trained, 1'b1);
      return;
    end

    // enable falls
    if (fall) begin
      dropped = queue_count;
      for (int k = 0; k < cand_count; k++) if (cand_queue[k]) dropped++;
      check_bit("pf_valid", pf_valid, 1'b0);
      check_value("ev_pf_dropped at the disable", ev_pf_dropped, dropped);
      if (dropped > most_dropped) most_dropped = dropped;
      // F2 still trains in this cycle, so a used event there alone gives no record
      check_bit("log_flush_valid", log_flush_valid, flush_holds());
      if (!flush_holds() && model_work()) f2_used_disables++;
      if (log_flush_valid === 1'b1) check_value("pfflush dropped", log_flush_dropped, dropped);
      if (dropped == 0 && (trig_full || cand_count != 0)) quiet_flushes++;
      if (events_registered() && !trig_full && cand_count == 0 && queue_count == 0 &&
          !filter_holds_entries())
        event_flushes++;
      check_bit("pft lost at the disable", log_pft_valid && log_pft_lost, trig_full);
      if (trig_full && log_pft_valid === 1'b1) begin
        check_line("pft lost line", log_pft_line_addr, trig_reg_line);
        check_value("pft lost port", log_pft_port, trig_reg_port);
      end
      check_quiet_logs(1'b0);
      flushes++;
      flush_drops += dropped;
      model_clear();
      model_en = 1'b0;
      return;
    end

    // enable rises
    if (rise) begin
      check_bit("pf_valid", pf_valid, 1'b0);
      check_value("ev_pf_dropped", ev_pf_dropped, 0);
      check_bit("log_load_valid", log_load_valid, 1'b1);
      if (log_load_valid === 1'b1) check_value("pfload value", log_load_value, pf_issue_th);
      check_bit("log_pft_valid", log_pft_valid, 1'b0);
      check_bit("log_flush_valid", log_flush_valid, 1'b0);
      check_bit("pf_push_valid", pf_push_valid, 1'b0);
      check_bit("log_cand_valid", log_cand_valid, 1'b0);
      check_trainings(delta, trained, 1'b1);
      loads++;
      model_clear();
      for (int i = 0; i < COUNTERS; i++) counter[i] = pf_issue_th;
      accuracy = ACC_LOAD;
      model_en = 1'b1;
      register_events(1'b0, '0);
      if (trig_valid && pf_port_mask[trig_port]) begin
        trig_full = 1'b1;
        trig_reg_line = trig_line_addr;
        trig_reg_sig = trig_sig;
        trig_reg_port = trig_port;
        trig_reg_cand = trig_cand;
        trig_reg_room = trig_room;
      end
      return;
    end

    // F2: invalidations and counter training
    for (int s = 0; s < SOURCES; s++) begin
      if (f2_valid[s] && f2_entry[s] >= 0) begin
        f2_clear[f2_entry[s]] = 1'b1;
        delta[f2_index[s]] += f2_delta[s];
        if (f2_delta[s] != 0) trained[f2_index[s]] = 1'b1;
      end
    end
    if (f2_used) begin
      delta[f2_used_index] += 1;
      trained[f2_used_index] = 1'b1;
    end

    // queue head
    head_line = queue_line[0];
    head_port = queue_port[0];
    check_bit("pf_valid", pf_valid, queue_count != 0);
    if (queue_count != 0) begin
      check_line("pf_line_addr", pf_line_addr, head_line);
      check_value("pf_port", pf_port, head_port);
    end
    check_bit("pf_second_valid", pf_second_valid, queue_count > 1);
    if (queue_count > 1) check_line("pf_second_line_addr", pf_second_line_addr, queue_line[1]);
    take = pf_take && queue_count != 0;
    drop = pf_drop && queue_count != 0;
    if ((pf_take || pf_drop) && queue_count == 0) report("stimulus takes or drops an empty head");

    // candidate register
    evaluate = trig_full && cand_count == 0;
    process = cand_count != 0;
    push = 1'b0;
    slot = -1;
    replaced = 1'b0;
    dropped = 0;
    if (process) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (!filter_valid[e]) begin
          slot = e;
          break;
        end
      end
      if (slot < 0) begin
        for (int k = 0; k < ENTRIES; k++) begin
          int e;
          e = (pointer + k) % ENTRIES;
          if (filter_shadow[e] && !f2_clear[e]) begin
            slot = e;
            replaced = 1'b1;
            break;
          end
          if (filter_shadow[e]) replacement_skips++;
        end
      end
      check_bit("log_cand_valid", log_cand_valid, 1'b1);
      check_line("pfcand line", log_cand_line_addr, cand_line[0]);
      if (cand_queue[0]) begin
        if (queue_count >= QUEUE_DEPTH) begin
          if (log_cand_action !== ACTION_FULL && !(slot < 0 && log_cand_action === ACTION_NOFILTER))
            report($sformatf("pfcand action %0d, expected full", log_cand_action));
          else if (slot < 0) full_without_entry[log_cand_action]++;
          slot = -1;
          replaced = 1'b0;
          dropped++;
          full_drops++;
        end else if (slot < 0) begin
          check_value("pfcand action", log_cand_action, ACTION_NOFILTER);
          dropped++;
          nofilter_drops++;
        end else begin
          check_value("pfcand action", log_cand_action, ACTION_QUEUE);
          push = 1'b1;
          queued_lines++;
        end
      end else begin
        if (slot >= 0) begin
          check_value("pfcand action", log_cand_action, ACTION_SHADOW);
          shadow_lines++;
        end else if (log_cand_action !== ACTION_SHADOW && log_cand_action !== ACTION_NOFILTER) begin
          report($sformatf("pfcand action %0d of a shadow without an entry", log_cand_action));
        end else begin
          shadow_without_entry[log_cand_action]++;
        end
      end
      if (replaced) replacements++;
      check_bit("pfcand slot valid", log_cand_slot_valid, slot >= 0);
      if (slot >= 0 && log_cand_slot_valid === 1'b1)
        check_value("pfcand slot", log_cand_slot, slot);
    end else begin
      check_bit("log_cand_valid", log_cand_valid, 1'b0);
    end
    check_bit("pf_push_valid", pf_push_valid, push);
    if (push) check_line("pf_push_line_addr", pf_push_line_addr, cand_line[0]);
    insert_line   = cand_line[0];
    insert_index  = cand_index[0];
    insert_shadow = !cand_queue[0];

    // admission drop
    check_bit("log_drop_valid", log_drop_valid, drop);
    if (drop) begin
      check_line("pfdrop line", log_drop_line_addr, head_line);
      dropped++;
      admission_drops++;
    end
    check_value("ev_pf_dropped", ev_pf_dropped, dropped);
    if (dropped > most_dropped) most_dropped = dropped;
    check_bit("log_load_valid", log_load_valid, 1'b0);
    check_bit("log_flush_valid", log_flush_valid, 1'b0);

    // F1 compares, against the entries at the start and the entry inserted now
    for (int s = 0; s < SOURCES; s++) begin
      f1_next_entry[s] = -1;
      f1_next_index[s] = 0;
      if (!f1_valid[s]) continue;
      // a shadow entry replaced in this cycle is compared as its new contents, so that an event
      // on the old line cannot remove the new entry in F2
      for (int e = 0; e < ENTRIES; e++) begin
        if (filter_valid[e] && !f2_clear[e] && filter_line[e] == f1_line[s]) begin
          if (replaced && e == slot) begin
            replace_hazards++;
          end else begin
            f1_next_entry[s] = e;
            f1_next_index[s] = filter_index[e];
          end
        end
      end
      if (slot >= 0 && insert_line == f1_line[s]) begin
        f1_next_entry[s] = slot;
        f1_next_index[s] = insert_index;
        same_cycle_matches++;
      end
    end

    // evaluation
    if (evaluate) begin
      int demand;
      int value;
      int raise;
      int issue;
      int room_threshold;
      int degree;
      int room;
      int selected;
      logic [SB_W-1:0] superblock;
      logic [LINES-1:0] held;
      logic [LINES-1:0] queue_mask;
      logic [LINES-1:0] shadow_mask;
      int index;
      index = signature_index(trig_reg_sig);
      demand = trig_reg_line[1:0];
      value = counter[index];
      raise = accuracy >= 16 ? 0 : (accuracy >= 8 ? 2 : 4);
      issue = clamp(pf_issue_th + raise, CTR_MAX);
      room_threshold = clamp(pf_room_th + raise, CTR_MAX);
      degree = pf_degree == 0 ? 1 : pf_degree;
      room = trig_reg_room;
      superblock = trig_reg_line[LINE_W-1:2];
      held = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (filter_valid[e] && filter_line[e][LINE_W-1:2] == superblock) begin
          if (!f2_clear[e]) held[filter_line[e][1:0]] = 1'b1;
          else if (trig_reg_cand[filter_line[e][1:0]]) held_released++;
        end
      end
      held = held & trig_reg_cand;
      queue_mask = '0;
      shadow_mask = '0;
      selected = 0;
      for (int position = 0; position < 3; position++) begin
        int line;
        bit to_queue;
        line = order_of(demand, position);
        if (!trig_reg_cand[line] || held[line] || selected >= degree) continue;
        if (value >= issue) to_queue = 1'b1;
        else if (value >= room_threshold) to_queue = selected < room;
        else to_queue = 1'b0;
        cand_line[selected]  = {trig_reg_line[LINE_W-1:2], 2'(line)};
        cand_port[selected]  = trig_reg_port;
        cand_queue[selected] = to_queue;
        cand_index[selected] = index;
        if (to_queue) queue_mask[line] = 1'b1;
        else shadow_mask[line] = 1'b1;
        selected++;
      end
      cand_count = selected;
      evaluations++;
      evaluations_by_raise[raise/2]++;
      if (held != 0) evaluations_held++;
      if (selected != 0 && shadow_mask == 0) evaluations_all_queued++;
      else if (queue_mask != 0) evaluations_room_split++;
      else if (selected != 0) evaluations_all_shadow++;
      check_bit("log_pft_valid", log_pft_valid, 1'b1);
      if (log_pft_valid === 1'b1) begin
        check_bit("pft lost", log_pft_lost, 1'b0);
        check_line("pft line", log_pft_line_addr, trig_reg_line);
        check_value("pft port", log_pft_port, trig_reg_port);
        check_value("pft entry", log_pft_entry, index);
        check_value("pft value", log_pft_value, value);
        check_value("pft acc", log_pft_acc, accuracy);
        check_value("pft issue", log_pft_issue, issue);
        check_value("pft roomth", log_pft_roomth, room_threshold);
        check_value("pft degree", log_pft_degree, pf_degree);
        check_value("pft cand", log_pft_cand, trig_reg_cand);
        check_value("pft room", log_pft_room, room);
        check_value("pft held", log_pft_held, held);
        check_value("pft queue", log_pft_queue, queue_mask);
        check_value("pft shadow", log_pft_shadow, shadow_mask);
      end
      trig_full = 1'b0;
    end else begin
      check_bit("log_pft_valid", log_pft_valid, 1'b0);
    end

    // lost trigger of the cycle before
    check_bit("log_lost_valid", log_lost_valid, lost_valid);
    if (lost_valid && log_lost_valid === 1'b1) begin
      check_line("lost line", log_lost_line_addr, lost_line);
      check_value("lost port", log_lost_port, lost_port);
    end
    lost_valid = 1'b0;

    // counters, then the pfc records of this cycle
    for (int i = 0; i < COUNTERS; i++) begin
      if (trained[i]) begin
        int next;
        next = clamp(counter[i] + delta[i], CTR_MAX);
        if (next != counter[i] + delta[i]) saturations++;
        counter[i] = next;
        trainings++;
      end
    end
    check_trainings(delta, trained, 1'b1);

    // filter
    for (int e = 0; e < ENTRIES; e++) if (f2_clear[e]) filter_valid[e] = 1'b0;
    if (process && slot >= 0) begin
      filter_valid[slot]  = 1'b1;
      filter_shadow[slot] = insert_shadow;
      filter_line[slot]   = insert_line;
      filter_index[slot]  = insert_index;
      if (replaced) pointer = (slot + 1) % ENTRIES;
    end

    // event stages and accuracy
    for (int s = 0; s < SOURCES; s++) begin
      f2_valid[s] = f1_valid[s];
      f2_entry[s] = f1_next_entry[s];
      f2_index[s] = f1_next_index[s];
      f2_delta[s] = f1_delta[s];
    end
    f2_used = f1_used;
    f2_used_index = signature_index(f1_used_sig);
    if (accuracy_pending) accuracy = clamp(accuracy + accuracy_delta, ACC_MAX);
    register_events(drop, head_line);

    // queue
    if (take || drop) begin
      for (int k = 0; k < QUEUE_DEPTH - 1; k++) begin
        queue_line[k] = queue_line[k+1];
        queue_port[k] = queue_port[k+1];
      end
      queue_count--;
    end
    if (push) begin
      queue_line[queue_count] = cand_line[0];
      queue_port[queue_count] = cand_port[0];
      queue_count++;
    end
    if (process) begin
      for (int k = 0; k < 2; k++) begin
        cand_line[k]  = cand_line[k+1];
        cand_port[k]  = cand_port[k+1];
        cand_queue[k] = cand_queue[k+1];
        cand_index[k] = cand_index[k+1];
      end
      cand_count--;
    end

    // trigger register
    if (trig_valid && pf_port_mask[trig_port]) begin
      if (!trig_full) begin
        trig_full = 1'b1;
        trig_reg_line = trig_line_addr;
        trig_reg_sig = trig_sig;
        trig_reg_port = trig_port;
        trig_reg_cand = trig_cand;
        trig_reg_room = trig_room;
      end else begin
        lost_valid = 1'b1;
        lost_line  = trig_line_addr;
        lost_port  = trig_port;
        lost_triggers++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (cycle > 0) check_bit("gate_enable in reset", gate_enable, 1'b1);
      if (cycle > 0 && pf_probe_pkg::gates == 1)
        check_bit("enable of the clock gate in reset", pf_probe_pkg::gate_enable, 1'b1);
      model_reset();
    end else begin
      model_cycle();
    end
  end

  // record trace
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (log_pft_valid === 1'b1)
        $display(
            "%0d pft line=%0h entry=%0d value=%0d acc=%0d issue=%0d roomth=%0d %s",
            cycle,
            log_pft_line_addr,
            log_pft_entry,
            log_pft_value,
            log_pft_acc,
            log_pft_issue,
            log_pft_roomth,
            $sformatf(
                "cand=%0h room=%0d held=%0h queue=%0h shadow=%0h lost=%0b port=%0d degree=%0d",
                log_pft_cand,
                log_pft_room,
                log_pft_held,
                log_pft_queue,
                log_pft_shadow,
                log_pft_lost,
                log_pft_port,
                log_pft_degree
            )
        );
      if (log_cand_valid === 1'b1)
        $display(
            "%0d pfcand line=%0h action=%0d slot=%0d/%0b",
            cycle,
            log_cand_line_addr,
            log_cand_action,
            log_cand_slot,
            log_cand_slot_valid
        );
      for (int slot = 0; slot < PFC_SLOTS; slot++)
      if (log_pfc_valid[slot] === 1'b1)
        $display(
            "%0d pfc entry=%0d value=%0d delta=%0d",
            cycle,
            log_pfc_entry[slot*INDEX_W+:INDEX_W],
            log_pfc_value[slot*CTR_W+:CTR_W],
            $signed(
                log_pfc_delta[slot*DELTA_W+:DELTA_W]
            )
        );
      if (op_ev_valid)
        $display("%0d op event kind %0d line %0h", cycle, op_ev_kind, op_ev_line_addr);
      if (trig_valid) $display("%0d trigger line %0h sig %0h", cycle, trig_line_addr, trig_sig);
    end
  end

  // input trace for the python model
  localparam REGS_W = 1 + NUM_PORTS + DEGREE_W + 2 * CTR_W;
  logic [REGS_W-1:0] traced_regs = 'x;
  always @(posedge clk) begin
    if (trace && !rst_n) begin
      $display("%0d in reset", cycle);
      traced_regs = 'x;
    end
    if (trace && rst_n) begin
      if ({pf_en, pf_port_mask, pf_degree, pf_issue_th, pf_room_th} !== traced_regs)
        $display(
            "%0d in regs en=%0b mask=%0h degree=%0d issue=%0d room=%0d",
            cycle,
            pf_en,
            pf_port_mask,
            pf_degree,
            pf_issue_th,
            pf_room_th
        );
      traced_regs = {pf_en, pf_port_mask, pf_degree, pf_issue_th, pf_room_th};
      if (trig_valid)
        $display(
            "%0d in trig line=%0h sig=%0h port=%0d cand=%0h room=%0d",
            cycle,
            trig_line_addr,
            trig_sig,
            trig_port,
            trig_cand,
            trig_room
        );
      if (op_ev_valid) $display("%0d in op kind=%0d line=%0h", cycle, op_ev_kind, op_ev_line_addr);
      if (fill_ev_valid)
        $display("%0d in fill placed=%0b line=%0h", cycle, fill_ev_placed, fill_ev_line_addr);
      if (rel_ev_valid) $display("%0d in rel line=%0h", cycle, rel_ev_line_addr);
      if (used_valid) $display("%0d in used sig=%0h", cycle, used_sig);
      if (late_valid) $display("%0d in late", cycle);
      if (unused_count != 0) $display("%0d in unused count=%0d", cycle, unused_count);
      if (pf_take) $display("%0d in take", cycle);
      if (pf_drop) $display("%0d in drop", cycle);
      if ((pf_take || pf_drop) && pf_valid === 1'b1)
        $display("%0d head line=%0h port=%0d", cycle, pf_line_addr, pf_port);
      if (log_load_valid === 1'b1) $display("%0d pfload value=%0d", cycle, log_load_value);
      if (log_flush_valid === 1'b1) $display("%0d pfflush dropped=%0d", cycle, log_flush_dropped);
      if (log_lost_valid === 1'b1)
        $display("%0d pftlost line=%0h port=%0d", cycle, log_lost_line_addr, log_lost_port);
      if (log_drop_valid === 1'b1) $display("%0d pfdrop line=%0h", cycle, log_drop_line_addr);
      if (ev_pf_dropped !== '0) $display("%0d dropped count=%0d", cycle, ev_pf_dropped);
    end
  end

  // observed pushes, drops and pfflush records, for the directed checks
  logic [LINE_W-1:0] pushed[$];
  int dropped_total = 0;
  int flush_records = 0;
  int flush_dropped = 0;
  always @(posedge clk) begin
    if (rst_n && pf_push_valid === 1'b1) pushed.push_back(pf_push_line_addr);
    if (rst_n && ev_pf_dropped !== 'x) dropped_total += ev_pf_dropped;
    if (rst_n && log_flush_valid === 1'b1) begin
      flush_records++;
      flush_dropped = log_flush_dropped;
    end
  end

  // stimulus
  int take_policy = TAKE_NONE;
  int take_percent = 30;
  int drop_percent = 0;

  function automatic bit head_valid_next();
    return model_en && pf_en && queue_count != 0;
  endfunction

  // the head is taken or dropped once the other inputs of the cycle are set
  always @(negedge clk) begin
    #1;
    pf_take = 1'b0;
    pf_drop = 1'b0;
    if (rst_n && head_valid_next()) begin
      if (take_policy == TAKE_ALL) begin
        pf_take = 1'b1;
      end else if (take_policy == TAKE_RANDOM) begin
        int roll;
        roll = $urandom_range(99);
        if (roll < drop_percent && queue_line[0] != op_ev_line_addr &&
            queue_line[0] != fill_ev_line_addr && queue_line[0] != rel_ev_line_addr)
          pf_drop = 1'b1;
        else if (roll < drop_percent + take_percent) pf_take = 1'b1;
      end
    end
  end

  task automatic clear_pulses();
    trig_valid = 1'b0;
    op_ev_valid = 1'b0;
    fill_ev_valid = 1'b0;
    rel_ev_valid = 1'b0;
    used_valid = 1'b0;
    late_valid = 1'b0;
    unused_count = '0;
  endtask

  task automatic step(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      clear_pulses();
    end
  endtask

  task automatic settle();
    step(12);
  endtask

  function automatic logic [LINE_W-1:0] line_of(logic [SB_W-1:0] superblock, int index);
    return {superblock, 2'(index)};
  endfunction

  task automatic trigger(logic [LINE_W-1:0] line, logic [SIG_W-1:0] signature, int port,
                         logic [LINES-1:0] cand, int room);
    trig_valid = 1'b1;
    trig_line_addr = line;
    trig_sig = signature;
    trig_port = PORT_W'(port);
    trig_cand = cand;
    trig_room = ROOM_W'(room);
  endtask

  task automatic demand(logic [LINE_W-1:0] line);
    op_ev_valid = 1'b1;
    op_ev_kind = KIND_DEMAND;
    op_ev_line_addr = line;
  endtask

  task automatic op_event(logic [OP_KIND_W-1:0] kind, logic [LINE_W-1:0] line);
    op_ev_valid = 1'b1;
    op_ev_kind = kind;
    op_ev_line_addr = line;
  endtask

  // disable for two cycles, then enable with the counters loaded to load_value
  task automatic restart(int load_value);
    pf_en = 1'b0;
    step(2);
    pf_issue_th = CTR_W'(load_value);
    pf_en = 1'b1;
    step(1);
  endtask

  task automatic expect_pushes(string name, logic [LINE_W-1:0] expected[$]);
    if (pushed.size() != expected.size()) begin
      report($sformatf("%s: %0d lines pushed, expected %0d", name, pushed.size(), expected.size()));
    end else begin
      foreach (expected[k])
      if (pushed[k] != expected[k])
        report($sformatf("%s: push %0d is 0x%0h, expected 0x%0h", name, k, pushed[k], expected[k]));
    end
    pushed.delete();
  endtask

  logic [SB_W-1:0] next_superblock = 32'h0001_0000;
  function automatic logic [SB_W-1:0] fresh_superblock();
    next_superblock = next_superblock + 1;
    return next_superblock;
  endfunction

  // candidate order and degree 1 to 3
  task automatic run_order();
    logic [LINE_W-1:0] expected[$];
    take_policy = TAKE_ALL;
    for (int degree = 0; degree <= 3; degree++) begin
      restart(7);
      pf_issue_th = 3'd4;
      pf_room_th  = 3'd2;
      pf_degree   = DEGREE_W'(degree);
      pushed.delete();
      expected.delete();
      for (int demand_line = 0; demand_line < LINES; demand_line++) begin
        logic [SB_W-1:0] superblock;
        int lines;
        superblock = fresh_superblock();
        trigger(line_of(superblock, demand_line), 16'h1234, demand_line, ~(4'b1 << demand_line), 0);
        step(6);
        lines = degree == 0 ? 1 : degree;
        for (int position = 0; position < lines; position++)
        expected.push_back(line_of(superblock, order_of(demand_line, position)));
      end
      // missing candidates are passed over, the order stays
      begin
        logic [SB_W-1:0] superblock;
        superblock = fresh_superblock();
        trigger(line_of(superblock, 1), 16'h1234, 0, 4'b1001, 0);
        step(6);
        expected.push_back(line_of(superblock, 0));
        if (degree != 0 && degree != 1) expected.push_back(line_of(superblock, 3));
      end
      settle();
      expect_pushes($sformatf("order at degree %0d", degree), expected);
    end
    pf_degree = 2'd3;
  endtask

  // issue and room thresholds with the room count
  task automatic run_thresholds();
    logic [LINE_W-1:0] expected[$];
    take_policy = TAKE_ALL;
    for (int value = 0; value <= 7; value++) begin
      restart(value);
      pf_issue_th = 3'd5;
      pf_room_th  = 3'd3;
      pushed.delete();
      expected.delete();
      for (int room = 0; room <= 3; room++) begin
        logic [SB_W-1:0] superblock;
        int queued;
        superblock = fresh_superblock();
        trigger(line_of(superblock, 0), 16'h00a5, 1, 4'b1110, room);
        step(6);
        queued = value >= 5 ? 3 : (value >= 3 ? (room < 3 ? room : 3) : 0);
        for (int position = 0; position < queued; position++)
        expected.push_back(line_of(superblock, order_of(0, position)));
      end
      settle();
      expect_pushes($sformatf("thresholds at counter %0d", value), expected);
    end
  endtask

  // shadow entries train the signature up until it issues
  task automatic run_shadow_training();
    logic [LINE_W-1:0] expected[$];
    logic [SB_W-1:0] superblock;
    take_policy = TAKE_ALL;
    restart(1);
    pf_issue_th = 3'd4;
    pf_room_th  = 3'd3;
    pushed.delete();
    // with no room, every candidate below the issue threshold is a shadow
    for (int round = 0; round < 3; round++) begin
      superblock = fresh_superblock();
      trigger(line_of(superblock, 2), 16'h0042, 2, 4'b1011, 0);
      step(6);
      demand(line_of(superblock, 3));
      step(4);
    end
    // the counter is now 4
    superblock = fresh_superblock();
    trigger(line_of(superblock, 2), 16'h0042, 2, 4'b1011, 1);
    step(6);
    settle();
    expected.delete();
    expected.push_back(line_of(superblock, 3));
    expected.push_back(line_of(superblock, 1));
    expected.push_back(line_of(superblock, 0));
    expect_pushes("shadow training", expected);
    if (counter[signature_index(16'h0042)] != 4)
      report("model counter after shadow training is not 4");

    // a demand on a shadow entry that the candidate register inserts in the same cycle
    restart(1);
    superblock = fresh_superblock();
    trigger(line_of(superblock, 0), 16'h0051, 0, 4'b0010, 0);
    step(1);
    demand(line_of(superblock, 1));
    step(6);
    if (counter[signature_index(16'h0051)] != 2)
      report("demand in the insertion cycle of its shadow did not train the counter");
  endtask

  // held candidates are skipped
  task automatic run_held();
    logic [LINE_W-1:0] expected[$];
    logic [SB_W-1:0] superblock;
    take_policy = TAKE_NONE;
    restart(7);
    pf_degree = 2'd3;
    pushed.delete();
    superblock = fresh_superblock();
    trigger(line_of(superblock, 0), 16'h0007, 0, 4'b0110, 0);
    step(5);
    trigger(line_of(superblock, 3), 16'h0007, 0, 4'b0111, 0);
    step(5);
    settle();
    expected.push_back(line_of(superblock, 1));
    expected.push_back(line_of(superblock, 2));
    expected.push_back(line_of(superblock, 0));
    expect_pushes("held candidates", expected);
    take_policy = TAKE_ALL;
    settle();
  endtask

  // the accuracy counter raises both thresholds
  task automatic run_accuracy();
    logic [LINE_W-1:0] expected[$];
    logic [SB_W-1:0] superblock;
    take_policy = TAKE_ALL;
    restart(4);
    pf_issue_th = 3'd4;
    pf_room_th  = 3'd2;
    pushed.delete();
    expected.delete();
    // 24 - 9 = 15: thresholds 6 and 4, counter 4 reaches only the room threshold
    for (int k = 0; k < 3; k++) begin
      unused_count = 3'd3;
      step(1);
    end
    step(3);
    superblock = fresh_superblock();
    trigger(line_of(superblock, 0), 16'h000c, 0, 4'b1110, 1);
    step(6);
    expected.push_back(line_of(superblock, 1));
    // 15 - 8 = 7: thresholds 7 and 6, all shadows
    for (int k = 0; k < 2; k++) begin
      unused_count = 3'd4;
      step(1);
    end
    step(3);
    superblock = fresh_superblock();
    trigger(line_of(superblock, 0), 16'h000d, 0, 4'b1110, 3);
    step(6);
    // used and late events bring it back to 16
    for (int k = 0; k < 5; k++) begin
      used_valid = 1'b1;
      used_sig   = 16'h0099;
      late_valid = 1'b1;
      step(1);
    end
    step(3);
    superblock = fresh_superblock();
    trigger(line_of(superblock, 0), 16'h000e, 0, 4'b1110, 0);
    step(6);
    for (int position = 0; position < 3; position++)
      expected.push_back(line_of(superblock, order_of(0, position)));
    settle();
    expect_pushes("accuracy thresholds", expected);
    if (accuracy != 17) report($sformatf("model accuracy is %0d, expected 17", accuracy));
    // band edges: 16 raises nothing, 8 raises by 2
    restart(4);
    pf_issue_th = 3'd4;
    pf_room_th  = 3'd2;
    for (int k = 0; k < 2; k++) begin
      unused_count = 3'd4;
      step(1);
    end
    step(3);
    trigger(line_of(fresh_superblock(), 0), 16'h000f, 0, 4'b1110, 0);
    step(4);
    unused_count = 3'd1;
    step(4);
    trigger(line_of(fresh_superblock(), 0), 16'h000f, 0, 4'b1110, 0);
    step(4);
    unused_count = 3'd4;
    step(1);
    unused_count = 3'd3;
    step(4);
    trigger(line_of(fresh_superblock(), 0), 16'h000f, 0, 4'b1110, 0);
    step(4);
    unused_count = 3'd1;
    step(4);
    trigger(line_of(fresh_superblock(), 0), 16'h000f, 0, 4'b1110, 0);
    step(4);
    if (accuracy != 7) report($sformatf("model accuracy is %0d, expected 7", accuracy));
    settle();
    // saturation at both ends
    for (int k = 0; k < 10; k++) begin
      unused_count = 3'd4;
      step(1);
    end
    for (int k = 0; k < 20; k++) begin
      used_valid = 1'b1;
      used_sig   = 16'h0099;
      late_valid = 1'b1;
      step(1);
    end
    step(4);
    if (accuracy != ACC_MAX) report("model accuracy did not saturate at 31");
  endtask

  // queue overflow drops the newest candidates
  task automatic run_overflow();
    logic [LINE_W-1:0] expected[$];
    int dropped_before;
    take_policy = TAKE_NONE;
    restart(7);
    pushed.delete();
    expected.delete();
    dropped_before = dropped_total;
    for (int k = 0; k < 4; k++) begin
      logic [SB_W-1:0] superblock;
      superblock = fresh_superblock();
      trigger(line_of(superblock, 0), 16'h0031, k, 4'b1110, 0);
      step(4);
      for (int position = 0; position < 3; position++)
      if (expected.size() < QUEUE_DEPTH)
        expected.push_back(line_of(superblock, order_of(0, position)));
    end
    settle();
    expect_pushes("overflow pushes", expected);
    if (dropped_total - dropped_before != 4)
      report($sformatf("%0d lines dropped at overflow, expected 4", dropped_total - dropped_before
             ));
    // the queue drains oldest first
    take_policy = TAKE_ALL;
    settle();
  endtask

  // clearing the enable empties the queue and counts its lines
  task automatic run_disable();
    int dropped_before;
    logic [SB_W-1:0] superblock;
    take_policy = TAKE_NONE;
    restart(7);
    for (int k = 0; k < 2; k++) begin
      superblock = fresh_superblock();
      trigger(line_of(superblock, 3), 16'h0027, 3, 4'b0111, 0);
      step(4);
    end
    // a third trigger still in the candidate register
    superblock = fresh_superblock();
    trigger(line_of(superblock, 3), 16'h0027, 3, 4'b0111, 0);
    step(2);
    dropped_before = dropped_total;
    pf_en = 1'b0;
    step(1);
    if (dropped_total - dropped_before != 9)
      report($sformatf(
             "%0d lines dropped at the disable, expected 9", dropped_total - dropped_before));
    step(5);
    pf_en = 1'b1;
    step(3);
    if (pf_valid !== 1'b0) report("queue not empty after the enable was cleared and set");
    // a trigger in the trigger register at the disable is lost
    superblock = fresh_superblock();
    trigger(line_of(superblock, 0), 16'h0027, 0, 4'b1110, 0);
    step(1);
    trigger(line_of(superblock, 3), 16'h0027, 0, 4'b0111, 0);
    step(1);
    pf_en = 1'b0;
    step(3);
    pf_en = 1'b1;
    step(1);
    settle();
  endtask

  // the enable loads every counter with the programmed issue threshold
  int load_errors = 0;
  int load_checked = 0;
  bit load_check = 1'b0;
  int load_value;
  always @(posedge clk) begin
    if (load_check && log_pft_valid === 1'b1) begin
      load_checked++;
      if (log_pft_value !== load_value) load_errors++;
    end
  end

  task automatic run_load();
    take_policy = TAKE_ALL;
    for (int value = 0; value <= 7; value++) begin
      restart(value);
      pf_issue_th  = 3'd4;
      load_value   = value;
      load_checked = 0;
      load_check   = 1'b1;
      // no candidates, so one trigger is evaluated in every cycle
      for (int index = 0; index < COUNTERS; index++) begin
        trigger(line_of(fresh_superblock(), 0), SIG_W'(index), 0, 4'b0000, 0);
        step(1);
      end
      step(2);
      load_check = 1'b0;
      if (load_checked != COUNTERS)
        report($sformatf("%0d counters read after the load, expected %0d", load_checked, COUNTERS));
    end
    if (load_errors != 0) report($sformatf("%0d counters not loaded with ISSUE_TH", load_errors));

    // a trigger and events in the rise cycle are kept, and act after the load
    pf_en = 1'b0;
    step(2);
    pf_issue_th = 3'd6;
    pf_en = 1'b1;
    trigger(line_of(fresh_superblock(), 1), 16'h0077, 1, 4'b0001, 0);
    used_valid = 1'b1;
    used_sig = 16'h0077;
    unused_count = 3'd4;
    step(1);
    settle();
    if (counter[signature_index(16'h0077)] != 7 || accuracy != 21)
      report("model did not apply the events of the rise cycle after the load");
  endtask

  // triggers that meet a full trigger register are lost
  task automatic run_lost();
    take_policy = TAKE_ALL;
    restart(7);
    for (int k = 0; k < 6; k++) begin
      trigger(line_of(fresh_superblock(), 0), 16'h0065, 0, 4'b1110, 0);
      step(1);
    end
    settle();
    // a trigger from a port whose mask bit is clear is ignored
    pf_port_mask = 4'b1101;
    trigger(line_of(fresh_superblock(), 0), 16'h0065, 1, 4'b1110, 0);
    step(1);
    settle();
    pf_port_mask = 4'hf;
  endtask

  // the filter: every event, replacement of shadows, and a full filter
  task automatic run_filter();
    logic [SB_W-1:0] superblock[8];
    take_policy = TAKE_ALL;
    restart(3);
    pf_issue_th = 3'd3;
    pf_room_th  = 3'd3;
    // 24 prefetch entries, then shadows fill the filter
    for (int k = 0; k < 8; k++) begin
      superblock[k] = fresh_superblock();
      trigger(line_of(superblock[k], 0), 16'h0011, 0, 4'b1110, 0);
      step(4);
    end
    settle();
    pf_issue_th = 3'd7;
    pf_room_th  = 3'd7;
    for (int k = 0; k < 4; k++) begin
      trigger(line_of(fresh_superblock(), 1), 16'h0022, 0, 4'b1101, 0);
      step(4);
    end
    settle();
    // with every entry valid, new shadows replace shadows from the pointer on
    for (int k = 0; k < 4; k++) begin
      trigger(line_of(fresh_superblock(), 2), 16'h0033, 0, 4'b1011, 0);
      step(4);
    end
    settle();
    // every prefetch entry leaves by its own event
    op_event(KIND_NO_MSHR, line_of(superblock[0], 1));
    fill_ev_valid = 1'b1;
    fill_ev_placed = 1'b1;
    fill_ev_line_addr = line_of(superblock[0], 2);
    rel_ev_valid = 1'b1;
    rel_ev_line_addr = line_of(superblock[0], 3);
    step(1);
    op_event(KIND_PLACED, line_of(superblock[1], 1));
    fill_ev_valid = 1'b1;
    fill_ev_placed = 1'b0;
    fill_ev_line_addr = line_of(superblock[1], 2);
    step(1);
    op_event(KIND_NOT_PLACED, line_of(superblock[1], 3));
    step(1);
    demand(line_of(superblock[2], 1));
    used_valid = 1'b1;
    used_sig   = 16'h0011;
    step(1);
    settle();
    // a full filter of prefetch entries drops queued candidates
    pf_issue_th = 3'd0;
    pf_room_th  = 3'd0;
    for (int k = 0; k < 14; k++) begin
      trigger(line_of(fresh_superblock(), 0), 16'h0044, 0, 4'b1110, 0);
      step(4);
    end
  endtask

  // an entry removed by F2 in the evaluation cycle is not held
  task automatic run_held_release();
    logic [SB_W-1:0] superblock;
    logic [LINE_W-1:0] expected[$];
    take_policy = TAKE_ALL;
    restart(7);
    pushed.delete();
    superblock = fresh_superblock();
    trigger(line_of(superblock, 0), 16'h0071, 0, 4'b0010, 0);
    step(6);
    demand(line_of(superblock, 1));
    step(1);
    trigger(line_of(superblock, 3), 16'h0071, 0, 4'b0010, 0);
    step(1);
    settle();
    expected.push_back(line_of(superblock, 1));
    expected.push_back(line_of(superblock, 1));
    expect_pushes("held entry removed in the evaluation cycle", expected);
  endtask

  // restart with both thresholds at 7 and fill the filter with shadow entries of one signature
  task automatic fill_filter_with_shadows(logic [SIG_W-1:0] signature);
    take_policy = TAKE_ALL;
    restart(3);
    pf_issue_th = 3'd7;
    pf_room_th  = 3'd7;
    for (int k = 0; k < 11; k++) begin
      trigger(line_of(fresh_superblock(), 0), signature, 0, 4'b1110, 0);
      step(4);
    end
    settle();
  endtask

  // a full filter passes over the shadow entry whose F2 update is in this cycle
  task automatic run_replace_skip();
    logic [LINE_W-1:0] busy_line;
    fill_filter_with_shadows(16'h0063);
    trigger(line_of(fresh_superblock(), 0), 16'h0064, 0, 4'b0010, 0);
    busy_line = filter_line[pointer];
    op_event(KIND_NO_MSHR, busy_line);
    step(1);
    settle();
  endtask

  // a demand reaches the shadow entry that a candidate replaces in the same cycle
  task automatic run_replace_hazard();
    logic [LINE_W-1:0] old_line;
    fill_filter_with_shadows(16'h0061);
    trigger(line_of(fresh_superblock(), 0), 16'h0062, 0, 4'b1110, 0);
    step(1);
    old_line = filter_line[pointer];
    demand(old_line);
    step(1);
    settle();
    demand(old_line);
    step(1);
    settle();
  endtask

  // counters saturate, and changes of one cycle are summed
  task automatic run_saturation();
    logic [SB_W-1:0] superblock;
    take_policy = TAKE_ALL;
    restart(7);
    pf_issue_th = 3'd7;
    pf_room_th  = 3'd7;
    superblock  = fresh_superblock();
    trigger(line_of(superblock, 0), 16'h0021, 0, 4'b1110, 0);
    step(5);
    // already at 7: one up trains to 7, two downs and one up in one cycle sum to -1
    demand(line_of(superblock, 1));
    step(1);
    fill_ev_valid = 1'b1;
    fill_ev_placed = 1'b0;
    fill_ev_line_addr = line_of(superblock, 2);
    rel_ev_valid = 1'b1;
    rel_ev_line_addr = line_of(superblock, 3);
    used_valid = 1'b1;
    used_sig = 16'h0021;
    step(1);
    settle();
    if (counter[signature_index(16'h0021)] != 6)
      report(
          $sformatf(
          "model counter %0d after summed changes, expected 6", counter[signature_index(16'h0021)]
          ));
    restart(0);
    superblock = fresh_superblock();
    trigger(line_of(superblock, 0), 16'h0023, 0, 4'b1110, 0);
    step(5);
    rel_ev_valid = 1'b1;
    rel_ev_line_addr = line_of(superblock, 1);
    step(1);
    settle();
  endtask

  // an idle unit closes its clock gate and keeps its state
  task automatic run_gate();
    logic [SB_W-1:0] superblock;
    take_policy = TAKE_ALL;
    restart(2);
    pf_issue_th = 3'd3;
    pf_room_th  = 3'd3;
    superblock  = fresh_superblock();
    trigger(line_of(superblock, 0), 16'h0080, 0, 4'b0010, 0);
    step(3);
    step(40);
    demand(line_of(superblock, 1));
    step(40);
    pushed.delete();
    trigger(line_of(fresh_superblock(), 0), 16'h0080, 0, 4'b0010, 0);
    step(10);
    if (pushed.size() != 1) report("counter trained before an idle period was not kept");
    pushed.delete();
    used_valid = 1'b1;
    used_sig   = 16'h1;
    step(30);
    pf_en = 1'b0;
    step(30);
  endtask

  // reset while enabled drops the events of its last cycle
  task automatic run_reset_enabled();
    take_policy = TAKE_ALL;
    restart(4);
    rst_n = 1'b0;
    step(1);
    used_valid = 1'b1;
    used_sig = 16'h0101;
    late_valid = 1'b1;
    unused_count = UNUSED_W'(2);
    step(1);
    rst_n = 1'b1;
    settle();
    pf_en = 1'b0;
    step(2);
  endtask

  // A single event registered in the last enabled cycle gives a pfflush record, nothing dropped.
  // A used event one cycle earlier is in F2 at the disable, trains its counter and gives none.
  task automatic run_flush_events();
    string names[7] = '{"used", "late", "unused", "demand", "fill", "release", "F2 used"};
    take_policy = TAKE_ALL;
    foreach (names[event_kind]) begin
      int records_before;
      int expected;
      logic [LINE_W-1:0] line;
      line  = line_of(fresh_superblock(), 1);
      rst_n = 1'b0;
      pf_en = 1'b0;
      step(2);
      rst_n = 1'b1;
      pf_en = 1'b1;
      step(10);

      case (event_kind)
        0, 6: begin
          used_valid = 1'b1;
          used_sig   = 16'h0b0c;
        end
        1: late_valid = 1'b1;
        2: unused_count = 3'd2;
        3: demand(line);
        4: begin
          fill_ev_valid = 1'b1;
          fill_ev_placed = 1'b0;
          fill_ev_line_addr = line;
        end
        default: begin
          rel_ev_valid = 1'b1;
          rel_ev_line_addr = line;
        end
      endcase
      step(event_kind == 6 ? 2 : 1);

      expected = event_kind == 6 ? 0 : 1;
      records_before = flush_records;
      pf_en = 1'b0;
      step(1);
      if (flush_records - records_before != expected)
        report($sformatf(
               "%s event before the disable: %0d pfflush records, expected %0d",
               names[event_kind],
               flush_records - records_before,
               expected
               ));
      else if (flush_dropped != 0)
        report($sformatf(
               "%s event before the disable: pfflush dropped %0d, expected 0",
               names[event_kind],
               flush_dropped
               ));
      step(3);
    end
  endtask

  // random stimulus on a fixed seed
  logic [SIG_W-1:0] sig_pool[SIG_POOL];
  logic [SB_W-1:0] superblock_pool[SB_POOL];
  logic [LINE_W-1:0] recent[RECENT];
  int recent_next = 0;

  always @(posedge clk) begin
    if (rst_n && pf_push_valid === 1'b1) begin
      recent[recent_next] = pf_push_line_addr;
      recent_next = (recent_next + 1) % RECENT;
    end
    if (rst_n && log_cand_valid === 1'b1) begin
      recent[recent_next] = log_cand_line_addr;
      recent_next = (recent_next + 1) % RECENT;
    end
  end

  function automatic logic [LINE_W-1:0] random_line();
    if ($urandom_range(99) < 75) return recent[$urandom_range(RECENT-1)];
    return line_of(superblock_pool[$urandom_range(SB_POOL-1)], $urandom_range(3));
  endfunction

  task automatic run_random();
    int resets;
    int op_percent;
    int demand_percent;
    int fill_percent;
    int release_percent;
    int unused_percent;
    resets = 0;
    for (int k = 0; k < SIG_POOL; k++) sig_pool[k] = SIG_W'($urandom);
    sig_pool[SIG_POOL-1] = sig_pool[0] ^ 16'h2525;
    for (int k = 0; k < SB_POOL; k++) superblock_pool[k] = SB_W'($urandom);
    for (int k = 0; k < RECENT; k++) recent[k] = line_of(superblock_pool[k%SB_POOL], k % 4);
    take_policy = TAKE_RANDOM;
    restart(4);
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      logic [LINE_W-1:0] line;
      // configuration
      if ($urandom_range(299) == 0) begin
        pf_degree   = DEGREE_W'($urandom);
        pf_issue_th = CTR_W'($urandom);
        pf_room_th  = $urandom_range(1) ? CTR_W'($urandom_range(pf_issue_th)) : CTR_W'($urandom);
      end
      if ($urandom_range(3999) == 0) pf_port_mask = NUM_PORTS'($urandom) | 4'b0001;
      if ($urandom_range(5999) == 0) pf_en = !pf_en;
      else if (!pf_en && $urandom_range(19) == 0) pf_en = 1'b1;
      take_percent = 10 + 10 * ((n / 5000) % 5);
      // phases that train counters up, down, hardly at all, and both ways
      case ((n / 5000) % 4)
        0: begin
          op_percent = 25;
          demand_percent = 70;
          fill_percent = 4;
          release_percent = 1;
        end
        1: begin
          op_percent = 20;
          demand_percent = 10;
          fill_percent = 15;
          release_percent = 8;
        end
        2: begin
          op_percent = 3;
          demand_percent = 40;
          fill_percent = 2;
          release_percent = 1;
        end
        default: begin
          op_percent = 20;
          demand_percent = 40;
          fill_percent = 8;
          release_percent = 4;
        end
      endcase
      unused_percent = 1 + 2 * ((n / 4000) % 3);
      drop_percent   = (n / 7000) % 2 == 0 ? 0 : 5;
      // quiet stretches let the clock gate close
      if ((n % 4000) >= 3950) begin
        step(1);
        continue;
      end
      if ($urandom_range(99) < 18) begin
        int demand_line;
        demand_line = $urandom_range(3);
        trigger(line_of(superblock_pool[$urandom_range(SB_POOL-1)], demand_line),
                sig_pool[$urandom_range(SIG_POOL-1)], $urandom_range(NUM_PORTS - 1),
                LINES'($urandom) & ~(4'b1 << demand_line), $urandom_range(3));
      end
      if ($urandom_range(99) < op_percent) begin
        op_ev_valid = 1'b1;
        op_ev_kind = $urandom_range(99) < demand_percent ? KIND_DEMAND : OP_KIND_W'($urandom);
        op_ev_line_addr = random_line();
      end
      if ($urandom_range(99) < fill_percent) begin
        line = random_line();
        if (!(op_ev_valid && line == op_ev_line_addr)) begin
          fill_ev_valid = 1'b1;
          fill_ev_placed = $urandom_range(2) == 0;
          fill_ev_line_addr = line;
        end
      end
      if ($urandom_range(99) < release_percent) begin
        line = random_line();
        if (!(op_ev_valid && line == op_ev_line_addr) &&
            !(fill_ev_valid && line == fill_ev_line_addr)) begin
          rel_ev_valid = 1'b1;
          rel_ev_line_addr = line;
        end
      end
      if ($urandom_range(99) < 6) begin
        used_valid = 1'b1;
        used_sig   = sig_pool[$urandom_range(SIG_POOL-1)];
      end
      late_valid = $urandom_range(99) < 4;
      if ($urandom_range(99) < unused_percent) unused_count = UNUSED_W'($urandom_range(1, 4));
      if (resets < 2 && n == (resets + 1) * (RANDOM_CYCLES / 3)) begin
        rst_n = 1'b0;
        pf_en = 1'b0;
        clear_pulses();
        step(2);
        rst_n = 1'b1;
        resets++;
        continue;
      end
      step(1);
      if (!op_ev_valid) op_ev_line_addr = '0;
      if (!fill_ev_valid) fill_ev_line_addr = '0;
      if (!rel_ev_valid) rel_ev_line_addr = '0;
    end
    pf_en = 1'b1;
    take_policy = TAKE_ALL;
    step(40);
  endtask

  initial begin
    step(3);
    rst_n = 1'b1;
    step(2);
    run_order();
    run_thresholds();
    run_shadow_training();
    run_held();
    run_accuracy();
    run_overflow();
    run_disable();
    run_load();
    run_lost();
    run_filter();
    run_replace_hazard();
    run_held_release();
    run_replace_skip();
    run_saturation();
    run_gate();
    run_reset_enabled();
    run_random();
    run_flush_events();
    step(5);
    $display(
        "%0d evaluations: %0d all queued, %0d split by room, %0d all shadow, %0d with held lines",
        evaluations, evaluations_all_queued, evaluations_room_split, evaluations_all_shadow,
        evaluations_held);
    $display("evaluations with the thresholds raised by 0, 2 and 4: %0d %0d %0d",
             evaluations_by_raise[0], evaluations_by_raise[1], evaluations_by_raise[2]);
    $display("%0d queued, %0d shadows, %0d full drops, %0d no-filter drops, %0d replacements",
             queued_lines, shadow_lines, full_drops, nofilter_drops, replacements);
    $display("%0d lost triggers, %0d admission drops, %0d disables dropping %0d lines, %0d loads",
             lost_triggers, admission_drops, flushes, flush_drops, loads);
    $display("%0d counter trainings, %0d saturated, %0d matches of a same-cycle insertion",
             trainings, saturations, same_cycle_matches);
    $display(
        "%0d cycles with the clock gate closed, %0d F1 matches of a shadow replaced in that cycle",
        gate_closed_cycles, replace_hazards);
    $display("shadows without a filter entry logged as shadow %0d, as nofilter %0d",
             shadow_without_entry[ACTION_SHADOW], shadow_without_entry[ACTION_NOFILTER]);
    $display(
        "queued lines meeting a full queue and a full filter logged as full %0d, as nofilter %0d",
        full_without_entry[ACTION_FULL], full_without_entry[ACTION_NOFILTER]);
    $display("disables dropping nothing: %0d with a trigger or shadows, %0d with events only",
             quiet_flushes, event_flushes);
    $display("disables with a used event in F2 alone: %0d", f2_used_disables);
    $display("%0d candidates not held because F2 removed their entry, %0d shadows passed over %s",
             held_released, replacement_skips, "for their F2 update");
    $display("most lines dropped in one cycle: %0d", most_dropped);
    $display("%0d clock gates inside hl_pf", pf_probe_pkg::gates);
    if (pf_probe_pkg::gates > 1)
      report($sformatf("%0d clock gates found in hl_pf, expected at most 1", pf_probe_pkg::gates));
    if (full_drops == 0 || nofilter_drops == 0 || replacements == 0 || lost_triggers == 0 ||
        admission_drops == 0 || saturations == 0 || same_cycle_matches == 0 ||
        gate_closed_cycles == 0 || evaluations_room_split == 0 || evaluations_held == 0 ||
        held_released == 0 || replacement_skips == 0 || replace_hazards == 0 || event_flushes == 0)
      report("a case of the test plan was not reached");
    if (errors != 0) $error("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle >= WATCHDOG) begin
      $error("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

endmodule
