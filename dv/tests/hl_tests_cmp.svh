// compressed storage helpers
localparam bit [31:0] CTRL_DEFAULT = 32'h0000_000c;
localparam int CTRL_COMP_OFF = 1;
localparam int CTRL_COMP_ON = 2;
localparam int CTRL_ZERO_EN = 4;
localparam int CTRL_PRED_EN = 8;

// tags of the superblocks that evict a line under test, well above every searched tag
localparam int EVICT_TAGS = 100000;

function automatic int kind_macros(int kind);
  case (kind)
    KIND_2X:   return 2;
    KIND_4X:   return 1;
    KIND_ZERO: return 0;
    default:   return 4;
  endcase
endfunction

function automatic string kind_name(int kind);
  case (kind)
    KIND_2X:   return "2x";
    KIND_4X:   return "4x";
    KIND_ZERO: return "zero";
    default:   return "raw";
  endcase
endfunction

// first tag from first_tag on whose superblock in bank and set has lines of the given kinds,
// -1 meaning any kind
function automatic int find_superblock(int bank, int set, int kinds[4], int first_tag);
  for (int tag = first_tag; tag < first_tag + 50000; tag++) begin
    bit match;
    match = 1;
    for (int i = 0; i < 4; i++) begin
      addr_t address;
      address = line_at(bank, set, tag, i);
      if (kinds[i] >= 0 && line_kind(address[39:6]) != kinds[i]) match = 0;
    end
    if (match) return tag;
  end
  fail($sformatf("no superblock in bank %0d set %0d has the kinds asked for", bank, set));
  return first_tag;
endfunction

function automatic void need_mix();
  if (!mix_on) fail("this test needs the memory mix, +mix=R,H,Q,Z");
endfunction

// Directed tests compress every line with mode 2, so that their classes do not depend on the
// compression choice of mode 0.
task automatic cmp_start();
  need_mix();
  start();
  reg_write(REG_CTRL, CTRL_PRED_EN | CTRL_ZERO_EN | CTRL_COMP_ON);
endtask

// a full-line write with the given data
function automatic txn write_line_data(int port, addr_t line, line_t data,
                                       int expect_resp = EXPECT_OKAY);
  txn t;
  t = new_write(port, 8'(port), {line[39:6], 6'd0}, 1, 5, BURST_INCR, 0);
  t.wdata[0] = data[255:0];
  t.wdata[1] = data[511:256];
  t.expect_resp = expect_resp;
  push(t);
  return t;
endfunction

task automatic write_line_data_sync(int port, addr_t line, line_t data,
                                    int expect_resp = EXPECT_OKAY);
  txn t;
  t = write_line_data(port, line, data, expect_resp);
  wait_txn(t);
endtask

