// synthetic workloads
localparam int WORK_QUEUE_DEPTH = 8;
localparam int WORK_IDS = 16;
localparam int WORK_COUNTERS = 7;

typedef struct {
  line_addr_t line;
  bit write;
  bit [15:0] signature;
} work_access_t;

work_access_t work_trace[$];

task automatic work_load(string path, int limit);
  int file;
  int fields;
  bit [35:0] line;
  string op;
  bit [15:0] signature;
  string data_class;
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open trace %s", path));
    return;
  end
  while (limit == 0 || work_trace.size() < limit) begin
    work_access_t access;
    fields = $fscanf(file, "%h %s %h %s\n", line, op, signature, data_class);
    if (fields <= 0) break;
    if (fields != 4 || (op != "r" && op != "w")) begin
      fail($sformatf("trace %s: line %0d cannot be read", path, work_trace.size() + 1));
      break;
    end
    access.line = line_addr_t'(line);
    access.write = op == "w";
    access.signature = signature;
    work_trace.push_back(access);
    case (data_class)
      "raw": line_kinds[access.line] = KIND_RAW;
      "2x": line_kinds[access.line] = KIND_2X;
      "4x": line_kinds[access.line] = KIND_4X;
      "zero": line_kinds[access.line] = KIND_ZERO;
      default: fail($sformatf("trace %s: unknown class %s", path, data_class));
    endcase
  end
  $fclose(file);
  if (work_trace.size() == 0) fail($sformatf("trace %s holds no access", path));
endtask

// Accesses go to the ports in turn. A write stores the line's own memory contents, so that its
// class stays the one the trace gave it.
task automatic work_issue(int first, int last);
  for (int i = first; i < last; i++) begin
    txn t;
    int port;
    bit [7:0] id;
    addr_t address;
    line_t data;
    port = i % PORTS;
    id = 8'((i / PORTS) % WORK_IDS);
    address = {work_trace[i].line, 6'd0};
    wait_queue(port, WORK_QUEUE_DEPTH);
    if (work_trace[i].write) begin
      t = new_write(port, id, address, 1, 5, BURST_INCR, 0);
      data = initial_line(work_trace[i].line);
      t.wdata[0] = data[255:0];
      t.wdata[1] = data[511:256];
    end else begin
      t = new_read(port, id, address, 1, 5, BURST_INCR);
    end
    t.user = work_trace[i].signature;
    push(t);
  end
  wait_idle();
endtask

task automatic work_clear_counters();
  for (int b = 0; b < BANKS; b++)
    for (int k = 0; k < WORK_COUNTERS; k++) reg_write(cnt_addr(b, k), 32'h0);
endtask

task automatic test_workload();
  string path;
  int warmup;
  int limit;
  int ctrl;
  longint start_cycle;
  longint counts[WORK_COUNTERS];
  bit [31:0] value;
  longint accesses;
  longint hits;

  need_mix();
  if (!$value$plusargs("trace=%s", path)) fail("the workload test needs +trace=PATH");
  if (!$value$plusargs("warmup=%d", warmup)) warmup = 0;
  if (!$value$plusargs("limit=%d", limit)) limit = 0;
  if (!$value$plusargs("ctrl=%h", ctrl)) ctrl = CTRL_DEFAULT;
  work_load(path, limit);
  if (errors > 0) return;
  if (warmup > work_trace.size()) warmup = work_trace.size();

  start();
  reg_write(REG_CTRL, 32'(ctrl));
  reg_write(REG_SIG_SRC, 32'hf);
  $display("workload %s, %0d accesses, warm-up %0d, CTRL %08h", path, work_trace.size(), warmup,
           ctrl);

  // warm-up
  start_cycle = cycle;
  work_issue(0, warmup);
  $display("MEASURE work_warmup_cycles %0d", cycle - start_cycle);

  // measured phase
  work_clear_counters();
  start_cycle = cycle;
  work_issue(warmup, work_trace.size());
  $display("MEASURE work_cycles %0d", cycle - start_cycle);

  // counters of every bank
  counts = '{default: 0};
  for (int b = 0; b < BANKS; b++)
    for (int k = 0; k < WORK_COUNTERS; k++) begin
      read_counter(b, k, value);
      counts[k] += value;
    end
  accesses = counts[CNT_READ_HIT] + counts[CNT_READ_MISS] + counts[CNT_WRITE_HIT] +
      counts[CNT_WRITE_MISS];
  hits = counts[CNT_READ_HIT] + counts[CNT_WRITE_HIT];
  if (accesses != work_trace.size() - warmup)
    fail($sformatf(
         "counters show %0d accesses, %0d were issued", accesses, work_trace.size() - warmup));
  $display("MEASURE work_accesses %0d", accesses);
  $display("MEASURE work_hits %0d", hits);
  $display("MEASURE work_read_hits %0d", counts[CNT_READ_HIT]);
  $display("MEASURE work_hit_macros %0d", counts[CNT_HIT_MACROS]);
  $display("MEASURE work_fills %0d", counts[CNT_FILL]);
  $display("MEASURE work_writebacks %0d", counts[CNT_WRITEBACK]);
endtask

// dispatch
`HL_TB_TEST("workload", test_workload())
