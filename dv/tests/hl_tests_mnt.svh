// cycles a command or power change may take before the test gives up on it
int mnt_limit = 20000;

// scope of the running command, for the memory check at its completion
typedef struct {
  bit by_range;
  bit [31:0] first_sb;
  bit [31:0] last_sb;
  int first_set;
  int last_set;
  bit [3:0] banks;
  bit everything;
} mnt_scope_t;

mnt_scope_t mnt_scope;
longint mnt_start_cycle;
longint mnt_done_cycle;
int mnt_checked_bytes;
byte unsigned mnt_allowed[addr_t][$];
bit mnt_shadowed[addr_t];

function automatic mnt_scope_t range_scope(addr_t first, addr_t last);
  mnt_scope_t scope;
  scope = '{default: 0};
  scope.by_range = 1;
  scope.first_sb = first[39:8];
  scope.last_sb = last[39:8];
  return scope;
endfunction

function automatic mnt_scope_t set_scope(int first_set, int last_set, bit [3:0] banks);
  mnt_scope_t scope;
  scope = '{default: 0};
  scope.first_set = first_set;
  scope.last_set = last_set;
  scope.banks = banks;
  return scope;
endfunction

function automatic mnt_scope_t all_scope();
  mnt_scope_t scope;
  scope = '{default: 0};
  scope.everything = 1;
  return scope;
endfunction

