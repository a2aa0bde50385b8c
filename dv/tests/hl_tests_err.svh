// tags of the superblocks that take injected errors, above every tag the traffic window reaches
localparam int ERR_SITE_TAGS = 60000;
localparam int ERR_SETTLE_CYCLES = 200;

typedef struct {
  int bank;
  int set;
  addr_t line;
  bit target;
  int bits;
} err_site_t;

err_site_t err_sites[$];
bit err_gate_all;
bit err_gate_bank[BANKS];
bit err_gate_set[int];
addr_t err_hot[$];
bit err_may_fail[line_addr_t];
txn err_open[$];
bit err_stop;
int err_slverr_reads;

function automatic int err_set_key(int bank, int set);
  return bank * 4096 + set;
endfunction

function automatic bit err_gated(addr_t address);
  if (err_gate_all || err_gate_bank[bank_of(address)]) return 1;
  return err_gate_set.exists(err_set_key(bank_of(address), set_of(address)));
endfunction

// done requests leave the list, and a failing read must fail on every beat
function automatic void err_prune();
  for (int i = err_open.size() - 1; i >= 0; i--) begin
    txn t;
    t = err_open[i];
    if (!t.done && !t.aborted) continue;
    if (!t.is_write && t.had_error) begin
      err_slverr_reads++;
      if (!every_beat_slverr(t))
        fail($sformatf("port %0d read of %010h: SLVERR on some beats only", t.port, t.addr));
    end
    err_open.delete(i);
  end
endfunction

function automatic bit err_busy();
  err_prune();
  foreach (err_open[i]) if (err_gated(err_open[i].addr)) return 1;
  return 0;
endfunction

// Waits until nothing gated is open, then long enough for the fills of those requests.
task automatic err_drain();
  while (err_busy()) tick(1);
  tick(ERR_SETTLE_CYCLES);
endtask

