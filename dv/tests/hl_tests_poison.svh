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

// dispatch
`HL_TB_TEST("poison-partial-race", test_poison_partial_race())