// one beat of 2**size bytes at address, all zero
task automatic write_zeros_sync(int port, addr_t address, int size);
  txn t;
  t = new_write(port, 8'(port), address, 0, size, BURST_INCR, 0);
  t.wdata[0] = '0;
  push(t);
  wait_txn(t);
endtask

// one 32-bit word at a word-aligned address
task automatic write_word_sync(int port, addr_t address, bit [31:0] value);
  txn t;
  t = new_write(port, 8'(port), address, 0, 2, BURST_INCR, 0);
  t.wdata[0] = '0;
  t.wdata[0][8*(address%32)+:32] = value;
  push(t);
  wait_txn(t);
endtask

// A write miss or extraction is acknowledged at its merge and a read miss answered before its
// fill, so the line is placed some cycles later.
task automatic wait_fills();
  tick(100);
endtask

// Empties every way of the set of line with one fill per way from port 0, its partition mask
// narrowed to that way. Ordinary fills cannot be relied on, because a way whose lines sit at
// RRPV 7 and 1 costs more than a fresh line and keeps the set from aging.
task automatic flush_set(addr_t line, int tag_base);
  for (int way = 0; way < NUM_WAYS; way++) begin
    reg_write(REG_PART_MASK, 32'(1) << way);
    read_line_sync(0, line_at(bank_of(line), set_of(line), tag_base + way, 0));
    wait_fills();
  end
  reg_write(REG_PART_MASK, 32'hffff);
  wait_memory_quiet();
endtask

function automatic int written_back(addr_t line);
  return count_write_backs(line[39:6]) > 0 ? last_write_back(line[39:6]) : -1;
endfunction

// a read that must hit and enable the given number of data macros
task automatic expect_hit_macros(int port, addr_t line, int macros, string what,
                                 int expect_resp = EXPECT_OKAY);
  bit [31:0] hits_before;
  bit [31:0] misses_before;
  bit [31:0] macros_before;
  bit [31:0] hits_after;
  bit [31:0] misses_after;
  bit [31:0] macros_after;
  int bank;
  txn t;
  bank = bank_of(line);
  wait_fills();
  read_counter(bank, CNT_READ_HIT, hits_before);
  read_counter(bank, CNT_READ_MISS, misses_before);
  read_counter(bank, CNT_HIT_MACROS, macros_before);
  t = read_line(port, line, expect_resp);
  wait_txn(t);
  read_counter(bank, CNT_READ_HIT, hits_after);
  read_counter(bank, CNT_READ_MISS, misses_after);
  read_counter(bank, CNT_HIT_MACROS, macros_after);
  if (hits_after - hits_before != 1 || misses_after != misses_before)
    fail($sformatf("%s: read of line %010h missed where a hit was expected", what, line));
  else if (macros_after - macros_before != macros)
    fail($sformatf(
         "%s: read hit of line %010h enabled %0d data macros, expected %0d",
         what,
         line,
         macros_after - macros_before,
         macros
         ));
endtask

task automatic expect_slverr(int port, addr_t line, string what);
  txn t;
  t = read_line(port, line, EXPECT_SLVERR);
  wait_txn(t);
  if (t.had_error && !every_beat_slverr(t))
    fail($sformatf("%s: line %010h has SLVERR on some beats only", what, line));
endtask

function automatic void superblock_lines(int bank, int set, int tag, output addr_t lines[4]);
  for (int i = 0; i < 4; i++) lines[i] = line_at(bank, set, tag, i);
endfunction

// Memory never holds more than two 4x lines of one superblock under the mix, so lines 2 and 3
// are made 4x by full-line writes.
function automatic int four_4x_superblock(int bank, int set, int first_tag);
  return find_superblock(bank, set, '{KIND_4X, KIND_4X, -1, -1}, first_tag);
endfunction

task automatic fill_4x_way(addr_t lines[4], output line_t written[4]);
  read_line_sync(0, lines[0]);
  read_line_sync(1, lines[1]);
  for (int i = 2; i < 4; i++) begin
    written[i] = kind_data($urandom, KIND_4X);
    write_line_data_sync(i, lines[i], written[i]);
  end
  wait_fills();
endtask

// a write that grows a 4x line whose way holds three siblings, one of them dirty
task automatic grow_case(int bank, int set, bit full_set);
  addr_t lines[4];
  line_t written[4];
  txn t;
  superblock_lines(bank, set, four_4x_superblock(bank, set, 2000), lines);

  // with full_set the other ways hold 64 B lines, so the grown line must evict
  if (full_set) begin
    int other_tag;
    other_tag = 1500;
    for (int way = 1; way < NUM_WAYS; way++) begin
      other_tag = find_superblock(bank, set, '{KIND_RAW, -1, -1, -1}, other_tag + 1);
      read_line_sync(way % PORTS, line_at(bank, set, other_tag, 0));
    end
  end
  fill_4x_way(lines, written);
  foreach (lines[i]) expect_hit_macros((i + 1) % PORTS, lines[i], 1, "4x line");

  // eight random words at bytes 32 to 63 make line 3 a 64 B line
  t = write_burst(0, 8'h1, lines[3] + 40'h20, 0, 5, BURST_INCR, 0);
  wait_txn(t);
  expect_hit_macros(1, lines[3], 4, "grown line");
  expect_hit_macros(2, lines[0], 1, "clean sibling after the growth");
  expect_hit_macros(3, lines[1], 1, "clean sibling after the growth");
  expect_hit_macros(0, lines[2], 1, "dirty sibling after the growth");
endtask

task automatic test_cmp_grow();
  int record;
  addr_t lines[4];
  cmp_start();
  for (int bank = 0; bank < BANKS; bank++) begin
    grow_case(bank, 1 + 2 * bank, 0);
    grow_case(bank, 2 + 2 * bank, 1);
  end
  tick(100);

  // the set emptied way by way, its dirty 16 B and 64 B lines written back
  for (int set = 1; set < 1 + 2 * BANKS; set++) begin
    int bank;
    bank = (set - 1) / 2;
    superblock_lines(bank, set, four_4x_superblock(bank, set, 2000), lines);
    flush_set(lines[2], EVICT_TAGS + 10 * set);
    foreach (lines[i]) begin
      record = written_back(lines[i]);
      if (i >= 2 && record < 0)
        fail($sformatf("dirty line %010h was never written back", lines[i]));
      if (i < 2 && record >= 0) fail($sformatf("clean line %010h was written back", lines[i]));
    end
  end
  final_readback();
endtask

// zero lines written with data and data becoming zero
task automatic test_cmp_zero();
  addr_t line;
  txn t;
  int record;
  addr_t became_zero[$];
  cmp_start();
  for (int bank = 0; bank < BANKS; bank++) begin
    // a zero line takes data
    line = line_at(bank, 1, find_superblock(bank, 1, '{KIND_ZERO, -1, -1, -1}, 5000), 0);
    read_line_sync(0, line);
    expect_hit_macros(1, line, 0, "zero line");
    t = write_burst(2, 8'h1, line + 40'h8, 0, 3, BURST_INCR, 0);
    wait_txn(t);
    expect_hit_macros(3, line, 1, "zero line with two data words");

    // a 4x line whose data words are overwritten with zeros
    line = line_at(bank, 2, find_superblock(bank, 2, '{KIND_4X, -1, -1, -1}, 5000), 0);
    read_line_sync(0, line);
    expect_hit_macros(1, line, 1, "4x line");
    write_zeros_sync(2, line, 4);
    expect_hit_macros(3, line, 0, "4x line zeroed");
    became_zero.push_back(line);

    // a 2x line written whole with zeros
    line = line_at(bank, 3, find_superblock(bank, 3, '{KIND_2X, -1, -1, -1}, 5000), 0);
    read_line_sync(0, line);
    expect_hit_macros(1, line, 2, "2x line");
    write_line_data_sync(2, line, '0);
    expect_hit_macros(3, line, 0, "2x line zeroed");
    became_zero.push_back(line);

    // a 64 B line written in place stays 64 B
    line = line_at(bank, 4, find_superblock(bank, 4, '{KIND_RAW, -1, -1, -1}, 5000), 0);
    read_line_sync(0, line);
    expect_hit_macros(1, line, 4, "64 B line");
    write_line_data_sync(2, line, '0);
    expect_hit_macros(3, line, 4, "64 B line zeroed in place");
    write_line_data_sync(2, line, kind_data($urandom, KIND_4X));
    expect_hit_macros(3, line, 4, "64 B line rewritten compressible in place");
  end

  // dirty zero lines leave as 64 zero bytes
  foreach (became_zero[i]) begin
    flush_set(became_zero[i], EVICT_TAGS + 1000 + 10 * i);
    record = written_back(became_zero[i]);
    if (record < 0) begin
      fail($sformatf("dirty zero line %010h was never written back", became_zero[i]));
    end else begin
      if (mem_write_log[record].data != '0)
        fail($sformatf("dirty zero line %010h written back with data", became_zero[i]));
      if (mem_write_log[record].poison)
        fail($sformatf("dirty zero line %010h written back with WUSER set", became_zero[i]));
    end
  end
  final_readback();
endtask

// CTRL.COMP_MODE and CTRL.ZERO_EN, sampled at the miss or the extraction
task automatic mode_case(int set, bit [31:0] mode, int macros_2x, int macros_4x, int macros_zero);
  addr_t line;
  string what;
  reg_write(REG_CTRL, mode);
  for (int bank = 0; bank < BANKS; bank++) begin
    what = $sformatf("CTRL %0h", mode);
    line = line_at(bank, set, find_superblock(bank, set, '{KIND_2X, -1, -1, -1}, 6000), 0);
    read_line_sync(0, line);
    expect_hit_macros(1, line, macros_2x, {what, " 2x line"});
    line = line_at(bank, set, find_superblock(bank, set, '{KIND_4X, -1, -1, -1}, 6000), 0);
    read_line_sync(0, line);
    expect_hit_macros(1, line, macros_4x, {what, " 4x line"});
    line = line_at(bank, set, find_superblock(bank, set, '{KIND_ZERO, -1, -1, -1}, 6000), 0);
    read_line_sync(0, line);
    expect_hit_macros(1, line, macros_zero, {what, " zero line"});
  end
endtask

task automatic test_cmp_modes();
  addr_t line;
  txn t;
  need_mix();
  start();
  reg_expect(REG_CTRL, CTRL_DEFAULT);
  mode_case(1, CTRL_DEFAULT, 2, 1, 0);
  mode_case(2, CTRL_PRED_EN | CTRL_ZERO_EN | CTRL_COMP_OFF, 4, 4, 0);
  mode_case(3, CTRL_PRED_EN | CTRL_COMP_OFF, 4, 4, 4);
  mode_case(4, CTRL_PRED_EN, 2, 1, 1);
  mode_case(5, CTRL_PRED_EN | CTRL_ZERO_EN | CTRL_COMP_ON, 2, 1, 0);
  mode_case(6, CTRL_PRED_EN | CTRL_ZERO_EN | 3, 4, 4, 0);

  // the mode of a fill is the one at its miss decision
  for (int bank = 0; bank < BANKS; bank++) begin
    reg_write(REG_CTRL, CTRL_DEFAULT);
    line = line_at(bank, 7, find_superblock(bank, 7, '{KIND_2X, -1, -1, -1}, 6500), 0);
    mem_cfg[bank/2].hold_r = 1;
    t = read_line(0, line);
    while (mem_reads_open[bank/2] == 0) tick(1);
    reg_write(REG_CTRL, CTRL_DEFAULT | CTRL_COMP_OFF);
    mem_cfg[bank/2].hold_r = 0;
    wait_txn(t);
    expect_hit_macros(1, line, 2, "2x line missed with compression on");

    line = line_at(bank, 8, find_superblock(bank, 8, '{KIND_2X, -1, -1, -1}, 6500), 0);
    mem_cfg[bank/2].hold_r = 1;
    t = read_line(0, line);
    while (mem_reads_open[bank/2] == 0) tick(1);
    reg_write(REG_CTRL, CTRL_DEFAULT);
    mem_cfg[bank/2].hold_r = 0;
    wait_txn(t);
    expect_hit_macros(1, line, 4, "2x line missed with compression off");

    // an extraction under mode 1 refills the line as 64 B
    line = line_at(bank, 9, find_superblock(bank, 9, '{KIND_2X, -1, -1, -1}, 6500), 0);
    read_line_sync(0, line);
    expect_hit_macros(1, line, 2, "2x line");
    reg_write(REG_CTRL, CTRL_DEFAULT | CTRL_COMP_OFF);
    write_word_sync(2, line + 40'h30, 32'h7);
    expect_hit_macros(3, line, 4, "2x line extracted with compression off");
  end
  reg_write(REG_CTRL, CTRL_DEFAULT);
  final_readback();
endtask

// A fill for S returns while a fill of another superblock empties the way of S. Port 0 may
// allocate into way 0 alone, so its fill must empty the way that holds S.
task automatic evict_race_case(int bank, int set, int delay, bit sibling_first);
  addr_t lines[4];
  addr_t other;
  txn sibling;
  txn intruder;
  int tag;
  tag = four_4x_superblock(bank, set, 7000);
  superblock_lines(bank, set, tag, lines);
  other = line_at(bank, set, find_superblock(bank, set, '{KIND_RAW, -1, -1, -1}, tag + 1), 0);
  read_line_sync(1, lines[0]);
  write_line_data_sync(1, lines[2], kind_data($urandom, KIND_4X));
  wait_fills();

  reg_write(REG_PART_MASK, 32'h1);
  mem_cfg[bank/2].latency = 40;
  mem_cfg[bank/2].jitter  = 0;
  if (sibling_first) begin
    sibling = read_line(1, lines[1]);
    tick(delay);
    intruder = read_line(0, other);
  end else begin
    intruder = read_line(0, other);
    tick(delay);
    sibling = read_line(1, lines[1]);
  end
  wait_txn(sibling);
  wait_txn(intruder);

  // the fill samples the mask again at its decision, after the read data has returned
  wait_fills();
  mem_defaults();
  reg_write(REG_PART_MASK, 32'hffff);
  if (count_write_backs(lines[2][39:6]) == 0)
    fail($sformatf("dirty line %010h was not written back when its way was emptied", lines[2]));
  foreach (lines[i]) read_line_sync(2, lines[i]);
  read_line_sync(3, other);
endtask

task automatic test_cmp_evict_race();
  int cases;
  cmp_start();
  cases = 0;
  for (int delay = 0; delay < 12; delay++) begin
    for (int order = 0; order < 2; order++) begin
      evict_race_case(cases % BANKS, 1 + (cases / BANKS) % (NUM_SETS - 1), delay, order);
      cases++;
    end
  end
  wait_memory_quiet();
  final_readback();
endtask

// four 4x lines in one way, lines 2 and 3 dirty, with a double-bit error in the macro of the
// failing line, which is 0 or 2
task automatic poisoned_4x_way(int bank, int set, int first_tag, int failing,
                               output addr_t lines[4], output line_t written[4]);
  superblock_lines(bank, set, four_4x_superblock(bank, set, first_tag), lines);
  for (int i = 0; i < 4; i++) begin
    if (i == failing) inject(1, bank, 64'h3);
    if (i < 2) begin
      read_line_sync(0, lines[i]);
    end else begin
      written[i] = kind_data($urandom, KIND_4X);
      write_line_data_sync(i, lines[i], written[i]);
    end
    if (i == failing) begin
      wait_injected();
      hl_tb_log::fault_site(bank, lines[i][39:6], 1, 2);
    end
  end
  wait_fills();
endtask

task automatic test_cmp_ecc_4x();
  addr_t lines[4];
  line_t written[4];
  int failing;
  int record;
  int extract;
  if (!$value$plusargs("extract=%d", extract)) extract = 0;
  poison_allowed = 1;
  cmp_start();
  reg_write(REG_IRQ_ENABLE, 32'hf);
  for (int round = 0; round < 2 * BANKS && !extract; round++) begin
    int bank;
    bank = round % BANKS;
    failing = round < BANKS ? 0 : 2;
    poisoned_4x_way(bank, 1 + round, 8000, failing, lines, written);

    // the first read finds the error and the poison marks every line of the way
    expect_slverr(1, lines[failing], "4x line with a double-bit error");
    expect_error_log(ERR_DATA_UNCORRECTABLE, bank, lines[failing], 1);
    expect_irq(1);
    tick(200);
    clear_errors();
    foreach (lines[i]) if (i != failing) expect_slverr((i + 1) % PORTS, lines[i], "4x sibling");

    // the clean lines are dropped and the dirty ones leave with WUSER set
    flush_set(lines[3], EVICT_TAGS + 2000 + 10 * round);
    for (int i = 0; i < 2; i++)
    if (count_write_backs(lines[i][39:6]) > 0)
      fail($sformatf("clean poisoned line %010h was written back", lines[i]));
    for (int i = 2; i < 4; i++) begin
      record = written_back(lines[i]);
      if (record < 0) begin
        fail($sformatf("dirty poisoned line %010h never written back", lines[i]));
      end else begin
        if (!mem_write_log[record].poison)
          fail($sformatf("poisoned 4x line %010h written back with WUSER 0", lines[i]));
        if (i != failing && mem_write_log[record].data != written[i])
          fail($sformatf("poisoned 4x line %010h written back with other data", lines[i]));
        unsettle_from_memory(lines[i][39:6]);
      end
    end
    foreach (lines[i]) read_line_sync(3, lines[i], EXPECT_OKAY);
    clear_errors();
  end

  // the read of an extraction finds the error, and every line of the way is poisoned
  for (int round = 0; round < 2 * BANKS && extract; round++) begin
    int bank;
    txn t;
    bank = round % BANKS;
    failing = round < BANKS ? 0 : 2;
    poisoned_4x_way(bank, 1 + round, 30000, failing, lines, written);
    t = write_burst(0, 8'h1, lines[failing] + 40'h8, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
    wait_txn(t);
    expect_error_log(ERR_DATA_UNCORRECTABLE, bank, lines[failing], 1);
    tick(200);
    clear_errors();
    foreach (lines[i])
    expect_slverr((i + 1) % PORTS, lines[i], "4x line after a failed extraction");

    // a sibling keeps its poison through its own extraction
    t = write_burst(1, 8'h2, lines[failing^1] + 40'h20, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
    wait_txn(t);
    expect_slverr(2, lines[failing^1], "4x sibling extracted after the failed extraction");

    flush_set(lines[3], EVICT_TAGS + 2500 + 10 * round);
    foreach (lines[i]) begin
      record = written_back(lines[i]);
      if (record >= 0 && !mem_write_log[record].poison)
        fail($sformatf("poisoned 4x line %010h written back with WUSER 0", lines[i]));
      if (record >= 0) unsettle_from_memory(lines[i][39:6]);
      else if (i >= 2 || i == failing || i == (failing ^ 1))
        fail($sformatf("dirty poisoned line %010h never written back", lines[i]));
    end
    clear_errors();
  end
  final_readback();
endtask

// design-review R6: poison through extraction
task automatic test_cmp_poison_extract();
  addr_t lines[4];
  line_t written[4];
  txn partial;
  txn failing_partial;
  int record;
  line_t stored;
  poison_allowed = 1;
  cmp_start();
  for (int bank = 0; bank < BANKS; bank++) begin
    poisoned_4x_way(bank, 1 + bank, 9000, 0, lines, written);
    expect_slverr(1, lines[0], "4x line with a double-bit error");
    tick(200);
    clear_errors();

    // a partial write to a poisoned compressed line is performed and the poison stays
    partial = write_burst(2, 8'h1, lines[1] + 40'h8, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
    wait_txn(partial);
    expect_slverr(3, lines[1], "poisoned 4x line after a partial write");

    // a full-line write clears it
    write_line_data_sync(0, lines[2], kind_data($urandom, KIND_4X));
    expect_hit_macros(1, lines[2], 1, "poisoned 4x line after a full-line write");

    // a partial write whose extraction read fails is merged and the line stays poisoned
    failing_partial = write_burst(2, 8'h2, lines[0] + 40'h18, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
    wait_txn(failing_partial);
    expect_slverr(3, lines[0], "4x line after a partial write over its error");
    tick(100);
    clear_errors();

    flush_set(lines[1], EVICT_TAGS + 3000 + 10 * bank);
    record = written_back(lines[1]);
    if (record < 0) begin
      fail($sformatf("poisoned dirty line %010h never written back", lines[1]));
    end else begin
      stored = mem_write_log[record].data;
      if (!mem_write_log[record].poison)
        fail($sformatf("poisoned line %010h written back with WUSER 0", lines[1]));
      if (stored[64+:64] != partial.wdata[0][64+:64])
        fail($sformatf("bytes written to poisoned line %010h were lost", lines[1]));
    end
    record = written_back(lines[0]);
    if (record < 0) begin
      fail($sformatf("poisoned dirty line %010h never written back", lines[0]));
    end else begin
      stored = mem_write_log[record].data;
      if (!mem_write_log[record].poison)
        fail($sformatf("line %010h written back with WUSER 0 after a failed extraction", lines[0]));
      if (stored[192+:64] != failing_partial.wdata[0][192+:64])
        fail($sformatf("bytes merged over the failed extraction of %010h were lost", lines[0]));
    end
    unsettle_from_memory(lines[0][39:6]);
    unsettle_from_memory(lines[1][39:6]);
    clear_errors();
  end

  // a partial write to a 2x line whose error no read has found yet
  for (int bank = 0; bank < BANKS; bank++) begin
    int tag;
    txn t;
    tag = find_superblock(bank, 6 + bank, '{KIND_2X, KIND_2X, -1, -1}, 9900);
    superblock_lines(bank, 6 + bank, tag, lines);
    inject(1, bank, 64'h3);
    read_line_sync(0, lines[0]);
    wait_injected();
    read_line_sync(1, lines[1]);
    failing_partial = write_burst(2, 8'h2, lines[0] + 40'h28, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
    wait_txn(failing_partial);
    expect_slverr(3, lines[0], "2x line after a failed extraction");
    expect_error_log(ERR_DATA_UNCORRECTABLE, bank, lines[0], 1);
    tick(200);
    clear_errors();

    // only the data of the sibling is checked here, its poison on 4x ways by the extract run
    t = read_line(0, lines[1], EXPECT_ANY);
    wait_txn(t);
    note($sformatf(
         "2x sibling %010h after the failed extraction: %s",
         lines[1],
         t.had_error ? "SLVERR" : "OKAY"
         ));
    flush_set(lines[0], EVICT_TAGS + 5000 + 10 * bank);
    record = written_back(lines[0]);
    if (record < 0) fail($sformatf("poisoned dirty line %010h never written back", lines[0]));
    else if (!mem_write_log[record].poison)
      fail($sformatf("line %010h written back with WUSER 0 after a failed extraction", lines[0]));
    else if (mem_write_log[record].data[320+:64] != failing_partial.wdata[0][64+:64])
      fail($sformatf("bytes merged over the failed extraction of %010h were lost", lines[0]));
    if (record >= 0) unsettle_from_memory(lines[0][39:6]);
    if (count_write_backs(lines[1][39:6], 1) > 0) unsettle_from_memory(lines[1][39:6]);
    clear_errors();
  end
  final_readback();
endtask

// poisoned 2x victims leave with m_axi_wuser set
task automatic test_cmp_victim_wuser();
  addr_t lines[4];
  line_t written;
  int record;
  int tag;
  poison_allowed = 1;
  cmp_start();
  for (int bank = 0; bank < BANKS; bank++) begin
    // poisoned by a read, the dirty sibling with good data too
    tag = find_superblock(bank, 1 + bank, '{KIND_2X, KIND_2X, -1, -1}, 11000);
    superblock_lines(bank, 1 + bank, tag, lines);
    inject(1, bank, 64'h3);
    write_line_data_sync(0, lines[0], kind_data($urandom, KIND_2X));
    wait_injected();
    written = kind_data($urandom, KIND_2X);
    write_line_data_sync(1, lines[1], written);
    wait_fills();
    expect_slverr(2, lines[0], "2x line with a double-bit error");
    tick(200);
    clear_errors();
    expect_slverr(3, lines[1], "2x sibling of a failing line");

    flush_set(lines[1], EVICT_TAGS + 6000 + 10 * bank);
    record = written_back(lines[1]);
    if (record < 0) begin
      fail($sformatf("poisoned 2x line %010h never written back", lines[1]));
    end else begin
      if (!mem_write_log[record].poison)
        fail($sformatf("poisoned 2x line %010h written back with WUSER 0", lines[1]));
      if (mem_write_log[record].data != written)
        fail($sformatf("poisoned 2x line %010h written back with other data", lines[1]));
    end
    if (count_write_backs(lines[0][39:6], 1) == 0)
      fail($sformatf("poisoned 2x line %010h not written back with WUSER set", lines[0]));
    unsettle_from_memory(lines[0][39:6]);
    unsettle_from_memory(lines[1][39:6]);
    clear_errors();

    // an error that only the victim read finds, so memory then holds unknown data
    tag = find_superblock(bank, 6 + bank, '{KIND_2X, -1, -1, -1}, 12000);
    superblock_lines(bank, 6 + bank, tag, lines);
    inject(1, bank, 64'h3);
    write_line_data_sync(0, lines[0], kind_data($urandom, KIND_2X));
    wait_injected();
    hl_tb_log::fault_site(bank, lines[0][39:6], 1, 2);
    flush_set(lines[0], EVICT_TAGS + 7000 + 10 * bank);
    record = written_back(lines[0]);
    if (record < 0) fail($sformatf("dirty 2x line %010h never written back", lines[0]));
    else if (!mem_write_log[record].poison)
      fail($sformatf("2x line %010h with a double-bit error written back with WUSER 0", lines[0]));
    expect_error_log(ERR_DATA_UNCORRECTABLE, bank, lines[0], 1);
    unsettle_from_memory(lines[0][39:6]);
    clear_errors();
  end
  final_readback();
endtask

// design-review R9: only a free slot of exactly the line's class costs nothing, and a way with
// only zero lines takes the class of its first data line
task automatic test_cmp_exact_class();
  addr_t lines[4];
  int tag;
  cmp_start();
  for (int bank = 0; bank < BANKS; bank++) begin
    // a 32 B way of S with a free slot, then 4x lines of S
    tag = find_superblock(bank, 1 + bank, '{-1, KIND_4X, KIND_2X, -1}, 13000);
    superblock_lines(bank, 1 + bank, tag, lines);
    read_line_sync(0, lines[2]);
    read_line_sync(1, lines[1]);
    write_line_data_sync(2, lines[3], kind_data($urandom, KIND_4X));
    write_line_data_sync(3, lines[0], kind_data($urandom, KIND_2X));
    wait_fills();
    expect_hit_macros(3, lines[2], 2, "2x line");
    expect_hit_macros(0, lines[1], 1, "4x line beside a 32 B way with a free slot");
    expect_hit_macros(1, lines[3], 1, "second 4x line");
    expect_hit_macros(2, lines[0], 2, "second 2x line");

    // a way of zero lines
    tag = find_superblock(bank, 6 + bank, '{KIND_ZERO, KIND_4X, KIND_2X, -1}, 13000);
    superblock_lines(bank, 6 + bank, tag, lines);
    read_line_sync(0, lines[0]);
    read_line_sync(1, lines[1]);
    write_line_data_sync(2, lines[3], '0);
    wait_fills();
    read_line_sync(3, lines[2]);
    expect_hit_macros(0, lines[0], 0, "zero line after a 4x sibling took its way");
    expect_hit_macros(1, lines[1], 1, "4x line in a way of zero lines");
    expect_hit_macros(2, lines[3], 0, "zero line written to a superblock with a tag");
    expect_hit_macros(3, lines[2], 2, "2x line of a superblock with a 16 B way");
  end
  final_readback();
endtask

// design-review R11: fills above the compressor's rate wait in the fill buffer
localparam int RATE_MISSES = 160;

int bank0_memory_lines;
bit rate_counting;

always @(posedge clk) begin
  if (rate_counting && m_axi_rvalid[0] && m_axi_rready[0] && !m_axi_rid[6]) bank0_memory_lines++;
end

function automatic addr_t rate_line(int index);
  return line_at(0, (index / 4) % NUM_SETS, 14000 + index / (4 * NUM_SETS), index % 4);
endfunction

task automatic rate_misses(int port, int first, int count);
  txn t;
  for (int i = first; i < first + count; i++) begin
    t = read_line(port, rate_line(PORTS * i + port));
    wait_queue(port, 8);
  end
endtask

task automatic rate_writes(int port, int count);
  txn t;
  for (int i = 0; i < count; i++) begin
    t = write_burst(
        port,
        8'(i % 4),
        rate_line(
            $urandom % (PORTS * RATE_MISSES)
        ) + 40'(8 * (i % 8)),
        0,
        3,
        BURST_INCR,
        0
    );
    wait_queue(port, 8);
  end
endtask

task automatic test_cmp_rate();
  bit [31:0] fills_start;
  bit [31:0] fills_now;
  bit [31:0] misses_start;
  bit [31:0] misses_end;
  int backlog;
  int backlog_max;
  longint window_start;
  longint window_cycles;
  bit generating;
  cmp_start();
  for (int p = 0; p < PORTS; p++) port_cfg[p].max_reads = 32;
  for (int m = 0; m < MASTERS; m++) begin
    mem_cfg[m].latency = 16;
    mem_cfg[m].jitter  = 0;
  end
  read_counter(0, CNT_FILL, fills_start);
  read_counter(0, CNT_READ_MISS, misses_start);
  backlog_max = 0;
  bank0_memory_lines = 0;
  rate_counting = 1;
  generating = 1;
  window_start = cycle;
  fork
    begin
      fork
        rate_misses(0, 0, RATE_MISSES);
        rate_misses(1, 0, RATE_MISSES);
        rate_misses(2, 0, RATE_MISSES);
        rate_misses(3, 0, RATE_MISSES);
      join
      generating = 0;
    end
    while (generating || !idle()) begin
      read_counter(0, CNT_FILL, fills_now);
      backlog = bank0_memory_lines - int'(fills_now - fills_start);
      if (backlog > backlog_max) backlog_max = backlog;
    end
  join
  wait_idle();
  window_cycles = cycle - window_start;
  rate_counting = 0;
  tick(100);
  read_counter(0, CNT_FILL, fills_now);
  read_counter(0, CNT_READ_MISS, misses_end);
  $display("MEASURE cmp_fill_backlog_max %0d lines", backlog_max);
  $display("MEASURE cmp_fills_per_cycle bank 0 %0.3f, memory lines per cycle %0.3f",
           real'(fills_now - fills_start) / real'(window_cycles),
           real'(bank0_memory_lines) / real'(window_cycles));
  if (backlog_max < 4) fail("the run never loaded the compressor past its rate");
  if (fills_now - fills_start != misses_end - misses_start)
    fail($sformatf(
         "%0d read misses of distinct lines gave %0d fills",
         misses_end - misses_start,
         fills_now - fills_start
         ));
  if (bank0_memory_lines != int'(misses_end - misses_start))
    fail($sformatf(
         "%0d read misses read %0d lines from memory", misses_end - misses_start, bank0_memory_lines
         ));

  // write refills of resident lines mixed with new misses
  fork
    rate_writes(0, 200);
    rate_writes(1, 200);
    rate_misses(2, RATE_MISSES, RATE_MISSES);
    rate_misses(3, RATE_MISSES, RATE_MISSES);
  join
  wait_idle();
  final_readback();
endtask

// A partial write extracts a 4x line from slot 0 while a fill of a sibling, released from
// memory around the same cycle, can take the freed slot. The extraction must read the old data
// before the fill writes the slot.
task automatic extract_race_case(int bank, int set, int offset);
  addr_t lines[4];
  txn sibling;
  txn write;
  txn racing_read;
  superblock_lines(bank, set, find_superblock(bank, set, '{KIND_4X, -1, -1, KIND_4X}, 17000),
                   lines);
  read_line_sync(0, lines[0]);
  wait_fills();

  mem_cfg[bank/2].latency = 2;
  mem_cfg[bank/2].jitter = 0;
  mem_cfg[bank/2].hold_r = 1;
  sibling = read_line(1, lines[3]);
  while (mem_reads_open[bank/2] == 0) tick(1);

  // the sibling's fill reaches the tag pipeline about 14 cycles after its release
  if (offset < 0) begin
    mem_cfg[bank/2].hold_r = 0;
    tick(-offset);
    write = write_burst(2, 8'h1, lines[0] + 40'h8, 0, 3, BURST_INCR, 0);
  end else begin
    write = write_burst(2, 8'h1, lines[0] + 40'h8, 0, 3, BURST_INCR, 0);
    tick(offset);
    mem_cfg[bank/2].hold_r = 0;
  end
  racing_read = read_line(3, lines[0]);
  wait_txn(sibling);
  wait_txn(write);
  wait_txn(racing_read);
  mem_defaults();

  read_line_sync(0, lines[0]);
  read_line_sync(1, lines[3]);
endtask

task automatic test_cmp_extract_race();
  cmp_start();
  for (int offset = -24; offset < 4; offset++)
    extract_race_case((offset + 24) % BANKS, 1 + (offset + 24) / BANKS, offset);
  wait_memory_quiet();
  final_readback();
endtask

// Four dirty lines leave one way together while memory holds their B responses, and misses to
// them follow at once. Each miss must wait for the B of its line's write-back.
task automatic victim_hazard_case(int bank, int set);
  addr_t lines[4];
  addr_t other;
  line_t written[4];
  txn t;
  txn reads[$];
  int tag;
  tag = four_4x_superblock(bank, set, 18000);
  superblock_lines(bank, set, tag, lines);
  other = line_at(bank, set, tag + 1, 0);
  foreach (lines[i]) begin
    written[i] = kind_data($urandom, KIND_4X);
    write_line_data_sync(i % PORTS, lines[i], written[i]);
  end
  wait_fills();

  mem_cfg[bank/2].hold_b = 1;
  reg_write(REG_PART_MASK, 32'h1);
  t = read_line(0, other);
  wait_txn(t);
  wait_fills();
  reg_write(REG_PART_MASK, 32'hffff);
  foreach (lines[i]) reads.push_back(read_line(1 + i % 3, lines[i]));
  tick(200);
  foreach (lines[i])
    if (count_write_backs(lines[i][39:6]) == 0)
      fail($sformatf("dirty line %010h of the emptied way was not written back", lines[i]));
  foreach (reads[i])
    if (reads[i].done)
      fail($sformatf("miss to line %010h completed before the B of its write-back", lines[i]));
  mem_cfg[bank/2].hold_b = 0;
  foreach (reads[i]) wait_txn(reads[i]);
endtask

task automatic test_cmp_victim_hazard();
  cmp_start();
  for (int round = 0; round < 2 * BANKS; round++) victim_hazard_case(round % BANKS, 1 + round);
  final_readback();
endtask

// Four compressed dirty victims of each of six fills in the two banks of one write-back unit,
// evicted together, so that victims keep arriving behind those that wait for the decompressor.
// The bound checker of the unit times every wait.
localparam int VICTIM_ORDER_SETS = 3;
localparam int VICTIM_ORDER_DEPTH = 8;
int victim_order_depth;
bit victim_order_watch;

always @(posedge clk) begin
  if (victim_order_watch && int'(u_dut.g_master[0].u_wb.u_dcmp_order.count) > victim_order_depth)
    victim_order_depth <= int'(u_dut.g_master[0].u_wb.u_dcmp_order.count);
end

task automatic test_cmp_victim_order();
  addr_t lines[2][VICTIM_ORDER_SETS][4];
  line_t written[2][VICTIM_ORDER_SETS][4];
  txn reads[$];
  int record;
  cmp_start();
  for (int bank = 0; bank < 2; bank++) begin
    for (int set = 0; set < VICTIM_ORDER_SETS; set++) begin
      superblock_lines(bank, 1 + set, four_4x_superblock(bank, 1 + set, 19000), lines[bank][set]);
      for (int i = 0; i < 4; i++) begin
        written[bank][set][i] = kind_data($urandom, KIND_4X);
        write_line_data_sync(i % PORTS, lines[bank][set][i], written[bank][set][i]);
      end
    end
  end
  wait_fills();

  // the partition mask holds port 0 to way 0, which holds each superblock written above
  reg_write(REG_PART_MASK, 32'h1);
  victim_order_depth = 0;
  victim_order_watch = 1;
  for (int set = 0; set < VICTIM_ORDER_SETS; set++)
    for (int bank = 0; bank < 2; bank++)
      reads.push_back(read_line(0, line_at(bank, 1 + set, EVICT_TAGS + 10 * set + bank, 0)));
  foreach (reads[i]) wait_txn(reads[i]);
  wait_fills();
  tick(1000);
  victim_order_watch = 0;
  reg_write(REG_PART_MASK, 32'hffff);

  for (int bank = 0; bank < 2; bank++) begin
    for (int set = 0; set < VICTIM_ORDER_SETS; set++) begin
      for (int i = 0; i < 4; i++) begin
        record = written_back(lines[bank][set][i]);
        if (count_write_backs(lines[bank][set][i][39:6]) != 1)
          fail($sformatf(
               "4x line %010h written back %0d times, expected once",
               lines[bank][set][i],
               count_write_backs(
                   lines[bank][set][i][39:6]
               )
               ));
        else if (mem_write_log[record].data != written[bank][set][i])
          fail($sformatf("4x line %010h written back with other data", lines[bank][set][i]));
      end
    end
  end
  $display("victim order: at most %0d compressed victims waited for the decompressor",
           victim_order_depth);
  if (victim_order_depth < VICTIM_ORDER_DEPTH)
    fail($sformatf(
         "at most %0d compressed victims waited for the decompressor, expected %0d",
         victim_order_depth,
         VICTIM_ORDER_DEPTH
         ));
  final_readback();
endtask

// random traffic with memory errors on the mix
task automatic test_cmp_mem_error();
  int count;
  if (!$value$plusargs("count=%d", count)) count = 300;
  poison_allowed = 1;
  auto_unsettle  = 1;
  need_mix();
  start();
  random_backpressure(50);
  memory_backpressure(70);
  for (int m = 0; m < MASTERS; m++) begin
    mem_cfg[m].r_error_pct = 3;
    mem_cfg[m].b_error_pct = 3;
  end
  traffic_expect = EXPECT_ANY;
  random_traffic(count / 2, 40'h0b_0000_0000, 8 * NUM_SETS * NUM_WAYS, 50, 16);
  random_traffic(count / 2, 40'h0b_0000_0000, 16, 50, 8);
  for (int m = 0; m < MASTERS; m++) begin
    mem_cfg[m].r_error_pct = 0;
    mem_cfg[m].b_error_pct = 0;
  end
  final_readback();
endtask

// unloaded read hits on compressed and zero lines
localparam int CMP_HIT_LATENCY_LIMIT = 23;

task automatic test_cmp_hit_latency();
  txn t;
  addr_t line;
  longint worst[4];
  longint latency;
  int kinds[3];
  int limit;
  cmp_start();
  kinds = '{KIND_2X, KIND_4X, KIND_ZERO};
  worst = '{default: 0};
  for (int p = 0; p < PORTS; p++) begin
    for (int b = 0; b < BANKS; b++) begin
      foreach (kinds[k]) begin
        int set;
        int wanted[4];
        set = (4 * p + k) % NUM_SETS;
        wanted = '{kinds[k], -1, -1, -1};
        line = line_at(b, set, find_superblock(b, set, wanted, 15000 + 100 * p), 0);
        limit = kinds[k] == KIND_ZERO ? HIT_LATENCY_LIMIT : CMP_HIT_LATENCY_LIMIT;
        read_line_sync(p, line);
        tick(100);
        t = read_burst(p, 8'h0, line, 0, 5, BURST_INCR);
        wait_txn(t);
        latency = t.first_time - t.issue_time;
        if (latency > worst[kinds[k]]) worst[kinds[k]] = latency;
        if (latency > limit)
          fail($sformatf(
               "port %0d bank %0d: read hit on a %s line took %0d cycles, limit %0d",
               p,
               b,
               kind_name(
                   kinds[k]
               ),
               latency,
               limit
               ));
        tick(20);
        expect_hit_macros(p, line, kind_macros(kinds[k]), {kind_name(kinds[k]), " line"});
      end
    end
  end
  $display("MEASURE cmp_hit_latency_cycles %0d limit %0d (2x %0d, 4x %0d)",
           worst[KIND_2X] > worst[KIND_4X] ? worst[KIND_2X] : worst[KIND_4X],
           CMP_HIT_LATENCY_LIMIT, worst[KIND_2X], worst[KIND_4X]);
  $display("MEASURE zero_hit_latency_cycles %0d limit %0d", worst[KIND_ZERO], HIT_LATENCY_LIMIT);
endtask

// data macros per read hit on the mix, from the bank counters
localparam real HIT_MACROS_LIMIT = 2.5;

task automatic test_hit_macros();
  addr_t lines[$];
  int kind_count[4];
  bit [31:0] hits_before[BANKS];
  bit [31:0] macros_before[BANKS];
  bit [31:0] misses_before[BANKS];
  bit [31:0] value;
  longint hits;
  longint macros;
  longint misses;
  real average;
  real expected;
  txn t;
  need_mix();
  start();

  // one superblock per set, so every line fits whatever its class
  kind_count = '{default: 0};
  for (int b = 0; b < BANKS; b++)
    for (int s = 0; s < NUM_SETS; s++)
      for (int i = 0; i < 4; i++) begin
        addr_t line;
        line = line_at(b, s, 16000, i);
        lines.push_back(line);
        kind_count[line_kind(line[39:6])]++;
      end
  expected = 0.0;
  for (int k = 0; k < 4; k++) expected += real'(kind_count[k] * kind_macros(k));
  expected = expected / real'(lines.size());
  $display("lines: %0d raw, %0d 2x, %0d 4x, %0d zero", kind_count[KIND_RAW], kind_count[KIND_2X],
           kind_count[KIND_4X], kind_count[KIND_ZERO]);

  foreach (lines[i]) begin
    t = read_line(i % PORTS, lines[i]);
    wait_queue(i % PORTS, 8);
  end
  wait_idle();
  for (int b = 0; b < BANKS; b++) begin
    read_counter(b, CNT_READ_HIT, hits_before[b]);
    read_counter(b, CNT_HIT_MACROS, macros_before[b]);
    read_counter(b, CNT_READ_MISS, misses_before[b]);
  end
  for (int round = 0; round < 4; round++) begin
    lines.shuffle();
    foreach (lines[i]) begin
      t = read_line(i % PORTS, lines[i]);
      wait_queue(i % PORTS, 8);
    end
  end
  wait_idle();
  hits   = 0;
  macros = 0;
  misses = 0;
  for (int b = 0; b < BANKS; b++) begin
    read_counter(b, CNT_READ_HIT, value);
    hits += value - hits_before[b];
    read_counter(b, CNT_HIT_MACROS, value);
    macros += value - macros_before[b];
    read_counter(b, CNT_READ_MISS, value);
    misses += value - misses_before[b];
  end
  average = hits > 0 ? real'(macros) / real'(hits) : 4.0;
  $display(
      "MEASURE hit_macros_per_read_hit %0.3f limit %0.1f (%0d hits, %0d misses, %0.3f by class)",
      average, HIT_MACROS_LIMIT, hits, misses, expected);
  if (hits == 0) fail("no read hits were counted");
  if (average > HIT_MACROS_LIMIT)
    fail($sformatf(
         "read hits enabled %0.3f data macros on average, limit %0.1f", average, HIT_MACROS_LIMIT));
endtask

// dispatch
`HL_TB_TEST("cmp-grow", test_cmp_grow())
`HL_TB_TEST("cmp-zero", test_cmp_zero())
`HL_TB_TEST("cmp-modes", test_cmp_modes())
`HL_TB_TEST("cmp-evict-race", test_cmp_evict_race())
`HL_TB_TEST("cmp-ecc-4x", test_cmp_ecc_4x())
`HL_TB_TEST("cmp-poison-extract", test_cmp_poison_extract())
`HL_TB_TEST("cmp-victim-wuser", test_cmp_victim_wuser())
`HL_TB_TEST("cmp-exact-class", test_cmp_exact_class())
`HL_TB_TEST("cmp-rate", test_cmp_rate())
`HL_TB_TEST("cmp-extract-race", test_cmp_extract_race())
`HL_TB_TEST("cmp-victim-hazard", test_cmp_victim_hazard())
`HL_TB_TEST("cmp-victim-order", test_cmp_victim_order())
`HL_TB_TEST("cmp-mem-error", test_cmp_mem_error())
`HL_TB_TEST("cmp-hit-latency", test_cmp_hit_latency())
`HL_TB_TEST("hit-macros", test_hit_macros())