// one burst inside one line, so that gating by line is exact
function automatic txn err_burst(int port, addr_t line, bit write);
  int size;
  int len;
  int burst;
  int pick;
  int offset;
  addr_t address;
  txn t;
  size   = $urandom % 6;
  pick   = $urandom % 100;
  offset = ($urandom % 64) & ~((1 << size) - 1);
  if (pick < 70) begin
    burst = BURST_INCR;
    len   = $urandom % ((64 - offset) >> size);
  end else if (pick < 85 && size < 5) begin
    burst = BURST_WRAP;
    len   = (2 << ($urandom % 4)) - 1;
    while (((len + 1) << size) > 64) len = len >> 1;
  end else begin
    burst = BURST_FIXED;
    len   = $urandom % 16;
  end
  address = {line[39:6], 6'(offset)};
  if (write) t = write_burst(port, 8'($urandom % 4), address, len, size, burst, $urandom % 2);
  else t = read_burst(port, 8'($urandom % 4), address, len, size, burst);
  if (err_may_fail.exists(line[39:6])) t.expect_resp = EXPECT_ANY;
  t.qos = 4'($urandom);
  return t;
endfunction

task automatic err_port_traffic(int port, addr_t base, int lines);
  while (!err_stop) begin
    addr_t line;
    if (err_hot.size() > 0 && $urandom % 5 == 0) line = err_hot[$urandom%err_hot.size()];
    else line = base + 40'($urandom % lines) * 64;
    if (err_gated(line)) begin
      tick(1);
      continue;
    end
    err_open.push_back(err_burst(port, line, $urandom % 2));
    wait_queue(port, 4);
  end
endtask

function automatic line_t err_random_line();
  line_t data;
  for (int i = 0; i < 16; i++) data[32*i+:32] = $urandom;
  return data;
endfunction

// data of a site line: raw, 2x or 4x, never zero, so that the flip has a macro to land in
function automatic line_t err_site_data(bit zero_allowed);
  int kind;
  kind = $urandom % (zero_allowed ? 4 : 3);
  if (kind == KIND_RAW) return err_random_line();
  return kind_data($urandom, kind);
endfunction

// Error counts are compared by the reference model at points where no request is in flight,
// because a count follows its operation's log record by a few cycles.
task automatic err_count_point();
  bit [31:0] corrected;
  bit [31:0] uncorrectable;
  err_gate_all = 1;
  err_drain();
  reg_read(REG_ERR_CORRECTED, corrected);
  reg_read(REG_ERR_UNCORRECTABLE, uncorrectable);
  hl_tb_log::error_counts(corrected, uncorrectable);
  err_gate_all = 0;
endtask

// The flip lands in the fill of a fresh line, the only tag and data write of its bank while
// the bank is held. The set is then held until the injector's own read has found the error, and
// so are the sets of earlier uncorrectable data errors, which other reads may find again.
task automatic err_inject_site(int index, bit target, int bits);
  err_site_t site;
  addr_t lines[4];
  int failing;
  int expected_type;
  txn t;
  site.bank = index % BANKS;
  site.set = (3 + 5 * (index / BANKS)) % NUM_SETS;
  site.target = target;
  site.bits = bits;
  failing = $urandom % 4;
  for (int i = 0; i < 4; i++) lines[i] = line_at(site.bank, site.set, ERR_SITE_TAGS + index, i);
  site.line = lines[failing];

  // siblings first, then the line that takes the flip
  err_gate_bank[site.bank] = 1;
  err_drain();
  for (int i = 0; i < 4; i++) if (i != failing) write_line_data_sync(i, lines[i], err_site_data(1));
  tick(ERR_SETTLE_CYCLES);
  inject(target, site.bank, bits == 1 ? 64'h1 : 64'h3);
  write_line_data_sync(failing, site.line, err_site_data(0));
  wait_injected();
  tick(20);
  hl_tb_log::fault_site(site.bank, site.line[39:6], target, bits);

  // found by one read, with nothing else able to log an error
  err_gate_set[err_set_key(site.bank, site.set)] = 1;
  foreach (err_sites[i])
    if (err_sites[i].target && err_sites[i].bits == 2)
      err_gate_set[err_set_key(err_sites[i].bank, err_sites[i].set)] = 1;
  err_gate_bank[site.bank] = 0;
  err_drain();
  reg_write(REG_ERR_STATUS, 32'h3);
  reg_write(REG_IRQ_STATUS, 32'hf);
  t = read_line(index % PORTS, site.line, bits == 2 ? EXPECT_SLVERR : EXPECT_OKAY);
  wait_txn(t);
  if (bits == 2 && !every_beat_slverr(t))
    fail($sformatf("line %010h: SLVERR on some beats only", site.line));
  expected_type = target ? (bits == 1 ? ERR_DATA_CORRECTED : ERR_DATA_UNCORRECTABLE) :
      (bits == 1 ? ERR_TAG_CORRECTED : ERR_TAG_UNCORRECTABLE);
  expect_error_log(expected_type, site.bank, site.line, target);
  reg_expect(REG_ERR_SET, 32'(site.set), 32'h3ff);
  expect_irq(bits == 1 ? 0 : 1);
  tick(50);
  reg_write(REG_ERR_STATUS, 32'h3);
  reg_write(REG_IRQ_STATUS, 32'hf);

  // a lost way reads memory, and a poisoned way may answer SLVERR until written whole
  if (!target && bits == 2) foreach (lines[i]) unsettle_from_memory(lines[i][39:6]);
  if (target && bits == 2) foreach (lines[i]) err_may_fail[lines[i][39:6]] = 1;
  err_sites.push_back(site);
  foreach (lines[i]) err_hot.push_back(lines[i]);
  err_gate_set.delete();
endtask

// corrected and uncorrectable tag and data errors in every bank under four-port traffic
task automatic test_err_random();
  int rounds;
  int lines;
  addr_t base;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
  need_mix();
  poison_allowed = 1;
  auto_unsettle = 1;
  base = 40'h0c_0000_0000;
  lines = 8 * NUM_SETS * NUM_WAYS;
  start();
  reg_write(REG_IRQ_ENABLE, 32'hf);
  random_backpressure(60);
  err_stop = 0;
  fork
    err_port_traffic(0, base, lines);
    err_port_traffic(1, base, lines);
    err_port_traffic(2, base, lines);
    err_port_traffic(3, base, lines);
    begin
      tick(500);
      for (int round = 0; round < rounds; round++) begin
        for (int kind = 0; kind < 4; kind++) begin
          for (int bank = 0; bank < BANKS; bank++) begin
            int index;
            index = (round * 4 + kind) * BANKS + bank;
            err_inject_site(index, kind[0], 1 + kind[1]);
            tick(100 + $urandom % 200);
          end
          err_count_point();
        end
      end
      tick(500);
      err_stop = 1;
    end
  join
  wait_idle();
  err_prune();
  err_count_point();
  $display("MEASURE err_random sites %0d, failing reads %0d", err_sites.size(), err_slverr_reads);
  final_readback();
  err_count_point();
endtask

// invalidates whose scope takes reads and writes while they run
bit inv_gate;
bit inv_relax;
txn inv_relaxed[$];

function automatic bit inv_in_scope(addr_t address);
  return in_scope(mnt_scope, address[39:6]);
endfunction

task automatic inv_port_traffic(int port, addr_t base, int lines);
  while (!err_stop) begin
    addr_t line;
    txn t;
    line = base + 40'($urandom % lines) * 64;
    if (inv_gate && inv_in_scope(line)) begin
      tick(1);
      continue;
    end
    t = err_burst(port, line, $urandom % 2);
    if (inv_relax && !t.is_write && inv_in_scope(line)) begin
      t.check_data = 0;
      inv_relaxed.push_back(t);
    end
    err_open.push_back(t);
    wait_queue(port, 4);
  end
endtask

// a byte that some write, memory's contents or a write-back of its line has held
function automatic bit inv_byte_allowed(addr_t address, byte unsigned value);
  line_t first;
  first = initial_line(address[39:6]);
  if (mem_byte(address) == value || first[8*address[5:0]+:8] == value) return 1;
  if (shadow.exists(address))
    for (int i = 0; i < shadow[address].size(); i++)
    if (shadow[address][i].value == value) return 1;
  foreach (mem_write_log[i])
  if (mem_write_log[i].line == address[39:6] && mem_write_log[i].data[8*address[5:0]+:8] == value)
    return 1;
  return 0;
endfunction

function automatic void inv_check_read(txn t, string what);
  int bad;
  bad = 0;
  if (t.had_error) fail($sformatf("%s: SLVERR on a read of %010h", what, t.addr));
  for (int beat = 0; beat <= t.len && beat < t.rdata.size(); beat++) begin
    addr_t address;
    int first_lane;
    int last_lane;
    address = beat_addr(t, beat);
    first_lane = address % 32;
    last_lane = beat_last_byte(t, beat);
    for (int lane = first_lane; lane <= last_lane; lane++) begin
      addr_t byte_address;
      byte_address = address - first_lane + lane;
      checked_bytes++;
      if (!inv_byte_allowed(byte_address, t.rdata[beat][8*lane+:8])) begin
        if (bad < 4)
          fail($sformatf(
               "%s: read of byte %010h gave %02x, which no write or memory copy held",
               what,
               byte_address,
               t.rdata[beat][8*lane+:8]
               ));
        bad++;
      end
    end
  end
endfunction

// With the scope quiet, every written line of it is read once, and the shadow takes what the
// read returned. The reference model then compares its own outcome with it at the end.
task automatic inv_settle(string what);
  txn settle[$];
  int count;
  inv_gate = 1;
  while (err_busy_scope()) tick(1);
  tick(ERR_SETTLE_CYCLES);
  inv_relax = 0;
  foreach (inv_relaxed[i]) if (inv_relaxed[i].done) inv_check_read(inv_relaxed[i], what);
  inv_relaxed.delete();
  foreach (written_lines[line_address]) begin
    txn t;
    if (!in_scope(mnt_scope, line_address)) continue;
    t = read_line(settle.size() % PORTS, {line_address, 6'd0}, EXPECT_OKAY);
    t.check_data = 0;
    settle.push_back(t);
  end
  count = settle.size();
  foreach (settle[n]) begin
    line_t data;
    line_addr_t line_address;
    wait_txn(settle[n]);
    inv_check_read(settle[n], what);
    data = read_data_line(settle[n]);
    line_address = settle[n].addr[39:6];
    for (int i = 0; i < 64; i++) begin
      addr_t address;
      candidate_t entry;
      address = {line_address, 6'(i)};
      entry.uid = -1;
      entry.value = data[8*i+:8];
      entry.dead = NEVER;
      shadow[address].delete();
      shadow[address].push_back(entry);
    end
    if (unsettled.exists(line_address)) unsettled.delete(line_address);
  end
  note($sformatf("%s: %0d lines of the scope settled from reads", what, count));
  inv_gate = 0;
endtask

function automatic bit err_busy_scope();
  err_prune();
  foreach (err_open[i]) if (inv_in_scope(err_open[i].addr)) return 1;
  return 0;
endfunction

task automatic inv_start(bit by_range, addr_t base, int round);
  if (by_range) begin
    addr_t first;
    first = base + 40'(round % 4) * 40'h400;
    mnt_range_start(MNT_INVALIDATE, first, first + 40'h7ff);
  end else begin
    int first_set;
    first_set = (3 * round) % (NUM_SETS - 1);
    mnt_set_way_start(MNT_INVALIDATE, first_set, first_set + 1, 16'hffff, 4'hf);
  end
endtask

// Reads of the scope that are open at the start, or issued while the command runs, may return
// memory's data, so they are checked only against every value the bytes have held.
task automatic test_err_inv_traffic(bit by_range);
  int rounds;
  int lines;
  addr_t base;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
  base  = 40'h0d_0000_0000;
  lines = 8 * NUM_SETS * NUM_WAYS;
  mnt_begin();
  random_backpressure(60);
  err_stop = 0;
  fork
    inv_port_traffic(0, base, lines);
    inv_port_traffic(1, base, lines);
    inv_port_traffic(2, base, lines);
    inv_port_traffic(3, base, lines);
    begin
      tick(1500);
      for (int round = 0; round < rounds; round++) begin
        string what;
        what = $sformatf("%s invalidate round %0d", by_range ? "range" : "set and way", round);
        inv_relax = 1;
        inv_start(by_range, base, round);
        err_prune();
        foreach (err_open[i])
        if (!err_open[i].is_write && inv_in_scope(err_open[i].addr)) begin
          err_open[i].check_data = 0;
          inv_relaxed.push_back(err_open[i]);
        end
        wait_done(IRQ_MNT_DONE, what, 0);
        inv_settle(what);
        tick(300 + $urandom % 500);
      end
      err_stop = 1;
    end
  join
  wait_idle();
  mnt_expect_status(0, "invalidate under traffic");
  final_readback();
endtask

task automatic test_err_inv_range();
  test_err_inv_traffic(1);
endtask

task automatic test_err_inv_set_way();
  test_err_inv_traffic(0);
endtask

// way power-down and power-up under four-port traffic with writes, reads checked throughout
task automatic test_err_power_traffic();
  int rounds;
  int lines;
  addr_t base;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
  base  = 40'h0e_0000_0000;
  lines = 6 * NUM_SETS * NUM_WAYS;
  mnt_begin();
  random_backpressure(60);
  err_stop = 0;
  fork
    inv_port_traffic(0, base, lines);
    inv_port_traffic(1, base, lines);
    inv_port_traffic(2, base, lines);
    inv_port_traffic(3, base, lines);
    begin
      bit [15:0] ways_off;
      tick(1500);
      for (int round = 0; round < rounds; round++) begin
        // some ways down, others down and up together, every way, then back up
        case (round % 4)
          0: ways_off = 16'h1 << ($urandom % NUM_WAYS);
          1: ways_off = 16'(~ways_off) & 16'(way_mask()) & 16'h5;
          2: ways_off = 16'(way_mask());
          default: ways_off = 16'h0;
        endcase
        pwr_change(ways_off);
        tick(200 + $urandom % 600);
      end
      pwr_change(16'h0);
      tick(1000);
      err_stop = 1;
    end
  join
  wait_idle();
  mnt_expect_status(0, "power under traffic");
  final_readback();
  mnt_report();
endtask

// injections under full load, which land in whatever write their bank makes next
localparam int LOAD_ARM_LIMIT = 4000;
localparam int LOAD_LOSS_CYCLES = 1500;

bit load_stop;
bit load_armed[BANKS][2];
longint load_uncorrectable_at[BANKS];
longint load_loss_until[BANKS];
int load_unchecked_reads;
txn load_open[$];
int load_entries;
int load_overflows;
int load_slverr_reads;
int load_slverr_writes;
longint load_port_cycles;
longint load_stalled_cycles;

// A SLVERR needs an uncorrectable tag or data error in the bank of the line, so it may come only
// after such an injection was armed there.
function automatic void load_prune();
  for (int i = load_open.size() - 1; i >= 0; i--) begin
    txn t;
    int bank;
    t = load_open[i];
    if (!t.done && !t.aborted) continue;
    load_open.delete(i);
    if (!t.had_error) continue;
    bank = bank_of(t.addr);
    if (t.is_write) load_slverr_writes++;
    else load_slverr_reads++;
    if (load_uncorrectable_at[bank] < 0 || load_uncorrectable_at[bank] > t.done_time)
      fail($sformatf(
           "port %0d %s of %010h in bank %0d: SLVERR before any uncorrectable injection there",
           t.port,
           t.is_write ? "write" : "read",
           t.addr,
           bank
           ));
    if (!t.is_write && !every_beat_slverr(t))
      fail($sformatf("port %0d read of %010h: SLVERR on some beats only", t.port, t.addr));
  end
endfunction

task automatic load_port_traffic(int port, addr_t base, int lines, int hot_lines);
  while (!load_stop) begin
    addr_t line;
    txn t;
    if ($urandom % 3 == 0) line = base + 40'($urandom % hot_lines) * 64;
    else line = base + 40'($urandom % lines) * 64;
    t = err_burst(port, line, $urandom % 2);
    t.expect_resp = EXPECT_ANY;
    if (!t.is_write && cycle < load_loss_until[bank_of(line)]) begin
      t.check_data = 0;
      load_unchecked_reads++;
    end
    load_open.push_back(t);
    wait_queue(port, 4);
    load_prune();
  end
endtask

// port cycles in which the block holds off an AR or AW, a sign of full request queues
task automatic load_count_stalls();
  while (!load_stop) begin
    @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      load_port_cycles++;
      if ((s_axi_arvalid[port] && !s_axi_arready[port]) ||
          (s_axi_awvalid[port] && !s_axi_awready[port]))
        load_stalled_cycles++;
    end
  end
endtask

// One entry is taken and cleared. OVERFLOW is read again just before the clear, because errors
// that arrive after that read are cleared with it and are lost to the count of entries.
task automatic load_take_entry();
  bit [31:0] status;
  bit [31:0] info;
  bit [31:0] set;
  int kind;
  int bank;
  reg_read(REG_ERR_STATUS, status);
  if (!status[0]) return;
  reg_read(REG_ERR_INFO, info);
  reg_read(REG_ERR_SET, set);
  reg_read(REG_ERR_STATUS, status);
  reg_write(REG_ERR_STATUS, 32'h3);
  kind = int'(info[3:0]);
  bank = int'(info[5:4]);
  hl_tb_log::error_entry(kind, bank, int'(set[9:0]), int'(info[11:8]), int'(info[13:12]),
                         status[1]);
  load_entries++;
  if (status[1]) load_overflows++;
  if (kind < ERR_TAG_CORRECTED || kind > ERR_DATA_UNCORRECTABLE)
    fail($sformatf("error log entry of type %0d, and no memory error was made", kind));
  else if (!load_armed[bank][kind>=ERR_DATA_CORRECTED])
    fail($sformatf(
         "error log entry of type %0d in bank %0d before any such injection there", kind, bank));
endtask

// An uncorrectable tag error drops the dirty lines of its way, which then read memory's data.
// The way is not known, so reads of the bank are left unchecked until the error has surely been
// found, and every byte of the bank that differs from memory is then unsettled.
function automatic void load_loss_begin(int bank);
  load_loss_until[bank] = cycle + LOAD_LOSS_CYCLES;
  foreach (load_open[i])
  if (!load_open[i].is_write && !load_open[i].done && bank_of(
          load_open[i].addr
      ) == bank && load_open[i].check_data) begin
    load_open[i].check_data = 0;
    load_unchecked_reads++;
  end
endfunction

function automatic void load_loss_end();
  for (int bank = 0; bank < BANKS; bank++) begin
    if (load_loss_until[bank] == 0 || cycle < load_loss_until[bank]) continue;
    load_loss_until[bank] = 0;
    foreach (written_lines[line_address])
    if (bank_of({line_address, 6'd0}) == bank) unsettle_from_memory(line_address);
  end
endfunction

task automatic load_inject(int bank, bit target, int bits);
  bit [31:0] control;
  bit [63:0] mask;
  longint start;
  int first;
  first = $urandom % 16;
  mask  = 64'h1 << first;
  if (bits == 2) mask |= 64'h1 << ((first + 1 + $urandom % 15) % 16);
  reg_write(REG_INJ_MASK_LO, mask[31:0]);
  reg_write(REG_INJ_MASK_HI, mask[63:32]);
  load_armed[bank][target] = 1;
  if (bits == 2 && load_uncorrectable_at[bank] < 0) load_uncorrectable_at[bank] = cycle;
  hl_tb_log::injection(bank, target, bits);
  if (bits == 2 && !target) load_loss_begin(bank);
  reg_write(REG_INJ_CTRL, 32'h1 | (32'(target) << 1) | (32'(bank) << 4));
  start = cycle;
  do begin
    load_take_entry();
    reg_read(REG_INJ_CTRL, control);
  end while (control[0] && cycle - start < LOAD_ARM_LIMIT);
  if (control[0])
    fail($sformatf("bank %0d: INJ_CTRL.ARM still set %0d cycles after the arm", bank, LOAD_ARM_LIMIT
         ));
endtask

task automatic load_count_point();
  bit [31:0] corrected;
  bit [31:0] uncorrectable;
  wait_idle();
  tick(ERR_SETTLE_CYCLES);
  load_take_entry();
  reg_read(REG_ERR_CORRECTED, corrected);
  reg_read(REG_ERR_UNCORRECTABLE, uncorrectable);
  hl_tb_log::error_counts(corrected, uncorrectable);
endtask

// tag and data errors, corrected and uncorrectable, in every bank while four ports keep every
// bank's queues full
task automatic test_err_load();
  int rounds;
  int lines;
  int hot_lines;
  addr_t base;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;
  need_mix();
  poison_allowed = 1;
  auto_unsettle = 1;
  base = 40'h0f_0000_0000;
  lines = 16 * NUM_SETS * NUM_WAYS;
  hot_lines = NUM_SETS * NUM_WAYS;
  foreach (load_uncorrectable_at[bank]) load_uncorrectable_at[bank] = -1;
  start();
  reg_write(REG_IRQ_ENABLE, 32'hf);
  random_backpressure(60);
  load_stop = 0;
  fork
    load_port_traffic(0, base, lines, hot_lines);
    load_port_traffic(1, base, lines, hot_lines);
    load_port_traffic(2, base, lines, hot_lines);
    load_port_traffic(3, base, lines, hot_lines);
    load_count_stalls();
    begin
      longint due;
      tick(1500);
      for (int round = 0; round < rounds; round++) begin
        for (int kind = 0; kind < 4; kind++) begin
          for (int bank = 0; bank < BANKS; bank++) begin
            load_inject(bank, kind[0], 1 + kind[1]);
            due = cycle + 2000 + $urandom % 1000;
            while (cycle < due) begin
              load_take_entry();
              load_loss_end();
              tick(4);
            end
          end
        end
      end
      load_stop = 1;
    end
  join
  load_count_point();
  load_prune();
  $display("MEASURE err_load log entries %0d, with overflow %0d, SLVERR reads %0d, writes %0d",
           load_entries, load_overflows, load_slverr_reads, load_slverr_writes);
  $display("MEASURE err_load reads left unchecked after an uncorrectable tag injection %0d",
           load_unchecked_reads);
  $display("MEASURE err_load port cycles with an AR or AW held off %0.1f%%",
           100.0 * load_stalled_cycles / load_port_cycles);
  final_readback();
  load_prune();
  load_count_point();
endtask

// dispatch
`HL_TB_TEST("err-random", test_err_random())
`HL_TB_TEST("err-inv-range", test_err_inv_range())
`HL_TB_TEST("err-inv-set-way", test_err_inv_set_way())
`HL_TB_TEST("err-power", test_err_power_traffic())
`HL_TB_TEST("err-load", test_err_load())