function automatic bit in_scope(mnt_scope_t scope, line_addr_t line_address);
  addr_t address;
  address = {line_address, 6'd0};
  if (scope.everything) return 1;
  if (scope.by_range) return address[39:8] >= scope.first_sb && address[39:8] <= scope.last_sb;
  return scope.banks[bank_of(
      address
  )] && set_of(
      address
  ) >= scope.first_set && set_of(
      address
  ) <= scope.last_set;
endfunction

// A value may be in memory at completion unless a write whose OKAY B came before the start
// replaced it.
function automatic bit replaced_before(candidate_t entry, addr_t address, longint start_cycle);
  for (int i = 0; i < shadow[address].size(); i++) begin
    txn newer;
    if (shadow[address][i].uid < 0 || shadow[address][i].uid == entry.uid) continue;
    if (!writes_by_uid.exists(shadow[address][i].uid)) continue;
    newer = writes_by_uid[shadow[address][i].uid];
    if (newer.b_time < 0 || newer.b_time >= start_cycle || newer.bresp != RESP_OKAY) continue;
    if (write_before(entry.uid, newer)) return 1;
  end
  return 0;
endfunction

// the values allowed are taken at the start too, because the shadow prunes old candidates
function automatic void mnt_snapshot(mnt_scope_t scope);
  mnt_scope = scope;
  mnt_start_cycle = cycle;
  mnt_allowed.delete();
  mnt_shadowed.delete();
  foreach (written_lines[line_address]) begin
    if (!in_scope(scope, line_address)) continue;
    for (int i = 0; i < 64; i++) begin
      addr_t address;
      address = {line_address, 6'(i)};
      if (!shadow.exists(address)) continue;
      mnt_shadowed[address] = 1;
      for (int j = 0; j < shadow[address].size(); j++)
      if (!replaced_before(shadow[address][j], address, cycle))
        mnt_allowed[address].push_back(shadow[address][j].value);
    end
  end
endfunction

function automatic line_t memory_before(line_addr_t line_address, longint before_cycle);
  for (int i = mem_write_log.size() - 1; i >= 0; i--)
  if (mem_write_log[i].line == line_address && mem_write_log[i].cycle < before_cycle)
    return mem_write_log[i].data;
  return initial_line(line_address);
endfunction

// Every write acknowledged before the start must be in memory when the command completes. The
// shadow drops candidates that reads have retired, which a clean may still have written
// back, so the values of every write not acknowledged before the start are added from the writes
// themselves. A byte first written after the start may also still hold what memory held at the
// start, which the shadow loses once that first write is acknowledged and retired.
function automatic void mnt_check_memory(string what);
  int bad;
  byte unsigned late[addr_t][$];
  bad = 0;
  foreach (writes_by_uid[uid]) begin
    txn t;
    t = writes_by_uid[uid];
    if (t.issue_time < 0 || (t.b_time >= 0 && t.b_time < mnt_start_cycle)) continue;
    foreach (t.bytes[address])
    if (in_scope(mnt_scope, address[39:6])) late[address].push_back(t.bytes[address]);
  end

  foreach (written_lines[line_address]) begin
    line_t data;
    line_t at_start;
    if (!in_scope(mnt_scope, line_address)) continue;
    data = mem_line(line_address);
    at_start = memory_before(line_address, mnt_start_cycle);
    for (int i = 0; i < 64; i++) begin
      addr_t address;
      byte unsigned value;
      bit allowed;
      address = {line_address, 6'(i)};
      if (!shadow.exists(address)) continue;
      if (unsettled.exists(line_address) && unsettled[line_address][i]) continue;
      value   = data[8*i+:8];
      allowed = !mnt_shadowed.exists(address) && value == at_start[8*i+:8];
      if (mnt_allowed.exists(address))
        for (int j = 0; j < mnt_allowed[address].size(); j++)
        if (mnt_allowed[address][j] == value) allowed = 1;
      if (late.exists(address))
        for (int j = 0; j < late[address].size(); j++) if (late[address][j] == value) allowed = 1;
      for (int j = 0; j < shadow[address].size(); j++) begin
        if (shadow[address][j].value == value && !replaced_before(
                shadow[address][j], address, mnt_start_cycle
            ))
          allowed = 1;
      end
      mnt_checked_bytes++;
      if (!allowed) begin
        if (bad < 4)
          fail($sformatf(
               "%s started at %0d, done at %0d: memory byte %010h is %02x, candidates%s",
               what,
               mnt_start_cycle,
               mnt_done_cycle,
               address,
               value,
               candidate_text(
                   address
               )
               ));
        bad++;
      end
    end
  end
  if (bad > 0) fail($sformatf("%s: %0d memory bytes miss an acknowledged write", what, bad));
endfunction

// An invalidate drops dirty data, so the shadow of its scope becomes what memory holds. Only
// for scopes that no traffic touches while the command runs.
function automatic void settle_to_memory(mnt_scope_t scope);
  foreach (written_lines[line_address]) begin
    line_t data;
    if (!in_scope(scope, line_address)) continue;
    data = mem_line(line_address);
    for (int i = 0; i < 64; i++) begin
      addr_t address;
      candidate_t entry;
      address = {line_address, 6'(i)};
      if (!shadow.exists(address)) continue;
      entry.uid   = -1;
      entry.value = data[8*i+:8];
      entry.dead  = NEVER;
      shadow[address].delete();
      shadow[address].push_back(entry);
    end
  end
endfunction

// command sequences
addr_t mnt_first;
addr_t mnt_last;

task automatic mnt_range_prepare(addr_t first, addr_t last);
  reg_write(REG_MNT_BASE_LO, {first[31:8], 8'h00});
  reg_write(REG_MNT_BASE_HI, 32'(first[39:32]));
  reg_write(REG_MNT_LIMIT_LO, {last[31:8], 8'h00});
  reg_write(REG_MNT_LIMIT_HI, 32'(last[39:32]));
  mnt_first = first;
  mnt_last  = last;
endtask

task automatic mnt_range_go(int op);
  mnt_snapshot(range_scope(mnt_first, mnt_last));
  reg_write(REG_MNT_CTRL, MNT_START | MNT_RANGE | 32'(op));
endtask

task automatic mnt_range_start(int op, addr_t first, addr_t last);
  mnt_range_prepare(first, last);
  mnt_range_go(op);
endtask

task automatic mnt_set_way_start(int op, int first_set, int last_set, bit [15:0] ways,
                                 bit [3:0] banks);
  reg_write(REG_MNT_SETS, 32'(first_set) | (32'(last_set) << 16));
  reg_write(REG_MNT_WAYS, 32'(ways) | (32'(banks) << 16));
  mnt_snapshot(set_scope(first_set, last_set, banks));
  reg_write(REG_MNT_CTRL, MNT_START | 32'(op));
endtask

// Completion is taken from irq, so IRQ_ENABLE must hold only the done bits. The check runs in
// the cycle irq rises, before later write-backs can land.
task automatic wait_done(int status_bit, string what, bit check_memory);
  bit [31:0] data;
  longint waited;
  waited = 0;
  while (irq !== 1'b1 && waited < mnt_limit) begin
    @(posedge clk);
    waited++;
  end
  mnt_done_cycle = cycle;
  if (irq !== 1'b1) begin
    fail($sformatf("%s started at %0d not done after %0d cycles", what, mnt_start_cycle, mnt_limit
         ));
    return;
  end
  if (check_memory) mnt_check_memory(what);
  reg_read(REG_IRQ_STATUS, data);
  if (!data[status_bit])
    fail($sformatf("%s: irq high, IRQ_STATUS %08h without bit %0d", what, data, status_bit));
  reg_read(status_bit == IRQ_MNT_DONE ? REG_MNT_CTRL : REG_PWR_CTRL, data);
  if (data[31]) fail($sformatf("%s: START still reads 1 after completion", what));
  reg_write(REG_IRQ_STATUS, 32'h1 << status_bit);
  tick(2);
  if (irq !== 1'b0) fail($sformatf("%s: irq still high after the done bit was cleared", what));
endtask

task automatic mnt_range_wait(int op, bit check_memory = 1);
  wait_done(IRQ_MNT_DONE, $sformatf("range command %0d %010h-%010h", op, mnt_first, mnt_last),
            check_memory && op != MNT_INVALIDATE);
  if (op == MNT_INVALIDATE) settle_to_memory(mnt_scope);
endtask

task automatic mnt_range(int op, addr_t first, addr_t last, bit check_memory = 1);
  seq_note_command("mnt_range", op, 64'(first), 64'(last));
  mnt_range_start(op, first, last);
  mnt_range_wait(op, check_memory);
endtask

task automatic mnt_set_way(int op, int first_set, int last_set, bit [15:0] ways, bit [3:0] banks,
                           bit check_memory = 1);
  bit all_ways;
  all_ways = (ways & way_mask()) == way_mask();
  seq_note_command("mnt_set_way", op, 64'(first_set), 64'(last_set), 32'(ways), 32'(banks));
  mnt_set_way_start(op, first_set, last_set, ways, banks);
  wait_done(IRQ_MNT_DONE, $sformatf(
            "set and way command %0d sets %0d-%0d ways %04h banks %0h",
            op,
            first_set,
            last_set,
            ways,
            banks
            ), check_memory && all_ways && op != MNT_INVALIDATE);
  if (op == MNT_INVALIDATE && all_ways) settle_to_memory(mnt_scope);
endtask

task automatic pwr_start(bit [15:0] ways_off);
  mnt_snapshot(all_scope());
  reg_write(REG_PWR_CTRL, MNT_START | 32'(ways_off));
endtask

// With every way powered down nothing stays in the cache, so all of memory is checked.
task automatic pwr_change(bit [15:0] ways_off);
  bit [31:0] data;
  bit every_way;
  every_way = (ways_off & way_mask()) == way_mask();
  pwr_start(ways_off);
  wait_done(IRQ_PWR_DONE, $sformatf("power change to ways off %04h", ways_off), every_way);
  reg_read(REG_PWR_STATUS, data);
  if (data[15:0] != (ways_off & way_mask()))
    fail($sformatf("PWR_STATUS %04h after a change to %04h", data[15:0], ways_off));
endtask

task automatic mnt_expect_status(bit [31:0] expected, string what);
  bit [31:0] data;
  reg_read(REG_MNT_STATUS, data);
  if (data[1:0] != expected[1:0])
    fail($sformatf("%s: MNT_STATUS %08h, expected %08h", what, data, expected));
  reg_write(REG_MNT_STATUS, 32'h3);
endtask

// a test whose completions compared no memory byte has checked nothing
function automatic void mnt_report();
  note($sformatf("memory checked at completions: %0d bytes", mnt_checked_bytes));
  if (mnt_checked_bytes == 0) fail("no memory byte was checked at a completion");
endfunction

task automatic mnt_begin();
  start();
  reg_write(REG_IRQ_ENABLE, IRQ_DONE_BITS);
endtask

function automatic addr_t sb_addr_of(addr_t address);
  return {address[39:8], 8'h00};
endfunction

task automatic count_all(int counter, output longint total);
  bit [31:0] value;
  total = 0;
  for (int b = 0; b < BANKS; b++) begin
    read_counter(b, counter, value);
    total += value;
  end
endtask

// dirty lines with random strobes, from every port
task automatic dirty_lines(addr_t lines[$]);
  txn t;
  foreach (lines[i]) begin
    t = write_line(i % PORTS, lines[i], i % 3 == 0 ? 0 : 1);
    wait_queue(i % PORTS, 8);
  end
  wait_idle();
endtask

// commands, mask changes and power changes under four-port traffic
task automatic test_mnt_use_case();
  int count;
  int lines;
  addr_t base;
  addr_t window_last;
  if (!$value$plusargs("count=%d", count)) count = 300;
  base = 40'h07_0000_0000;
  lines = 8 * NUM_SETS * NUM_WAYS;
  window_last = base + 40'(lines) * 64 - 1;
  mnt_begin();
  random_backpressure(50);
  memory_backpressure(70);
  fork
    random_traffic(count, base, lines, 50, 16);
    begin
      for (int round = 0; round < 2; round++) begin
        addr_t first;
        addr_t last;
        int port;
        tick(200 + $urandom % 300);
        first = base + 40'($urandom % (lines / 2)) * 64;
        last  = first + 40'($urandom % (lines / 2)) * 64;
        mnt_range(MNT_CLEAN, first, last);
        port = $urandom % PORTS;
        reg_write(REG_PART_MASK + 12'(4 * port), $urandom & way_mask());
        mnt_range(MNT_CLEAN_INVALIDATE, base, window_last);
        reg_write(REG_PART_MASK + 12'(4 * port), way_mask());
        pwr_change(16'h1 << ($urandom % NUM_WAYS));
        tick($urandom % 200);
        pwr_change(16'h0);
      end
    end
  join
  mnt_expect_status(0, "use case");

  // nothing acknowledged may be missing from memory after a clean of the whole window
  mnt_range(MNT_CLEAN, base, window_last);
  final_readback();
  mnt_report();
endtask

// a range clean racing a partition change that empties the mask of a port streaming misses
task automatic test_mnt_mask_race();
  addr_t base;
  mnt_begin();
  memory_backpressure(80);
  for (int delay = 0; delay < 8; delay++) begin
    txn t;
    addr_t first;
    addr_t last;
    base  = 40'h08_0000_0000 + 40'(delay) * 40'h10_0000;
    first = base;
    last  = base + 40'(32 * 256) - 1;
    fork
      for (int i = 0; i < 32; i++) begin
        t = i % 3 == 2 ? read_line(1, base + 40'(i) * 64) :
            write_line(1, base + 40'(i) * 64, i % 2);
        t = write_line(2, base + 40'(4096 + i * 64), 1);
        wait_queue(1, 6);
      end
      begin
        tick(60 + 8 * delay);
        mnt_range_start(MNT_CLEAN, first, last);
        tick(delay);
        reg_write(REG_PART_MASK + 12'h4, 32'h0);
        wait_done(IRQ_MNT_DONE, $sformatf("range clean with mask change after %0d", delay), 1);
        reg_write(REG_PART_MASK + 12'h4, way_mask());
      end
    join
    wait_idle();
    mnt_range(MNT_CLEAN, first, base + 40'h2000 + 40'(32 * 256) - 1);
  end
  mnt_expect_status(0, "mask race");
  final_readback();
  mnt_report();
endtask

// partial writes merged into an MSHR just before a clean of their set or range, and writes to
// dirty compressed lines one cycle apart from a range clean
task automatic test_mnt_merge_race();
  mnt_begin();
  mem_cfg[0].latency = 200;
  mem_cfg[1].latency = 200;
  for (int round = 0; round < 8; round++) begin
    txn miss;
    txn merged;
    addr_t line;
    int bank;
    bank = round % BANKS;
    line = line_at(bank, 3 + round % 4, 400 + round);
    miss = read_line(0, line);
    tick(4);
    merged = write_burst(1, 8'h1, line + 40'(8 * round), 0, 3, BURST_INCR, 0);
    wait_txn(merged);
    if (!miss.done && round == 0) note("write acknowledged while its read miss is in flight");
    if (round % 2 == 0) mnt_range(MNT_CLEAN, sb_addr_of(line), sb_addr_of(line));
    else mnt_set_way(MNT_CLEAN, set_of(line), set_of(line), 16'hffff, 4'(1 << bank));
    wait_idle();
  end
  mem_cfg[0].latency = 64;
  mem_cfg[1].latency = 64;

  // a write miss that is acknowledged at its merge, with no read in front of it
  for (int round = 0; round < 4; round++) begin
    txn t;
    addr_t line;
    line = line_at(round, 9, 420 + round);
    t = write_burst(round, 8'h2, line + 40'h10, 1, 2, BURST_INCR, 1);
    wait_txn(t);
    mnt_range(MNT_CLEAN_INVALIDATE, sb_addr_of(line), sb_addr_of(line));
  end

  // dirty compressed lines written one cycle around a range clean
  if (mix_on) begin
    reg_write(REG_CTRL, CTRL_ZERO_EN | CTRL_COMP_ON);
    for (int delay = 0; delay < 6; delay++) begin
      txn t;
      addr_t line;
      int kinds[4];
      int tag;
      kinds = '{KIND_4X, -1, -1, -1};
      tag = find_superblock(delay % BANKS, 6, kinds, 500 + 50 * delay);
      line = line_at(delay % BANKS, 6, tag, 0);
      t = write_line_data(0, line, kind_data($urandom, KIND_4X));
      wait_txn(t);
      wait_idle();
      mnt_range_prepare(sb_addr_of(line), sb_addr_of(line));
      fork
        begin
          tick(delay);
          t = write_burst(2, 8'h3, line + 40'h4, 0, 2, BURST_INCR, 0);
        end
        begin
          tick(3);
          mnt_range_go(MNT_CLEAN);
          mnt_range_wait(MNT_CLEAN);
        end
      join
      wait_idle();
      mnt_range(MNT_CLEAN, sb_addr_of(line), sb_addr_of(line));
    end
  end
  mnt_expect_status(0, "merge race");
  final_readback();
  mnt_report();
endtask

// Commands keep going under full read-hit load, one admission in eight cycles per bank. The
// lines stay clean, so that no write-back takes the victim buffer and every wait in the log is
// explained by a request to the same superblock or set.
bit mnt_load_stop;
bit mnt_load_writes;

task automatic hit_load(int port);
  while (!mnt_load_stop) begin
    txn t;
    addr_t line;
    line = line_at($urandom % BANKS, $urandom % NUM_SETS, $urandom % NUM_WAYS);
    if (mnt_load_writes && $urandom % 2) t = write_line(port, line);
    else t = read_line(port, line);
    wait_queue(port, 8);
  end
endtask

task automatic mnt_replay_commands();
  foreach (seq_commands[i]) begin
    seq_command_t command;
    command = seq_commands[i];
    while (cycle < command.at) @(posedge clk);
    if (command.kind == "reg") reg_write(12'(command.first), 32'(command.last));
    else if (command.kind == "mnt_range")
      mnt_range(command.op, addr_t'(command.first), addr_t'(command.last));
    else
      mnt_set_way(command.op, int'(command.first), int'(command.last), 16'(command.ways),
                  4'(command.banks));
  end
endtask

// With +replay the traffic and commands come from a file written with +record.
task automatic mnt_load_replay(string path);
  seq_load(path);
  mnt_begin();
  fork
    seq_replay_traffic();
    mnt_replay_commands();
  join
  wait_idle();
  if (seq_draws_short > 0)
    note($sformatf("%0d memory draws beyond the sequence were random", seq_draws_short));
  mnt_expect_status(0, "load replay");
  final_readback();
  mnt_report();
endtask

task automatic test_mnt_load();
  longint took;
  string  path;
  if ($value$plusargs("replay=%s", path)) begin
    mnt_load_replay(path);
    return;
  end
  seq_record_start("mnt-load");
  mnt_begin();
  seq_note_command("reg", 0, 64'(REG_CTRL), 64'(CTRL_COMP_OFF));
  reg_write(REG_CTRL, CTRL_COMP_OFF);

  // one 64 B line in every way of every set
  for (int b = 0; b < BANKS; b++)
    for (int s = 0; s < NUM_SETS; s++)
      for (int w = 0; w < NUM_WAYS; w++) begin
        txn t;
        t = read_line(b, line_at(b, s, w));
        wait_queue(b, 8);
      end
  wait_idle();

  mnt_load_stop   = 0;
  mnt_load_writes = 0;
  fork
    hit_load(0);
    hit_load(1);
    hit_load(2);
    hit_load(3);
    begin
      tick(200);
      mnt_set_way(MNT_CLEAN, 0, NUM_SETS - 1, 16'hffff, 4'hf);
      took = mnt_done_cycle - mnt_start_cycle;
      $display("MEASURE mnt_window start=%0d end=%0d ops_per_bank=%0d cycles=%0d", mnt_start_cycle,
               mnt_done_cycle, NUM_SETS * NUM_WAYS, took);
      tick(100);
      mnt_range(MNT_CLEAN, sb_addr_of(line_at(0, 0, 0)), sb_addr_of(
                line_at(0, NUM_SETS - 1, NUM_WAYS - 1)));
      $display("MEASURE mnt_window start=%0d end=%0d range=1 cycles=%0d", mnt_start_cycle,
               mnt_done_cycle, mnt_done_cycle - mnt_start_cycle);

      // with writes the cleans write back, and they must still complete
      mnt_load_writes = 1;
      tick(300);
      mnt_set_way(MNT_CLEAN, 0, NUM_SETS - 1, 16'hffff, 4'hf);
      mnt_range(MNT_CLEAN_INVALIDATE, sb_addr_of(line_at(0, 0, 0)), sb_addr_of(
                line_at(0, NUM_SETS - 1, NUM_WAYS - 1)));
      tick(100);
      mnt_load_stop = 1;
    end
  join
  wait_idle();
  seq_record_stop();
  mnt_expect_status(0, "load");
  final_readback();
  mnt_report();
endtask

// a dirty victim waits for the W channel while a range clean of its superblock finds nothing in
// the tags, and the clean must wait for its B
task automatic test_mnt_victim_wait();
  mnt_begin();
  for (int round = 0; round < 4; round++) begin
    addr_t line;
    int master;
    int waited;
    line   = line_at(round, 2 + round, 1000 + round);
    master = round / 2;
    write_line_sync(round, line, 1);
    wait_idle();
    tick(200);

    // fills of other superblocks evict it while W is stalled
    mem_cfg[master].w_ready_pct = 0;
    waited = 0;
    for (int i = 0; i < 3 * NUM_WAYS && mem_writes_open[master] == 0; i++)
    read_line_sync(round, line_at(round, 2 + round, 1100 + 16 * round + i));
    while (mem_writes_open[master] == 0 && waited < 400) begin
      tick(1);
      waited++;
    end
    if (mem_writes_open[master] == 0) fail($sformatf("line %010h was not evicted", line));

    mnt_range_start(MNT_CLEAN, sb_addr_of(line), sb_addr_of(line));
    tick(600);
    if (irq) fail($sformatf("range clean of %010h done while its write-back waits for W", line));
    mem_cfg[master].w_ready_pct = 100;
    mnt_range_wait(MNT_CLEAN);
    if (count_write_backs(line[39:6]) == 0) fail($sformatf("line %010h never written back", line));
  end
  mnt_expect_status(0, "victim wait");
  final_readback();
  mnt_report();
endtask

// registers, empty commands, ranges over banks, rejections and the interrupt
task automatic test_mnt_range();
  addr_t lines[$];
  addr_t first;
  addr_t last;
  longint hits_before;
  longint hits_after;
  bit [31:0] data;
  mnt_begin();

  // register fields
  reg_write(REG_MNT_SETS, 32'hffff_ffff);
  reg_expect(REG_MNT_SETS, (32'(NUM_SETS - 1) << 16) | 32'(NUM_SETS - 1));
  reg_write(REG_MNT_WAYS, 32'hffff_ffff);
  reg_expect(REG_MNT_WAYS, 32'h000f_0000 | way_mask());
  reg_write(REG_MNT_BASE_LO, 32'hffff_ffff);
  reg_expect(REG_MNT_BASE_LO, 32'hffff_ff00);
  reg_write(REG_MNT_BASE_HI, 32'hffff_ffff);
  reg_expect(REG_MNT_BASE_HI, 32'h0000_00ff);
  reg_write(REG_MNT_LIMIT_LO, 32'h1234_56ff);
  reg_expect(REG_MNT_LIMIT_LO, 32'h1234_5600);
  reg_write(REG_MNT_LIMIT_HI, 32'h0000_0012);
  reg_expect(REG_MNT_LIMIT_HI, 32'h0000_0012);
  reg_expect(REG_MNT_STATUS, 32'h0);
  reg_expect(REG_PWR_STATUS, 32'h0);

  // empty commands complete at once
  mnt_range(MNT_CLEAN, 40'h10_0000_1000, 40'h10_0000_0f00);
  mnt_set_way(MNT_CLEAN, 3, 2, 16'hffff, 4'hf);
  mnt_set_way(MNT_CLEAN, 0, NUM_SETS - 1, 16'h0, 4'hf);
  mnt_set_way(MNT_CLEAN, 0, NUM_SETS - 1, 16'hffff, 4'h0);
  mnt_range(MNT_CLEAN_INVALIDATE, 40'h10_0000_0000, 40'h10_0000_ff00);

  // sixteen superblocks in a row cover all four banks
  first = 40'h11_0000_0000;
  last  = first + 40'(16 * 256) - 1;
  for (int i = 0; i < 64; i++) lines.push_back(first + 40'(64 * i));
  dirty_lines(lines);
  mnt_range(MNT_CLEAN, first, last);

  // cleaned lines stay resident
  count_all(CNT_READ_HIT, hits_before);
  foreach (lines[i]) read_line_sync(i % PORTS, lines[i]);
  count_all(CNT_READ_HIT, hits_after);
  if (hits_after - hits_before != 64)
    fail($sformatf("%0d of 64 cleaned lines hit", hits_after - hits_before));

  // part of a range, then the rest, with new writes between
  dirty_lines(lines);
  mnt_range(MNT_CLEAN_INVALIDATE, first, first + 40'(5 * 256) - 1);
  dirty_lines(lines);
  mnt_range(MNT_CLEAN, first + 40'(3 * 256), last);
  mnt_expect_status(0, "range commands");

  // a second START while a command runs, START with OP 0, and a power START are rejected
  dirty_lines(lines);
  memory_backpressure(20);
  mnt_set_way_start(MNT_CLEAN, 0, NUM_SETS - 1, 16'hffff, 4'hf);
  reg_write(REG_MNT_CTRL, MNT_START | MNT_RANGE | MNT_INVALIDATE);
  reg_read(REG_MNT_CTRL, data);
  if (!data[31]) fail("START reads 0 while a command runs");
  reg_write(REG_PWR_CTRL, MNT_START | 32'h1);
  wait_done(IRQ_MNT_DONE, "command with rejected starts", 1);
  memory_backpressure(100);
  reg_expect(REG_PWR_STATUS, 32'h0);
  mnt_expect_status(MNT_STATUS_REJECTED, "second START");
  reg_write(REG_MNT_CTRL, MNT_START);
  mnt_expect_status(MNT_STATUS_REJECTED, "START with OP 0");
  reg_read(REG_IRQ_STATUS, data);
  if (data[IRQ_MNT_DONE] || data[IRQ_PWR_DONE])
    fail($sformatf("rejected starts set IRQ_STATUS %08h", data));

  // the done bit raises irq only when enabled
  reg_write(REG_IRQ_ENABLE, 32'h0);
  mnt_range_start(MNT_CLEAN, first, last);
  tick(2000);
  if (irq) fail("irq high with MNT_DONE disabled");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_MNT_DONE, 32'h1 << IRQ_MNT_DONE);
  reg_expect(REG_MNT_CTRL, 32'h0, MNT_START);
  reg_write(REG_IRQ_ENABLE, IRQ_DONE_BITS);
  tick(2);
  if (!irq) fail("irq low with MNT_DONE pending and enabled");
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_MNT_DONE);
  final_readback();
  mnt_report();
endtask

// set and way commands, invalidate and clean-and-invalidate
task automatic test_mnt_set_way();
  addr_t lines[$];
  longint misses_before;
  longint misses_after;
  mnt_begin();
  for (int b = 0; b < BANKS; b++)
    for (int s = 0; s < NUM_SETS; s++) lines.push_back(line_at(b, s, 600 + s % 3, s % 4));

  // clean of some sets and ways, then of whole sets
  dirty_lines(lines);
  mnt_set_way(MNT_CLEAN, 2, 5, 16'h3, 4'b0101);
  mnt_set_way(MNT_CLEAN, 0, NUM_SETS - 1, 16'hffff, 4'b0011);
  mnt_set_way(MNT_CLEAN, 0, NUM_SETS / 2, 16'hffff, 4'b1100);

  // invalidate drops the writes since the clean, and reads return memory's data
  dirty_lines(lines);
  mnt_set_way(MNT_INVALIDATE, 0, NUM_SETS - 1, 16'hffff, 4'hf);
  count_all(CNT_READ_MISS, misses_before);
  foreach (lines[i]) read_line_sync(i % PORTS, lines[i]);
  count_all(CNT_READ_MISS, misses_after);
  if (misses_after - misses_before != lines.size())
    fail($sformatf("%0d of %0d invalidated lines missed", misses_after - misses_before, lines.size()
         ));

  // clean-and-invalidate keeps the data and empties the sets
  dirty_lines(lines);
  mnt_set_way(MNT_CLEAN_INVALIDATE, 0, NUM_SETS - 1, 16'hffff, 4'hf);
  count_all(CNT_READ_MISS, misses_before);
  foreach (lines[i]) read_line_sync(i % PORTS, lines[i]);
  count_all(CNT_READ_MISS, misses_after);
  if (misses_after - misses_before != lines.size())
    fail($sformatf(
         "%0d of %0d lines missed after clean-and-invalidate",
         misses_after - misses_before,
         lines.size()
         ));

  // invalidate by range of a line cleaned and written again keeps the first write only
  dirty_lines(lines);
  mnt_range(MNT_CLEAN, sb_addr_of(lines[0]), sb_addr_of(lines[7]));
  dirty_lines(lines);
  mnt_range(MNT_INVALIDATE, sb_addr_of(lines[0]), sb_addr_of(lines[7]));
  foreach (lines[i]) read_line_sync(i % PORTS, lines[i]);
  mnt_expect_status(0, "set and way commands");
  final_readback();
  mnt_report();
endtask

// power-down of every way of one port's mask, of every way, and power-up
task automatic test_mnt_power();
  longint misses_before;
  longint misses_after;
  addr_t line;
  bit [31:0] data;
  mnt_begin();
  random_traffic(60, 40'h12_0000_0000, 4 * NUM_SETS * NUM_WAYS, 50, 8);

  // port 1 keeps ways 0 and 1 only, and both go to sleep
  reg_write(REG_PART_MASK + 12'h4, 32'h3);
  pwr_change(16'h3);
  line = line_at(2, 4, 700);
  write_line_sync(1, line, 1);
  read_line_sync(1, line);
  count_all(CNT_READ_MISS, misses_before);
  read_line_sync(1, line);
  count_all(CNT_READ_MISS, misses_after);
  if (misses_after != misses_before + 1) fail("port 1 placed a line with every way asleep");
  random_traffic(60, 40'h12_0000_0000, 4 * NUM_SETS * NUM_WAYS, 50, 8);

  // waking the ways gives port 1 its mask back
  pwr_change(16'h0);
  line = line_at(3, 5, 701);
  read_line_sync(1, line);
  count_all(CNT_READ_MISS, misses_before);
  read_line_sync(1, line);
  count_all(CNT_READ_MISS, misses_after);
  if (misses_after != misses_before) fail("port 1 did not place a line after power-up");
  reg_write(REG_PART_MASK + 12'h4, way_mask());

  // every way under traffic, which then takes the no-allocate path
  fork
    random_traffic(120, 40'h12_0000_0000, 4 * NUM_SETS * NUM_WAYS, 50, 8);
    begin
      tick(150);
      pwr_change(16'hffff);
      tick(300);
      pwr_change(16'h0);
    end
  join

  // a change while another runs is rejected, and one that changes nothing completes
  pwr_start(16'h6);
  reg_write(REG_PWR_CTRL, MNT_START | 32'h1);
  reg_write(REG_MNT_CTRL, MNT_START | MNT_CLEAN);
  wait_done(IRQ_PWR_DONE, "power change with rejected starts", 0);
  reg_expect(REG_PWR_STATUS, 32'h6);
  mnt_expect_status(MNT_STATUS_REJECTED, "START during a power change");
  pwr_change(16'h6);
  pwr_change(16'h0);
  reg_read(REG_PWR_CTRL, data);
  if (data[15:0] != 0) fail($sformatf("PWR_CTRL.WAYS_OFF reads %04h", data[15:0]));
  mnt_expect_status(0, "power");
  final_readback();
  mnt_report();
endtask

// requests and fills of the log whose effective mask names a way being powered down
bit pwr_mask_watch;
bit pwr_mask_stop;
bit [15:0] pwr_mask_down;
longint pwr_mask_from;
longint pwr_mask_scanned;
int pwr_mask_records;

function automatic int field_end(string text, string key);
  for (int i = 0; i + key.len() <= text.len(); i++)
  if (text.substr(i, i + key.len() - 1) == key) return i + key.len();
  return -1;
endfunction

// Runs in the test's own process, because a static process added to the testbench would change
// the random sequence of every other test.
task automatic pwr_mask_scan();
  while (!pwr_mask_stop) begin
    @(negedge clk);
    if (!pwr_mask_watch) continue;
    foreach (hl_oplog_pkg::held[i]) begin
      string text;
      int position;
      bit [15:0] alloc;
      if (hl_oplog_pkg::held[i].cycle < pwr_mask_scanned || hl_oplog_pkg::held[i].cycle >= cycle)
        continue;
      if (hl_oplog_pkg::held[i].cycle < pwr_mask_from) continue;
      text = hl_oplog_pkg::held[i].text;
      if (text.substr(0, 2) != "op ") continue;
      position = field_end(text, " alloc=0x");
      if (position < 0) continue;
      alloc = 16'(text.substr(position, position + 3).atohex());
      pwr_mask_records++;
      if ((alloc & pwr_mask_down) != 0)
        fail(
            $sformatf(
            "effective mask %04h names ways %04h being powered down: %s", alloc, pwr_mask_down, text
            ));
    end
    pwr_mask_scanned = cycle;
  end
endtask

// Ports 1 and 2 stream misses while ways 0 and 1 go down, and the mask of port 1 is written 0 to
// 55 cycles after the start. The new mask names every way, only the ways going down, no way or
// only the ways that stay, in turn, so the ways going down must stay out of the effective mask
// whatever the register holds. A request or fill logged from 4 cycles after the start until the
// power-up fails the test when its mask names them. Powering every way down at the end compares
// all of memory with the shadow.
task automatic test_pwr_mask_race();
  int delays[$] = '{0, 1, 2, 3, 5, 8, 13, 21, 34, 55};
  bit [31:0] masks[4];
  addr_t base;
  txn t;
  masks = '{way_mask(), 32'h3, 32'h0, way_mask() & ~32'h3};
  mnt_begin();
  memory_backpressure(80);
  pwr_mask_down = 16'h3;
  pwr_mask_records = 0;
  pwr_mask_stop = 0;
  fork
    pwr_mask_scan();
  join_none

  foreach (delays[round]) begin
    base = 40'h0a_0000_0000 + 40'(round) * 40'h10_0000;
    fork
      for (int i = 0; i < 48; i++) begin
        t = i % 3 == 2 ? read_line(1, base + 40'(i) * 64) :
            write_line(1, base + 40'(i) * 64, i % 2);
        t = write_line(2, base + 40'(4096 + i * 64), 1);
        wait_queue(1, 6);
      end
      begin
        tick(40);
        pwr_start(pwr_mask_down);
        pwr_mask_from = cycle + 4;
        pwr_mask_scanned = 0;
        pwr_mask_watch = 1;
        tick(delays[round]);
        reg_write(REG_PART_MASK + 12'h4, masks[round%4]);
        wait_done(IRQ_PWR_DONE, $sformatf(
                  "power-down with a mask write after %0d cycles", delays[round]), 0);
      end
    join
    wait_idle();
    pwr_mask_watch = 0;
    reg_write(REG_PART_MASK + 12'h4, way_mask());
    pwr_change(16'h0);
  end

  pwr_mask_stop = 1;
  $display("MEASURE pwr_mask_race_records %0d requests and fills checked against ways %04h",
           pwr_mask_records, pwr_mask_down);
  if (pwr_mask_records == 0) fail("no request or fill was logged during the power-downs");
  pwr_change(16'hffff);
  pwr_change(16'h0);
  mnt_expect_status(0, "power-down with mask writes");
  final_readback();
  mnt_report();
endtask

// reset in the middle of a command and of a power-down, and an access right after it
task automatic mnt_reset_case(bit power);
  txn reads[PORTS];
  txn writes[PORTS];
  bit [31:0] data;
  addr_t lines[$];
  for (int i = 0; i < 64; i++) lines.push_back(line_at(i % BANKS, i % NUM_SETS, 800 + i / 16));
  dirty_lines(lines);
  memory_backpressure(30);
  if (power) pwr_start(16'h5);
  else mnt_set_way_start(MNT_CLEAN_INVALIDATE, 0, NUM_SETS - 1, 16'hffff, 4'hf);
  tick(20 + $urandom % 40);
  reg_read(power ? REG_PWR_CTRL : REG_MNT_CTRL, data);
  if (!data[31]) note("the change was over before the reset");

  rst_n <= 1'b0;
  @(posedge clk);
  reset_traffic();
  memory_backpressure(100);
  tick(6);
  for (int p = 0; p < PORTS; p++) begin
    writes[p] = write_burst(p, 8'h1, lines[p], 1, 5, BURST_INCR, 1);
    reads[p]  = read_burst(p, 8'h2, lines[p+4], 1, 5, BURST_INCR);
  end
  rst_n <= 1'b1;
  release_cycle = cycle + 1;
  wait_init();
  wait_idle();
  reg_expect(REG_MNT_CTRL, 32'h0, MNT_START);
  reg_expect(REG_PWR_CTRL, 32'h0, MNT_START);
  reg_expect(REG_PWR_STATUS, 32'h0);
  reg_expect(REG_MNT_STATUS, 32'h0);
  reg_write(REG_IRQ_ENABLE, IRQ_DONE_BITS);

  // every way works again
  for (int p = 0; p < PORTS; p++) read_line_sync(p, lines[p]);
  random_traffic(40, 40'h13_0000_0000, 2 * NUM_SETS * NUM_WAYS, 50, 8);
  mnt_range(MNT_CLEAN, 40'h13_0000_0000, 40'h13_0000_0000 + 40'(2 * NUM_SETS * NUM_WAYS * 64));
endtask

task automatic test_mnt_reset();
  mnt_begin();
  mnt_reset_case(0);
  mnt_reset_case(1);
  mnt_reset_case(0);
  final_readback();
  mnt_report();
endtask

// error-log entries for errors injected while traffic and a clean run
task automatic wait_error_log(int error_type, int bank, int limit, output bit before_done);
  bit [31:0] info;
  bit found;
  reg_poll(REG_ERR_STATUS, 32'h1, 32'h1, limit, found);
  before_done = irq !== 1'b1;
  if (!found) begin
    fail($sformatf("no error log entry of type %0d within %0d cycles", error_type, limit));
    return;
  end
  reg_read(REG_ERR_INFO, info);
  if (info[3:0] != error_type || info[5:4] != bank)
    fail($sformatf("ERR_INFO %08h, expected type %0d in bank %0d", info, error_type, bank));
  reg_write(REG_ERR_STATUS, 32'h3);
endtask

task automatic test_mnt_ecc();
  bit [31:0] data;
  addr_t base;
  addr_t line;
  txn t;
  bit slverr;
  poison_allowed = 1;
  mnt_begin();
  base = 40'h14_0000_0000;

  // corrected errors in a line read while traffic and a whole-cache clean run
  for (int round = 0; round < 2; round++) begin
    int bank;
    bit logged_after_start;
    bit logged_before_done;
    bank = 1 + round;
    line = line_at(bank, 5, 950 + round);
    inject(round, bank, 64'h1 << (3 + round));
    write_line_sync(0, line, 0);
    wait_injected();
    fork
      random_traffic(150, base, 4 * NUM_SETS * NUM_WAYS, 50, 8);
      begin
        tick(100);
        mnt_set_way_start(MNT_CLEAN, 0, NUM_SETS - 1, 16'hffff, 4'hf);
        reg_read(REG_ERR_STATUS, data);
        logged_after_start = !data[0];
        t = read_line(3, line);
        wait_error_log(round == 0 ? ERR_TAG_CORRECTED : ERR_DATA_CORRECTED, bank, 4000,
                       logged_before_done);
        wait_done(IRQ_MNT_DONE, "clean with a corrected error", 1);
      end
    join

    // traffic may meet the error before the start, and then ERROR is not expected
    if (logged_after_start && logged_before_done)
      mnt_expect_status(MNT_STATUS_ERROR, "corrected error during a clean");
    else note("the corrected error was not logged while the clean ran, ERROR not checked");
    reg_write(REG_MNT_STATUS, 32'h3);
    clear_errors();
  end

  // an uncorrectable tag under a dirty line, which the range clean loses with ERROR set
  line = line_at(2, 7, 900);
  inject(0, 2, 64'h3);
  write_line_sync(0, line, 1);
  mnt_range(MNT_CLEAN, sb_addr_of(line), sb_addr_of(line), 0);
  mnt_expect_status(MNT_STATUS_ERROR, "clean over an uncorrectable tag");
  expect_error_log(ERR_TAG_UNCORRECTABLE, 2, line, 0);
  clear_errors();
  settle_to_memory(range_scope(sb_addr_of(line), sb_addr_of(line)));
  read_line_sync(1, line);

  // an uncorrectable data error under a dirty line, written back poisoned with ERROR set
  line = line_at(3, 8, 901);
  inject(1, 3, 64'h3);
  write_line_sync(0, line, 0);
  wait_injected();
  mnt_range(MNT_CLEAN, sb_addr_of(line), sb_addr_of(line), 0);
  mnt_expect_status(MNT_STATUS_ERROR, "clean over an uncorrectable data error");
  expect_error_log(ERR_DATA_UNCORRECTABLE, 3, line, 0);
  if (count_write_backs(line[39:6], 1) == 0)
    fail("dirty line with a data error not written back poisoned");
  unsettle_from_memory(line[39:6]);
  clear_errors();
  read_maybe_poisoned(1, line, slverr);
  if (!slverr) fail("read of the poisoned cleaned line answered OKAY");
  t = write_line(2, line);
  wait_txn(t);
  final_readback();
  mnt_report();
endtask

// dispatch
`HL_TB_TEST("mnt-use-case", test_mnt_use_case())
`HL_TB_TEST("mnt-mask-race", test_mnt_mask_race())
`HL_TB_TEST("mnt-merge-race", test_mnt_merge_race())
`HL_TB_TEST("mnt-load", test_mnt_load())
`HL_TB_TEST("mnt-victim-wait", test_mnt_victim_wait())
`HL_TB_TEST("mnt-range", test_mnt_range())
`HL_TB_TEST("mnt-set-way", test_mnt_set_way())
`HL_TB_TEST("mnt-power", test_mnt_power())
`HL_TB_TEST("pwr-mask-race", test_pwr_mask_race())
`HL_TB_TEST("mnt-reset", test_mnt_reset())
`HL_TB_TEST("mnt-ecc", test_mnt_ecc())

// range commands over one superblock in every set of every bank, timed from the START write to
// MNT_DONE
localparam int RATE_LINES_PER_SB = 2;
localparam int RATE_CLEAN = 0;
localparam int RATE_DIRTY = 1;
localparam int RATE_ABSENT = 2;

bit rate_stop;

// read hits of lines in ways 2 and 3, outside the range, from every port
task automatic rate_load(int port);
  while (!rate_stop) begin
    void'(read_line(port, line_at($urandom % BANKS, $urandom % NUM_SETS, 2 + $urandom % 2)));
    wait_queue(port, 8);
  end
endtask

function automatic string rate_state_name(int state);
  if (state == RATE_CLEAN) return "clean";
  if (state == RATE_DIRTY) return "dirty";
  return "absent";
endfunction

function automatic string rate_op_name(int op);
  if (op == MNT_CLEAN) return "clean";
  if (op == MNT_INVALIDATE) return "invalidate";
  return "clean_invalidate";
endfunction

// reads of every range line, returning how many hit
task automatic rate_read_back(addr_t lines[$], output longint hits);
  longint hits_before;
  longint hits_after;
  count_all(CNT_READ_HIT, hits_before);
  foreach (lines[i]) begin
    void'(read_line(0, lines[i]));
    wait_queue(0, 8);
  end
  wait_idle();
  count_all(CNT_READ_HIT, hits_after);
  hits = hits_after - hits_before;
endtask

// +traffic=1 leaves out the runs under read traffic
task automatic test_mnt_rate();
  addr_t first;
  addr_t last;
  addr_t lines[$];
  int superblocks;
  int traffic_runs;
  if (!$value$plusargs("traffic=%d", traffic_runs)) traffic_runs = 2;
  mnt_begin();
  reg_write(REG_CTRL, CTRL_DEFAULT | CTRL_COMP_OFF);
  for (int p = 0; p < PORTS; p++) port_cfg[p].max_reads = 32;
  reg_write(REG_PART_MASK, 32'h3);
  for (int p = 1; p < PORTS; p++) reg_write(REG_PART_MASK + 12'(4 * p), 32'hc);

  // an aligned run of superblocks puts one in every set of every bank
  superblocks = BANKS * NUM_SETS;
  first = 40'h20_0000_0000;
  last = first + 40'(superblocks * 256) - 1;
  for (int sb = 0; sb < superblocks; sb++)
    for (int i = 0; i < RATE_LINES_PER_SB; i++) lines.push_back(first + 40'(sb * 256 + i * 64));

  // the lines of the load, in ways 2 and 3
  for (int b = 0; b < BANKS; b++)
    for (int s = 0; s < NUM_SETS; s++)
      for (int tag = 2; tag < 4; tag++) begin
        void'(read_line(1 + (b + s) % 3, line_at(b, s, tag)));
        wait_queue(1 + (b + s) % 3, 8);
      end
  wait_idle();

  for (int reads = 0; reads < traffic_runs; reads++)
    for (int state = RATE_CLEAN; state <= RATE_ABSENT; state++)
      for (int op = MNT_CLEAN; op <= MNT_CLEAN_INVALIDATE; op++) begin
        longint cycles;
        longint hits;
        longint load_before;
        longint load_after;

        // the range emptied, then filled clean or dirty
        mnt_range(MNT_CLEAN_INVALIDATE, first, last);
        if (state == RATE_CLEAN) rate_read_back(lines, hits);
        if (state == RATE_DIRTY) begin
          foreach (lines[i]) begin
            void'(write_line(0, lines[i], i % 3 == 0 ? 0 : 1));
            wait_queue(0, 8);
          end
          wait_idle();
        end

        rate_stop = 0;
        if (reads) begin
          fork
            rate_load(0);
            rate_load(1);
            rate_load(2);
            rate_load(3);
          join_none
          tick(100);
        end
        count_all(CNT_READ_HIT, load_before);
        mnt_range(op, first, last);
        cycles = mnt_done_cycle - mnt_start_cycle;
        count_all(CNT_READ_HIT, load_after);
        rate_stop = 1;
        wait_idle();
        $display("%s%s", $sformatf(
                 "MEASURE mnt_rate op=%s lines=%s cycles=%0d superblocks_per_bank=%0d",
                 rate_op_name(op), rate_state_name(state), cycles, NUM_SETS), $sformatf(
                 " cycles_per_superblock_per_bank=%0.2f read_hits_per_cycle_per_bank=%0.2f",
                 real'(cycles) / NUM_SETS, real'(load_after - load_before) / (BANKS * cycles)));

        // a clean keeps resident lines, the others drop them
        if (state == RATE_ABSENT) continue;
        rate_read_back(lines, hits);
        if (op == MNT_CLEAN && hits != lines.size())
          fail($sformatf("%0d of %0d lines hit after a range clean", hits, lines.size()));
        if (op != MNT_CLEAN && hits != 0)
          fail($sformatf("%0d lines hit after a range %s", hits, rate_op_name(op)));
      end

  for (int p = 0; p < PORTS; p++) reg_write(REG_PART_MASK + 12'(4 * p), way_mask());
  mnt_expect_status(0, "range command rate");
  final_readback();
  mnt_report();
endtask

`HL_TB_TEST("mnt-rate", test_mnt_rate())
