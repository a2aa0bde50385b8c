// A read finds a double-bit error in macro 0 of a 64 B line while a partial write from another
// port, admitted up to a few cycles later, touches another macro or no byte at all. The read
// poisons the line, the partial write keeps the poison, so a later read is SLVERR even after
// macro 0 has been rewritten whole.
task automatic poison_partial_race(int bank, int set, int tag, int delay, int mode);
  addr_t line;
  txn r;
  txn w;
  txn t;
  line = line_at(bank, set, tag);

  // the line is placed clean, then macro 0 alone is rewritten with a double-bit flip
  read_line_sync(2, line);
  inject(1, bank, 64'h3);
  t = write_burst(3, 8'h3, line, 0, 4, BURST_INCR, 0);
  wait_txn(t);
  wait_injected();
  tick(20);

  // mode 0 writes byte 63, mode 1 writes no byte, mode 2 rewrites macro 0 whole
  r = read_line(0, line, EXPECT_ANY);
  r.check_data = 0;
  tick(delay);
  case (mode)
    0: w = write_burst(1, 8'h1, line + 40'd63, 0, 0, BURST_INCR, 0, EXPECT_OKAY);
    1: w = write_burst(1, 8'h1, line + 40'd63, 0, 0, BURST_INCR, 2, EXPECT_OKAY);
    default: w = write_burst(1, 8'h1, line, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  endcase
  wait_txn(r);
  wait_txn(w);
  if (r.had_error && !every_beat_slverr(r))
    fail($sformatf("line %010h: SLVERR on some beats only", line));
  if (!r.had_error && mode != 2)
    fail($sformatf("line %010h: read of a double-bit error answered OKAY", line));
  tick(100);

  // macro 0 is rewritten whole, and the line must stay poisoned when the read failed
  t = write_burst(2, 8'h2, line, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(t);
  t = read_line(3, line, EXPECT_ANY);
  t.check_data = 0;
  wait_txn(t);
  if (r.had_error && !t.had_error)
    fail($sformatf(
         "line %010h: OKAY after a failed read and partial writes (mode %0d, delay %0d)",
         line,
         mode,
         delay
         ));
  if (t.had_error && !every_beat_slverr(t))
    fail($sformatf("line %010h: SLVERR on some beats only", line));
  if (!r.had_error && t.had_error)
    fail($sformatf("line %010h: SLVERR although no read failed (mode %0d)", line, mode));
  clear_errors();
endtask

task automatic test_poison_partial_race();
  poison_allowed = 1;
  start();
  for (int mode = 0; mode < 3; mode++)
  for (int delay = 0; delay < 8; delay++)
    poison_partial_race((mode + delay) % BANKS, 1 + delay, 900 + 16 * mode + delay, delay, mode);
  wait_memory_quiet();
  final_readback();
endtask

// The same race on a 2x or 4x way, built with the compressed-storage helpers. Line 0 of the
// superblock has a double-bit error in its macros. A read of line 0 takes the record and a
// partial write of line 0 from another port follows, which extracts the line and finds the error
// again. The read fails, and every data line of the way reads SLVERR until a full-line write.
// A partial write of line 1 instead extracts a line without the error, which the poison leaves
// out when the extraction comes first, so line 1 may then read OKAY.
task automatic poison_partial_race_way(int bank, int set, int kind, int delay, int mode,
                                       ref int left_out);
  addr_t lines[4];
  line_t written[4];
  int ways_lines;
  string what;
  txn r;
  txn w;
  txn t;

  // line 0 is filled with the flip, the other lines of the way after it
  ways_lines = kind == KIND_4X ? 4 : 2;
  if (kind == KIND_4X) begin
    poisoned_4x_way(bank, set, 40000, 0, lines, written);
  end else begin
    superblock_lines(bank, set, find_superblock(bank, set, '{KIND_2X, KIND_2X, -1, -1}, 40000),
                     lines);
    inject(1, bank, 64'h3);
    read_line_sync(0, lines[0]);
    wait_injected();
    hl_tb_log::fault_site(bank, lines[0][39:6], 1, 2);
    read_line_sync(1, lines[1]);
    wait_fills();
  end
  tick(20);

  // Modes 0 to 2 write byte 63, no byte or bytes 0 to 15 of line 0, and mode 3 bytes 8 to 15 of
  // line 1. Mode 3 spaces its writes twice as far, so that some come after the poison.
  r = read_line(0, lines[0], EXPECT_SLVERR);
  r.check_data = 0;
  tick(mode == 3 ? 2 * delay : delay);
  case (mode)
    0: w = write_burst(1, 8'h1, lines[0] + 40'd63, 0, 0, BURST_INCR, 0, EXPECT_OKAY);
    1: w = write_burst(1, 8'h1, lines[0] + 40'd63, 0, 0, BURST_INCR, 2, EXPECT_OKAY);
    2: w = write_burst(1, 8'h1, lines[0], 0, 4, BURST_INCR, 0, EXPECT_OKAY);
    default: w = write_burst(1, 8'h1, lines[1] + 40'h8, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
  endcase
  wait_txn(r);
  wait_txn(w);
  if (r.had_error && !every_beat_slverr(r))
    fail($sformatf("line %010h: SLVERR on some beats only", lines[0]));
  expect_error_log(ERR_DATA_UNCORRECTABLE, bank, lines[0], 1);
  tick(200);
  clear_errors();

  what = $sformatf("%s line after a partial write raced its failing read (mode %0d, delay %0d)",
                   kind_name(kind), mode, delay);
  for (int i = 0; i < ways_lines; i++) begin
    if (mode == 3 && i == 1) begin
      t = read_line((i + 2) % PORTS, lines[i], EXPECT_ANY);
      wait_txn(t);
      if (t.had_error && !every_beat_slverr(t))
        fail($sformatf("line %010h: SLVERR on some beats only", lines[i]));
      if (!t.had_error) left_out++;
    end else begin
      expect_slverr((i + 2) % PORTS, lines[i], what);
    end
  end

  // a poisoned line keeps its poison through a partial write, and a full-line write clears it
  w = write_burst(2, 8'h2, lines[0] + 40'h20, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(w);
  expect_slverr(3, lines[0], "line after a further partial write");
  for (int i = 0; i < ways_lines; i++) begin
    write_line_data_sync(i % PORTS, lines[i], kind_data($urandom, kind));
    read_line_sync((i + 1) % PORTS, lines[i], EXPECT_OKAY);
  end
  tick(50);
  clear_errors();
endtask

task automatic test_poison_partial_race_way(int kind);
  int cases;
  int left_out;
  poison_allowed = 1;
  cmp_start();
  cases = 0;
  left_out = 0;
  for (int mode = 0; mode < 4; mode++) begin
    for (int delay = 0; delay < 8; delay++) begin
      poison_partial_race_way(cases % BANKS, 1 + (cases / BANKS) % (NUM_SETS - 1), kind, delay,
                              mode, left_out);
      cases++;
    end
  end
  $display("MEASURE poison_partial_race_sibling_left_out %0d of 8", left_out);
  wait_memory_quiet();
  final_readback();
endtask

// dispatch
`HL_TB_TEST("poison-partial-race", test_poison_partial_race())
`HL_TB_TEST("poison-partial-race-2x", test_poison_partial_race_way(KIND_2X))
`HL_TB_TEST("poison-partial-race-4x", test_poison_partial_race_way(KIND_4X))
