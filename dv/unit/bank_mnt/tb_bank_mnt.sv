`include "hl_defs.vh"

module tb;

  parameter NUM_SETS = 16;
  parameter NUM_WAYS = 4;
  parameter RANDOM_CYCLES = 40000;
  parameter LOAD_CYCLES = 20000;

  localparam SET_W = $clog2(NUM_SETS);
  localparam WAY_W = $clog2(NUM_WAYS);
  localparam LINE_ADDR_W = `HL_LINE_ADDR_W;
  localparam NUM_PORTS = `HL_NUM_PORTS;
  localparam SET_LSB = `HL_LINE_IDX_W + 2;
  localparam STAGES = `HL_TAG_WRITE_STAGE;
  localparam HOLDERS = 40;
  localparam ADMIT_LIMIT = 8;
  localparam URGENT_WAIT = `HL_MAINT_WAIT_LIMIT;
  localparam WAIT_LIMIT = 600;
  localparam WATCHDOG = RANDOM_CYCLES + LOAD_CYCLES + 2000;
  localparam MAX_REPORTS = 20;

  typedef struct {
    bit [1:0] op;
    bit range;
    bit clear;
    bit [LINE_ADDR_W-1:0] line;
    bit [SET_W-1:0] set;
    bit [WAY_W-1:0] way;
  } mnt_t;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  int errors = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // unit under test
  reg rst_n = 1'b0;
  reg mnt_valid = 1'b0;
  wire mnt_ready;
  reg [1:0] mnt_op = '0;
  reg mnt_range = 1'b0;
  reg mnt_clear = 1'b0;
  reg [LINE_ADDR_W-1:0] mnt_line_addr = '0;
  reg [SET_W-1:0] mnt_set = '0;
  reg [WAY_W-1:0] mnt_way = '0;
  reg [NUM_PORTS*LINE_ADDR_W-1:0] req_line_addr = '0;
  wire [NUM_PORTS-1:0] req_hold;
  wire next_held;
  wire [LINE_ADDR_W-1:0] next_line_addr;
  wire [LINE_ADDR_W-1:0] next_mask;
  reg port_go = 1'b0;
  reg [LINE_ADDR_W-1:0] port_line_addr = '0;
  wire [LINE_ADDR_W-1:0] probe_line_addr;
  wire [LINE_ADDR_W-1:0] probe_mask;
  reg probe_hit = 1'b0;
  reg room = 1'b0;
  reg go = 1'b0;
  reg fill_urgent = 1'b0;
  wire request;
  wire urgent;
  wire [1:0] op;
  wire range;
  wire clear;
  wire [LINE_ADDR_W-1:0] line_addr;
  wire [SET_W-1:0] set;
  wire [WAY_W-1:0] way;
  reg done = 1'b0;
  reg repeat_pass = 1'b0;
  reg tag_error = 1'b0;
  wire mnt_passed;
  wire mnt_error;

  hl_bank_mnt #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) dut (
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
      .req_hold(req_hold),
      .next_held(next_held),
      .next_line_addr(next_line_addr),
      .next_mask(next_mask),
      .port_go(port_go),
      .port_line_addr(port_line_addr),
      .probe_line_addr(probe_line_addr),
      .probe_mask(probe_mask),
      .probe_hit(probe_hit),
      .room(room),
      .go(go),
      .request(request),
      .urgent(urgent),
      .op(op),
      .range(range),
      .clear(clear),
      .line_addr(line_addr),
      .set(set),
      .way(way),
      .done(done),
      .repeat_pass(repeat_pass),
      .tag_error(tag_error),
      .mnt_passed(mnt_passed),
      .mnt_error(mnt_error)
  );

  task automatic report(input string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // addresses from a few tags and sets, so that operations and requests meet often
  function automatic bit [LINE_ADDR_W-1:0] random_line();
    bit [LINE_ADDR_W-1:0] line = '0;
    line[`HL_LINE_IDX_W-1:0] = $urandom_range(3);
    line[SET_LSB-1:`HL_LINE_IDX_W] = $urandom_range(3);
    line[SET_LSB+:SET_W] = $urandom_range(NUM_SETS > 4 ? 3 : NUM_SETS - 1);
    line[SET_LSB+SET_W+:2] = $urandom_range(2);
    return line;
  endfunction

  function automatic bit meets(input mnt_t m, input bit [LINE_ADDR_W-1:0] line);
    if (m.range) return line[LINE_ADDR_W-1:`HL_LINE_IDX_W] == m.line[LINE_ADDR_W-1:`HL_LINE_IDX_W];
    return line[SET_LSB+:SET_W] == m.set;
  endfunction

  // environment: port requests in cycles 1 to 5 and lines held by MSHRs or the fill buffer
  bit stage_valid[1:STAGES];
  bit [LINE_ADDR_W-1:0] stage_line[1:STAGES];
  bit holder_valid[HOLDERS];
  bit [LINE_ADDR_W-1:0] holder_line[HOLDERS];
  int holder_life[HOLDERS];
  bit [LINE_ADDR_W-1:0] head[NUM_PORTS];

  // passes in cycles 1 to 5, with the outcome the tag unit will give
  bit pass_valid[1:STAGES];
  bit pass_repeat[1:STAGES];
  bit pass_error[1:STAGES];
  bit pass_own[1:STAGES];

  // model of the waiting operation, kept through a pass that may repeat
  mnt_t offered;
  bit offer_pending = 0;
  mnt_t waiting;
  bit waiting_valid = 0;
  bit flight = 0;
  bit error_seen = 0;
  int passes = 0;
  bit probed = 0;
  bit block_model = 0;
  int taken_cycle;
  int admissible_cycles;
  int passed_over = 0;

  // figures
  int admitted = 0;
  int longest_admissible = 0;
  int longest_wait = 0;
  int load_admitted = 0;
  int repeated = 0;
  int passed = 0;

  // profile
  int fill_pct;
  int iq_pct;
  int room_pct;
  int port_pct;
  int holder_pct;
  int offer_pct;
  int fill_urgent_pct;

  function automatic bit holder_meets(input mnt_t m);
    for (int h = 0; h < HOLDERS; h++) if (holder_valid[h] && meets(m, holder_line[h])) return 1;
    return 0;
  endfunction

  function automatic bit stages_meet(input mnt_t m, input int first);
    for (int s = first; s <= STAGES; s++) if (stage_valid[s] && meets(m, stage_line[s])) return 1;
    return 0;
  endfunction

  function automatic mnt_t random_op();
    mnt_t m;
    m.clear = $urandom_range(9) == 0;
    m.op = $urandom_range(1, 3);
    m.range = !m.clear && $urandom_range(1);
    m.line = random_line();
    if (m.range) m.line[`HL_LINE_IDX_W-1:0] = '0;
    m.set = m.line[SET_LSB+:SET_W];
    if (!m.range) m.line = $urandom;
    m.way = $urandom_range(NUM_WAYS - 1);
    return m;
  endfunction

  // the hold of each next head as the bank forms it before the edge
  bit next_checked = 0;
  bit [NUM_PORTS-1:0] next_hold_before;
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++)
      next_hold_before[p] <= next_held && ((head[p] ^ next_line_addr) & next_mask) == '0;
  end

  task automatic step();
    bit [LINE_ADDR_W-1:0] probe_line;
    bit expect_request;
    bit clear_model;
    bit fill_urgent_wanted;
    bit fill_want;
    bit iq_want;
    bit slot_taken;
    bit [NUM_PORTS-1:0] expect_hold;
    int pick;
    int candidates;

    // inputs of this cycle, an operation offered is held until taken
    if (!offer_pending && $urandom_range(99) < offer_pct) begin
      offered = random_op();
      offer_pending = 1;
    end
    mnt_valid = offer_pending;
    mnt_op = offered.op;
    mnt_range = offered.range;
    mnt_clear = offered.clear;
    mnt_line_addr = offered.line;
    mnt_set = offered.set;
    mnt_way = offered.way;
    room = $urandom_range(99) < room_pct;
    fill_urgent_wanted = $urandom_range(99) < fill_urgent_pct;
    done = pass_valid[STAGES];
    repeat_pass = pass_valid[STAGES] && pass_repeat[STAGES];
    tag_error = pass_valid[STAGES] && pass_error[STAGES];
    for (int p = 0; p < NUM_PORTS; p++) req_line_addr[p*LINE_ADDR_W+:LINE_ADDR_W] = head[p];
    probe_hit = 1'b0;
    for (int h = 0; h < HOLDERS; h++) begin
      if (holder_valid[h] && ((holder_line[h] ^ probe_line_addr) & probe_mask) == '0)
        probe_hit = 1'b1;
    end
    #1;

    // the bank makes a fill urgent only while no maintenance operation is
    fill_urgent = fill_urgent_wanted && !urgent;
    #1;

    // cycle-exact model of the request and the holds
    clear_model = waiting_valid && probed && !block_model;
    expect_request = clear_model && room;
    if (request !== expect_request)
      report($sformatf("request %b, expected %b", request, expect_request));
    if (urgent !== (clear_model && passed_over == URGENT_WAIT))
      report($sformatf("urgent %b after %0d cycles clear of lines", urgent, passed_over));
    for (int p = 0; p < NUM_PORTS; p++)
      expect_hold[p] = (waiting_valid || flight) && meets(waiting, head[p]);
    if (req_hold !== expect_hold) report($sformatf("holds %b, expected %b", req_hold, expect_hold));
    if (next_checked && next_hold_before !== req_hold)
      report($sformatf("holds %b, formed a cycle before as %b", req_hold, next_hold_before));
    if (mnt_ready !== !(waiting_valid || flight)) report("ready while an operation is held");
    if (mnt_passed !== (done && !repeat_pass)) report("mnt_passed differs from the last pass");
    if (mnt_error !== (done && !repeat_pass && (tag_error || pass_own[STAGES] && error_seen)))
      report("mnt_error differs from the errors of the passes");
    if (done && !repeat_pass) passed++;

    // the bank's admission order: an urgent operation above fills and holding the ports, an
    // urgent fill above maintenance and holding the ports
    iq_want = $urandom_range(99) < iq_pct;
    fill_want = $urandom_range(99) < fill_pct;
    go = 1'b0;
    port_go = 1'b0;
    slot_taken = iq_want || (fill_want || fill_urgent) && !urgent;
    if (!slot_taken && request) begin
      go = 1'b1;
    end else if (!slot_taken && !urgent && $urandom_range(99) < port_pct) begin
      candidates = 0;
      for (int p = 0; p < NUM_PORTS; p++) if (!req_hold[p]) candidates++;
      if (candidates > 0) begin
        pick = $urandom_range(candidates - 1);
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!req_hold[p]) begin
            if (pick == 0) begin
              port_go = 1'b1;
              port_line_addr = head[p];
              head[p] = random_line();
            end
            pick--;
          end
        end
      end
    end

    next_checked = 1;

    // admission is safe against what holds a line in this very cycle
    if (request && !iq_want) admissible_cycles++;
    if (go) begin
      if (stages_meet(waiting, 1)) report("admitted over a request in cycles 1 to 5");
      if (holder_meets(waiting)) report("admitted while an MSHR or fill-buffer entry holds a line");
      probe_line = waiting.range ? waiting.line : '0;
      if (!waiting.range) probe_line[SET_LSB+:SET_W] = waiting.set;
      if (op !== waiting.op || range !== waiting.range || clear !== waiting.clear
          || way !== waiting.way || set !== waiting.set || line_addr !== probe_line)
        report("admitted fields differ from the operation taken");
      if (admissible_cycles > ADMIT_LIMIT)
        report($sformatf("admitted after %0d admissible cycles", admissible_cycles));
      if (admissible_cycles > longest_admissible) longest_admissible = admissible_cycles;
      if (cycle - taken_cycle > longest_wait) longest_wait = cycle - taken_cycle;
      admitted++;
      if (fill_pct == 100) load_admitted++;
    end
    if (waiting_valid && !go && cycle - taken_cycle > WAIT_LIMIT) begin
      report("operation waits too long");
      taken_cycle = cycle;
    end

    // registered state of the next cycle
    probed = waiting_valid || flight;
    if (pass_valid[STAGES] && pass_own[STAGES]) begin
      flight = 0;
      if (pass_error[STAGES]) error_seen = 1;
      if (pass_repeat[STAGES]) begin
        waiting_valid = 1;
        admissible_cycles = 0;
        repeated++;
      end
    end
    for (int s = STAGES; s > 1; s--) begin
      pass_valid[s]  = pass_valid[s-1];
      pass_repeat[s] = pass_repeat[s-1];
      pass_error[s]  = pass_error[s-1];
      pass_own[s]    = pass_own[s-1];
    end
    pass_valid[1] = go;
    pass_own[1] = go && waiting.range && !waiting.clear && waiting.op[0];
    pass_repeat[1] = pass_own[1] && passes < 3 && $urandom_range(99) < 40;
    pass_error[1] = go && $urandom_range(99) < 5;
    if (go) begin
      passes++;
      flight = pass_own[1];
    end
    if (go) passed_over = 0;
    else if (clear_model && passed_over != URGENT_WAIT) passed_over++;
    block_model = holder_meets(waiting) || stages_meet(waiting, 1);
    if (go) waiting_valid = 0;
    if (mnt_valid && mnt_ready) begin
      waiting = offered;
      waiting_valid = 1;
      offer_pending = 0;
      taken_cycle = cycle;
      admissible_cycles = 0;
      error_seen = 0;
      passes = 0;
    end

    // environment moves on: a request leaving cycle 5 may take an MSHR
    for (int h = 0; h < HOLDERS; h++) begin
      if (holder_valid[h]) begin
        holder_life[h]--;
        if (holder_life[h] == 0) holder_valid[h] = 0;
      end
    end
    if (stage_valid[STAGES] && $urandom_range(99) < holder_pct) begin
      for (int h = 0; h < HOLDERS; h++) begin
        if (!holder_valid[h]) begin
          holder_valid[h] = 1;
          holder_line[h]  = stage_line[STAGES];
          holder_life[h]  = $urandom_range(1, 40);
          break;
        end
      end
    end
    for (int s = STAGES; s > 1; s--) begin
      stage_valid[s] = stage_valid[s-1];
      stage_line[s]  = stage_line[s-1];
    end
    stage_valid[1] = port_go;
    stage_line[1]  = port_line_addr;
  endtask

  initial begin
    for (int p = 0; p < NUM_PORTS; p++) head[p] = random_line();
    for (int s = 1; s <= STAGES; s++) stage_valid[s] = 0;
    for (int h = 0; h < HOLDERS; h++) holder_valid[h] = 0;
    for (int s = 1; s <= STAGES; s++) pass_valid[s] = 0;
    offered = random_op();
    waiting = offered;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // random mix of fills, internal operations and port requests
    fill_pct = 60;
    iq_pct = 3;
    room_pct = 85;
    port_pct = 90;
    holder_pct = 50;
    offer_pct = 40;
    fill_urgent_pct = 10;
    repeat (RANDOM_CYCLES) begin
      @(negedge clk);
      step();
    end

    // full port load and a fill in every cycle
    fill_pct = 100;
    iq_pct = 0;
    room_pct = 100;
    port_pct = 100;
    holder_pct = 30;
    offer_pct = 100;
    fill_urgent_pct = 5;
    repeat (LOAD_CYCLES) begin
      @(negedge clk);
      step();
    end

    $display("MEASURE maintenance passes admitted: %0d (%0d under full load in %0d cycles)",
             admitted, load_admitted, LOAD_CYCLES);
    $display("MEASURE most admissible cycles before admission: %0d (limit %0d)",
             longest_admissible, ADMIT_LIMIT);
    $display("MEASURE longest wait from handshake to admission: %0d cycles", longest_wait);
    $display("MEASURE passes repeated: %0d, operations passed: %0d", repeated, passed);
    if (load_admitted == 0) report("no operation admitted under full load");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
