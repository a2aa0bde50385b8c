`include "hl_defs.vh"

module tb;

  parameter NUM_SETS = 1024;
  parameter NUM_WAYS = 16;
  parameter RANDOM_OPS = 3000;

  localparam SET_W = $clog2(NUM_SETS);
  localparam WAY_W = $clog2(NUM_WAYS);
  localparam RECORD_W = 5;
  localparam ISSUE_DELAY = 5;
  localparam WATCHDOG_CYCLES = 400000;

  // a full queue of dependent read-modify-writes drains within this many cycles
  localparam DRAIN_CYCLES = 40;

  localparam [2:0] READ = `HL_DOP_READ;
  localparam [2:0] WRITE = `HL_DOP_WRITE;
  localparam [2:0] VICTIM = `HL_DOP_VICTIM;
  localparam [2:0] SCRUB = `HL_DOP_SCRUB;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // dut
  reg dop_valid = 1'b0;
  reg [`HL_DOP_W-1:0] dop_kind = '0;
  reg [SET_W-1:0] dop_set = '0;
  reg [WAY_W-1:0] dop_way = '0;
  reg [3:0] dop_macro_mask = '0;
  reg [`HL_LINE_W-1:0] dop_wdata = '0;
  reg [`HL_MASK_W-1:0] dop_wmask = '0;
  reg [`HL_LINE_ADDR_W-1:0] dop_line_addr = '0;
  reg dop_respond = 1'b0;
  reg [`HL_PORT_W-1:0] dop_port = '0;
  reg [`HL_IDX_W-1:0] dop_index = '0;
  reg dop_poison = 1'b0;
  reg [RECORD_W-1:0] dop_record = '0;
  wire dq_ready;
  wire drsp_valid;
  wire [`HL_PORT_W-1:0] drsp_port;
  wire [`HL_IDX_W-1:0] drsp_index;
  wire [`HL_LINE_W-1:0] drsp_data;
  wire drsp_error;
  wire vic_valid;
  wire [`HL_LINE_W-1:0] vic_data;
  wire vic_poison;
  wire ecc_valid;
  wire ecc_uncorrectable;
  wire [`HL_DOP_W-1:0] ecc_kind;
  wire [SET_W-1:0] ecc_set;
  wire [WAY_W-1:0] ecc_way;
  wire [1:0] ecc_macro;
  wire [`HL_SYNDROME_W-1:0] ecc_syndrome;
  wire [`HL_LINE_ADDR_W-1:0] ecc_line_addr;
  wire ecc_recorded;
  wire [RECORD_W-1:0] ecc_record;
  wire ecc_last;
  wire done_valid;
  wire [RECORD_W-1:0] done_record;
  reg inj_arm = 1'b0;
  reg [`HL_INJ_MASK_W-1:0] inj_mask = '0;
  wire inj_done;

  hl_data #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .RECORD_W(RECORD_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .dop_valid(dop_valid),
      .dop_kind(dop_kind),
      .dop_set(dop_set),
      .dop_way(dop_way),
      .dop_macro_mask(dop_macro_mask),
      .dop_wdata(dop_wdata),
      .dop_wmask(dop_wmask),
      .dop_line_addr(dop_line_addr),
      .dop_respond(dop_respond),
      .dop_port(dop_port),
      .dop_index(dop_index),
      .dop_poison(dop_poison),
      .dop_class(`HL_CLASS_64),
      .dop_victims({
        {3 * `HL_VIC_W{1'b0}}, dop_kind == `HL_DOP_VICTIM, 1'b0, dop_poison, 2'd0, 2'd0
      }),
      .dop_record(dop_record),
      .dq_ready(dq_ready),
      .drsp_valid(drsp_valid),
      .drsp_port(drsp_port),
      .drsp_index(drsp_index),
      .drsp_data(drsp_data),
      .drsp_error(drsp_error),
      .drsp_class(),
      .vic_valid(vic_valid),
      .vic_data(vic_data),
      .vic_poison(vic_poison),
      .vic_class(),
      .ecc_valid(ecc_valid),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_kind(ecc_kind),
      .ecc_set(ecc_set),
      .ecc_way(ecc_way),
      .ecc_macro(ecc_macro),
      .ecc_syndrome(ecc_syndrome),
      .ecc_line_addr(ecc_line_addr),
      .ecc_recorded(ecc_recorded),
      .ecc_record(ecc_record),
      .ecc_last(ecc_last),
      .done_valid(done_valid),
      .done_record(done_record),
      .inj_arm(inj_arm),
      .inj_mask(inj_mask),
      .inj_done(inj_done),
      .way_sleep({NUM_WAYS{1'b0}})
  );

  // operations and expectations
  typedef struct {
    bit [2:0] kind;
    int set;
    int way;
    bit [3:0] macro_mask;
    bit [511:0] wdata;
    bit [63:0] wmask;
    bit [33:0] line_addr;
    bit respond;
    bit [1:0] port;
    bit [6:0] index;
    bit poison;
    bit [RECORD_W-1:0] record;
  } op_t;

  typedef struct {
    bit [1:0] port;
    bit [6:0] index;
    bit error;
    bit [511:0] data;
    bit [3:0] check;
    longint cycle;
    bit unloaded;
  } rsp_t;

  typedef struct {
    bit [511:0] data;
    bit poison;
    bit [3:0] check;
  } vic_t;

  typedef struct {
    bit [2:0] kind;
    int set;
    int way;
    bit [1:0] macro;
    bit [8:0] syndrome;
    bit uncorrectable;
    bit [33:0] line_addr;
    bit recorded;
    bit [RECORD_W-1:0] record;
    bit last;
  } event_t;

  op_t gen_q[$];
  op_t delay_q[$];
  longint delay_due[$];
  rsp_t rsp_q[$];
  vic_t vic_q[$];
  event_t event_q[$];
  bit [RECORD_W-1:0] done_q[$];
  bit [RECORD_W-1:0] next_record = '0;
  int records_done = 0;

  longint cycle = 0;
  longint last_drive = -100;
  int errors = 0;
  int rate = 100;
  longint last_latency = 0;
  int responses = 0;
  int victims = 0;
  int events = 0;
  int unloaded_checks = 0;
  int inj_expected = 0;
  int inj_seen = 0;
  bit inj_pending = 1'b0;
  bit flushing = 1'b0;
  bit [63:0] inj_pending_mask = '0;

  // model of the stored lines: data and flipped codeword bits per macro
  bit [127:0] model_data[int];
  bit [63:0] model_flip[int];

  int set_pool[$];

  function automatic int slot(int set, int way, int macro);
    return (set * NUM_WAYS + way) * 4 + macro;
  endfunction

  function automatic int bits_set(bit [63:0] value);
    int count = 0;
    for (int i = 0; i < 64; i++) count += value[i];
    return count;
  endfunction

  // hamming position of data bit i: positions 1, 2, 4, ... hold check bits
  function automatic int hamming_position(int index);
    int position = 0;
    int seen = -1;
    while (seen < index) begin
      position++;
      if ((position & (position - 1)) != 0) seen++;
    end
    return position;
  endfunction

  function automatic bit [8:0] syndrome_of(bit [63:0] flips);
    bit [7:0] position = '0;
    bit parity = 1'b0;
    for (int i = 0; i < 64; i++) begin
      if (flips[i]) begin
        position ^= 8'(hamming_position(i));
        parity ^= 1'b1;
      end
    end
    return {parity, position};
  endfunction

  task automatic add_event(op_t op, int macro, bit [63:0] flips);
    event_t ev;
    ev.kind = op.kind;
    ev.set = op.set;
    ev.way = op.way;
    ev.macro = 2'(macro);
    ev.syndrome = syndrome_of(flips);
    ev.uncorrectable = bits_set(flips) >= 2;
    ev.line_addr = op.line_addr;
    ev.recorded = op.respond;
    ev.record = op.record;
    ev.last = 1'b0;
    event_q.push_back(ev);
  endtask

  function automatic bit [63:0] written_flips();
    return inj_pending ? inj_pending_mask : 64'd0;
  endfunction

  // predict the results of one operation and update the model, in queue order
  task automatic predict(op_t op);
    bit [511:0] data = '0;
    bit [3:0] check = '0;
    bit bad = 1'b0;
    bit wrote = 1'b0;
    bit [3:0] full = '0;
    bit [3:0] any = '0;
    bit [3:0] touch;
    bit [3:0] partial;
    rsp_t rsp;
    vic_t vic;
    int first_event = event_q.size();

    for (int m = 0; m < 4; m++) begin
      full[m] = &op.wmask[m*16+:16];
      any[m]  = |op.wmask[m*16+:16];
    end
    touch   = op.macro_mask & any;
    partial = touch & ~full;

    case (op.kind)
      READ, VICTIM: begin
        for (int m = 0; m < 4; m++) begin
          if (op.macro_mask[m]) begin
            int s = slot(op.set, op.way, m);
            int n = bits_set(model_flip[s]);
            if (n != 0) add_event(op, m, model_flip[s]);
            if (n >= 2) bad = 1'b1;
            else begin
              check[m] = 1'b1;
              data[m*128+:128] = model_data[s];
            end
          end
        end
        if (op.kind == READ && op.respond) begin
          rsp.port = op.port;
          rsp.index = op.index;
          rsp.error = bad | op.poison;
          rsp.data = data;
          rsp.check = check;
          rsp.cycle = cycle + 1;
          rsp.unloaded = (cycle + 1 - last_drive > DRAIN_CYCLES) && rsp_q.size() == 0 && vic_q.size() == 0 &&
              event_q.size() == 0;
          rsp_q.push_back(rsp);
        end
        if (op.kind == VICTIM) begin
          vic.data   = data;
          vic.poison = bad | op.poison;
          vic.check  = check;
          vic_q.push_back(vic);
        end
      end
      WRITE: begin
        for (int m = 0; m < 4; m++) begin
          if (partial[m]) begin
            int s = slot(op.set, op.way, m);
            int n = bits_set(model_flip[s]);
            if (n != 0) add_event(op, m, model_flip[s]);
            if (n >= 2) bad = 1'b1;
          end
        end
        if (!bad) begin
          for (int m = 0; m < 4; m++) begin
            if (touch[m]) begin
              int s = slot(op.set, op.way, m);
              for (int b = 0; b < 16; b++) begin
                if (op.wmask[m*16+b]) model_data[s][b*8+:8] = op.wdata[(m*16+b)*8+:8];
              end
              model_flip[s] = written_flips();
              wrote = 1'b1;
            end
          end
        end
        if (op.respond) begin
          rsp.port = op.port;
          rsp.index = op.index;
          rsp.error = bad;
          rsp.data = '0;
          rsp.check = '0;
          rsp.cycle = cycle + 1;
          rsp.unloaded = 1'b0;
          rsp_q.push_back(rsp);
        end
      end
      SCRUB: begin
        for (int m = 0; m < 4; m++) begin
          if (op.macro_mask[m]) begin
            int s = slot(op.set, op.way, m);
            if (bits_set(model_flip[s]) == 1) begin
              model_flip[s] = written_flips();
              wrote = 1'b1;
            end
          end
        end
      end
      default: ;
    endcase

    if (wrote && inj_pending) begin
      inj_pending = 1'b0;
      inj_expected++;
    end

    // the record returns with the last event of the operation, or alone without one
    if (event_q.size() > first_event) event_q[$].last = 1'b1;
    else if (op.respond) done_q.push_back(op.record);
  endtask

  // admission under dq_ready, issue ISSUE_DELAY cycles later as the tag pipeline does
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && dq_ready && gen_q.size() != 0 && $urandom_range(99) < rate) begin
      delay_q.push_back(gen_q.pop_front());
      delay_due.push_back(cycle + ISSUE_DELAY);
    end
    if (delay_q.size() != 0 && delay_due[0] == cycle + 1) begin
      op_t op;
      op = delay_q.pop_front();
      void'(delay_due.pop_front());
      op.record = next_record;
      if (op.respond) next_record++;
      predict(op);
      last_drive = cycle + 1;
      dop_valid <= 1'b1;
      dop_kind <= op.kind;
      dop_set <= SET_W'(op.set);
      dop_way <= WAY_W'(op.way);
      dop_macro_mask <= op.macro_mask;
      dop_wdata <= op.wdata;
      dop_wmask <= op.wmask;
      dop_line_addr <= op.line_addr;
      dop_respond <= op.respond;
      dop_port <= op.port;
      dop_index <= op.index;
      dop_poison <= op.poison;
      dop_record <= op.record;
    end else begin
      dop_valid <= 1'b0;
      dop_kind  <= 3'(($urandom_range(3)));
      dop_wdata <= {16{$urandom()}};
    end
  end

  // monitors
  always @(posedge clk) begin
    if (rst_n && !flushing && drsp_valid) begin
      responses++;
      if (rsp_q.size() == 0) begin
        $error("unexpected response port %0d index %0d", drsp_port, drsp_index);
        errors++;
      end else begin
        rsp_t rsp;
        bit   bad;
        rsp = rsp_q.pop_front();
        bad = drsp_port != rsp.port || drsp_index != rsp.index || drsp_error != rsp.error;
        for (int m = 0; m < 4; m++) begin
          if (rsp.check[m] && drsp_data[m*128+:128] != rsp.data[m*128+:128]) bad = 1'b1;
        end
        if (bad) begin
          $error("response mismatch: port %0d/%0d index %0d/%0d error %0d/%0d data %h/%h",
                 drsp_port, rsp.port, drsp_index, rsp.index, drsp_error, rsp.error, drsp_data,
                 rsp.data);
          errors++;
        end
        last_latency = cycle - rsp.cycle;
        if (rsp.unloaded) begin
          unloaded_checks++;
          if (cycle - rsp.cycle > 3) begin
            $error("unloaded read answered %0d cycles after issue", cycle - rsp.cycle);
            errors++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !flushing && vic_valid) begin
      victims++;
      if (vic_q.size() == 0) begin
        $error("unexpected victim data");
        errors++;
      end else begin
        vic_t vic;
        bit   bad;
        vic = vic_q.pop_front();
        bad = vic_poison != vic.poison;
        for (int m = 0; m < 4; m++) begin
          if (vic.check[m] && vic_data[m*128+:128] != vic.data[m*128+:128]) bad = 1'b1;
        end
        if (bad) begin
          $error("victim mismatch: poison %0d/%0d data %h/%h", vic_poison, vic.poison, vic_data,
                 vic.data);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !flushing && ecc_valid) begin
      events++;
      if (event_q.size() == 0) begin
        $error("unexpected ecc event set %0d way %0d macro %0d", ecc_set, ecc_way, ecc_macro);
        errors++;
      end else begin
        event_t ev;
        ev = event_q.pop_front();
        if (ecc_kind != ev.kind || ecc_set != SET_W'(ev.set) || ecc_way != WAY_W'(ev.way) ||
            ecc_macro != ev.macro || ecc_syndrome != ev.syndrome ||
            ecc_uncorrectable != ev.uncorrectable || ecc_line_addr != ev.line_addr ||
            ecc_recorded != ev.recorded || ecc_last != ev.last ||
            (ev.recorded && ecc_record != ev.record)) begin
          $error(
              "ecc event mismatch: kind %0d/%0d set %0d/%0d way %0d/%0d macro %0d/%0d syndrome %h/%h unc %0d/%0d record %0d:%0d/%0d:%0d last %0d/%0d",
              ecc_kind, ev.kind, ecc_set, ev.set, ecc_way, ev.way, ecc_macro, ev.macro,
              ecc_syndrome, ev.syndrome, ecc_uncorrectable, ev.uncorrectable, ecc_recorded,
              ecc_record, ev.recorded, ev.record, ecc_last, ev.last);
          errors++;
        end
      end
    end
  end

  // records returned without an event, in order
  always @(posedge clk) begin
    if (rst_n && !flushing && done_valid) begin
      records_done++;
      if (done_q.size() == 0) begin
        $error("unexpected record return %0d", done_record);
        errors++;
      end else begin
        bit [RECORD_W-1:0] expected;
        expected = done_q.pop_front();
        if (done_record != expected) begin
          $error("record return mismatch: %0d/%0d", done_record, expected);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !flushing && inj_done) inj_seen++;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // stimulus helpers
  function automatic op_t make_op(bit [2:0] kind, int set, int way);
    op_t op;
    op.kind = kind;
    op.set = set;
    op.way = way;
    op.macro_mask = 4'hf;
    for (int i = 0; i < 16; i++) op.wdata[i*32+:32] = $urandom();
    op.wmask = '1;
    op.line_addr = {$urandom(), 2'($urandom())};
    op.respond = 1'b1;
    op.port = 2'($urandom());
    op.index = 7'($urandom());
    op.poison = 1'b0;
    return op;
  endfunction

  function automatic int random_set();
    return set_pool[$urandom_range(set_pool.size()-1)];
  endfunction

  function automatic int random_way();
    return $urandom_range(NUM_WAYS - 1);
  endfunction

  function automatic bit [63:0] random_wmask();
    bit [63:0] mask = '0;
    int start;
    int length;
    case ($urandom_range(
        5
    ))
      0: mask = '1;
      1: mask[$urandom_range(63)] = 1'b1;
      2: begin
        start  = $urandom_range(63);
        length = $urandom_range(64 - start, 1);
        for (int i = 0; i < length; i++) mask[start+i] = 1'b1;
      end
      3: mask = {$urandom(), $urandom()};
      4: mask[$urandom_range(3)*16+:16] = 16'hffff;
      default: mask = '0;
    endcase
    return mask;
  endfunction

  task automatic send(op_t op);
    gen_q.push_back(op);
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (gen_q.size() != 0 || delay_q.size() != 0 || rsp_q.size() != 0 || vic_q.size() != 0 ||
           event_q.size() != 0 || done_q.size() != 0 || cycle - last_drive <= DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) begin
        $error("outputs missing: %0d responses, %0d victims, %0d events, %0d records",
               rsp_q.size(), vic_q.size(), event_q.size(), done_q.size());
        errors++;
        rsp_q.delete();
        vic_q.delete();
        event_q.delete();
        done_q.delete();
        gen_q.delete();
      end
    end
  endtask

  // arm injection for the next written macro, then send op, which must write
  task automatic inject(bit [63:0] mask, op_t op, bit second_write);
    wait_idle();
    @(posedge clk);
    inj_arm  <= 1'b1;
    inj_mask <= mask;
    inj_pending = 1'b1;
    inj_pending_mask = mask;
    @(posedge clk);
    send(op);
    wait_idle();
    if (second_write) begin
      op_t again = make_op(WRITE, random_set(), random_way());
      send(again);
      wait_idle();
    end
    if (inj_pending) begin
      $error("injection not taken by its write");
      errors++;
      inj_pending = 1'b0;
    end
    @(posedge clk);
    inj_arm <= 1'b0;
    @(posedge clk);
    if (inj_seen != inj_expected) begin
      $error("inj_done pulses %0d, expected %0d", inj_seen, inj_expected);
      errors++;
      inj_seen = inj_expected;
    end
  endtask

  function automatic bit [63:0] one_bit();
    bit [63:0] mask = '0;
    mask[$urandom_range(63)] = 1'b1;
    return mask;
  endfunction

  function automatic bit [63:0] two_bits();
    bit [63:0] mask = '0;
    int first = $urandom_range(63);
    int second = (first + $urandom_range(63, 1)) % 64;
    mask[first]  = 1'b1;
    mask[second] = 1'b1;
    return mask;
  endfunction

  // tests
  task automatic fill_pool();
    foreach (set_pool[i]) begin
      for (int way = 0; way < NUM_WAYS; way++) send(make_op(WRITE, set_pool[i], way));
    end
    wait_idle();
  endtask

  task automatic read_pool();
    foreach (set_pool[i]) begin
      for (int way = 0; way < NUM_WAYS; way++) send(make_op(READ, set_pool[i], way));
    end
    wait_idle();
  endtask

  task automatic test_latency();
    int first_check = unloaded_checks;
    for (int i = 0; i < 8; i++) begin
      wait_idle();
      send(make_op(READ, random_set(), random_way()));
    end
    wait_idle();
    if (unloaded_checks - first_check != 8) begin
      $error("latency checked on %0d of 8 reads", unloaded_checks - first_check);
      errors++;
    end
  endtask

  task automatic test_alignment();
    for (int start = 0; start < 64; start++) begin
      op_t op = make_op(WRITE, random_set(), random_way());
      int  length = $urandom_range(64 - start, 1);
      if (start % 3 == 0) length = 1;
      op.wmask = '0;
      for (int i = 0; i < length; i++) op.wmask[start+i] = 1'b1;
      send(op);
      op.kind = READ;
      send(op);
    end
    wait_idle();
  endtask

  task automatic test_errors();
    op_t op;
    int  set = random_set();
    int  way = random_way();

    // single-bit errors in all four macros, then read, victim, scrub and read again
    inject(one_bit(), make_op(WRITE, set, way), 1'b0);
    send(make_op(READ, set, way));
    send(make_op(VICTIM, set, way));
    send(make_op(SCRUB, set, way));
    send(make_op(READ, set, way));
    wait_idle();

    // double-bit errors: read fails, victim poisoned, partial write cancelled, scrub leaves it
    inject(two_bits(), make_op(WRITE, set, way), 1'b1);
    send(make_op(READ, set, way));
    send(make_op(VICTIM, set, way));
    op = make_op(WRITE, set, way);
    op.wmask = 64'h0000_ffff_0000_00f0;
    send(op);
    send(make_op(SCRUB, set, way));
    send(make_op(READ, set, way));
    op = make_op(WRITE, set, way);
    op.respond = 1'b0;
    op.wmask = 64'h0000_0000_0000_0100;
    send(op);
    send(make_op(READ, set, way));
    wait_idle();

    // a full write clears the errors
    send(make_op(WRITE, set, way));
    send(make_op(READ, set, way));
    wait_idle();

    // single-bit error corrected and written back by a partial write
    inject(one_bit(), make_op(WRITE, set, way), 1'b0);
    op = make_op(WRITE, set, way);
    op.wmask = 64'h00ff_0000_0f00_0001;
    send(op);
    send(make_op(READ, set, way));
    wait_idle();

    // injection taken by a read-modify-write
    op = make_op(WRITE, set, way);
    op.wmask = 64'h0000_0003_ffff_0000;
    inject(two_bits(), op, 1'b0);
    send(make_op(READ, set, way));
    wait_idle();

    // scrub as the injecting write: single-bit error scrubbed, the rewrite gets a new one
    inject(one_bit(), make_op(WRITE, set, way), 1'b0);
    op = make_op(SCRUB, set, way);
    op.macro_mask = 4'b0101;
    inject(one_bit(), op, 1'b0);
    send(make_op(READ, set, way));
    send(make_op(SCRUB, set, way));
    send(make_op(READ, set, way));
    wait_idle();

    // four events per read, back to back, fill the event queue
    inject(one_bit(), make_op(WRITE, set, way), 1'b0);
    for (int i = 0; i < 24; i++) send(make_op(i % 3 == 2 ? VICTIM : READ, set, way));
    wait_idle();

    // a late write and an early write in one cycle: only the older takes the injection
    wait_idle();
    @(posedge clk);
    inj_arm  <= 1'b1;
    inj_mask <= one_bit();
    @(posedge clk);
    inj_pending = 1'b1;
    inj_pending_mask = inj_mask;
    op = make_op(WRITE, set, way);
    op.macro_mask = 4'b0001;
    op.wmask = 64'h0000_0000_0000_0ff0;
    send(op);
    send(make_op(READ, set, (way + 1) % NUM_WAYS));
    send(make_op(READ, set, (way + 2) % NUM_WAYS));
    op = make_op(WRITE, set, (way + 3) % NUM_WAYS);
    op.macro_mask = 4'b1110;
    send(op);
    send(make_op(READ, set, way));
    send(make_op(READ, set, (way + 3) % NUM_WAYS));
    wait_idle();
    @(posedge clk);
    inj_arm <= 1'b0;
    @(posedge clk);

    // poison flag on reads and victims
    op = make_op(READ, set, way);
    op.poison = 1'b1;
    send(op);
    op.kind = VICTIM;
    send(op);
    wait_idle();
  endtask

  // two reads of one way in flight, only the younger or only the older failing: the events
  // carry the failing read's record and the clean read returns its own
  task automatic test_record_pairs();
    int  set = random_set();
    int  way = random_way();
    op_t op;
    send(make_op(WRITE, set, way));
    wait_idle();
    op = make_op(WRITE, set, way);
    op.macro_mask = 4'b0010;
    inject(two_bits(), op, 1'b0);
    for (int younger = 0; younger < 2; younger++) begin
      op = make_op(READ, set, way);
      op.macro_mask = younger != 0 ? 4'b0001 : 4'b0010;
      send(op);
      op = make_op(READ, set, way);
      op.macro_mask = younger != 0 ? 4'b0010 : 4'b0001;
      send(op);
      wait_idle();
    end
    send(make_op(WRITE, set, way));
    wait_idle();
  endtask

  task automatic seed_errors(int count);
    for (int i = 0; i < count; i++) begin
      op_t op = make_op(WRITE, random_set(), random_way());
      op.macro_mask = 4'($urandom_range(15, 1));
      inject($urandom_range(1) != 0 ? one_bit() : two_bits(), op, 1'b0);
    end
  endtask

  // reads with single-bit errors in every macro, then write-only operations and a clean read
  // Write-only operations report no errors, so they never wait for event room, and the read
  // behind them is answered d+3 after issue as when unloaded.
  task automatic test_event_room();
    int set = set_pool[0];
    int other = set_pool[1];
    for (int writes = 0; writes <= 8; writes++) begin
      inject(one_bit(), make_op(WRITE, set, 0), 1'b0);
      for (int i = 0; i < 3; i++) send(make_op(READ, set, 0));
      for (int i = 0; i < writes; i++) send(make_op(WRITE, other, 0));
      send(make_op(READ, other, NUM_WAYS - 1));
      wait_idle();
      if (last_latency > 3) begin
        $error("read behind %0d writes answered %0d cycles after issue", writes, last_latency);
        errors++;
      end
      send(make_op(WRITE, set, 0));
      wait_idle();
    end
  endtask

  // A scrub of a corrected macro loads its rewrite three cycles after issue. A full write of the
  // same macro issued in any of the next three cycles must not be undone by that late write.
  task automatic test_scrub_write();
    op_t op;
    int  set = set_pool[$];
    rate = 100;
    for (int gap = 0; gap < 4; gap++) begin
      for (int backlog = 0; backlog < 2; backlog++) begin
        int way = (gap + backlog) % NUM_WAYS;
        inject(one_bit(), make_op(WRITE, set, way), 1'b0);

        // reads of another set make the queue issue back to back
        if (backlog != 0) begin
          for (int i = 0; i < 4; i++) send(make_op(READ, set_pool[0], i % NUM_WAYS));
        end

        op = make_op(SCRUB, set, way);
        op.macro_mask = 4'b0001;
        send(op);
        for (int i = 0; i < gap; i++) send(make_op(READ, set_pool[0], i % NUM_WAYS));
        op = make_op(WRITE, set, way);
        op.respond = backlog != 0;
        send(op);
        send(make_op(READ, set, way));
        wait_idle();
      end
    end
  endtask

  task automatic test_random(int count);
    for (int i = 0; i < count; i++) begin
      int  pick = $urandom_range(99);
      op_t op;
      if (i % 500 == 250) begin
        wait_idle();
        seed_errors(4);
        rate = $urandom_range(1) != 0 ? 100 : 40;
      end
      if (pick < 35) op = make_op(READ, random_set(), random_way());
      else if (pick < 70) op = make_op(WRITE, random_set(), random_way());
      else if (pick < 85) op = make_op(VICTIM, random_set(), random_way());
      else op = make_op(SCRUB, random_set(), random_way());
      if ($urandom_range(3) == 0) op.macro_mask = 4'($urandom());
      if (op.kind == WRITE) op.wmask = random_wmask();
      op.respond = $urandom_range(9) != 0;
      op.poison  = $urandom_range(9) == 0;
      send(op);
      while (gen_q.size() > 16) @(posedge clk);
    end
    wait_idle();
  endtask

  // reset in mid-traffic, then rewrite the lines that operations in flight may have changed
  task automatic test_reset();
    rate = 100;
    for (int i = 0; i < 40; i++) begin
      op_t op = make_op(i % 4 == 0 ? READ : WRITE, random_set(), random_way());
      if (op.kind == WRITE) op.wmask = random_wmask();
      send(op);
    end
    repeat (20) @(posedge clk);
    flushing = 1'b1;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    gen_q.delete();
    delay_q.delete();
    delay_due.delete();
    rsp_q.delete();
    vic_q.delete();
    event_q.delete();
    done_q.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    flushing = 1'b0;
    fill_pool();
    read_pool();
  endtask

  initial begin
    if (NUM_SETS > 2) set_pool = {0, 1, 2, NUM_SETS - 1};
    else set_pool = {0, 1};

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    fill_pool();
    read_pool();
    test_latency();
    test_alignment();
    test_errors();
    test_scrub_write();
    test_record_pairs();
    test_event_room();
    seed_errors(8);
    test_random(RANDOM_OPS);
    test_reset();
    rate = 100;
    read_pool();

    if (unloaded_checks == 0) begin
      $error("no unloaded read latency was checked");
      errors++;
    end
    if (inj_seen != inj_expected) begin
      $error("inj_done pulses %0d, expected %0d", inj_seen, inj_expected);
      errors++;
    end
    $display(
        "data unit at %0d sets and %0d ways: %0d responses, %0d victims, %0d events, %0d records returned, %0d injections, %0d latency checks",
        NUM_SETS, NUM_WAYS, responses, victims, events, records_done, inj_seen, unloaded_checks);
    if (errors != 0) $error("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
