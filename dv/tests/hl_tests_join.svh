// a read with a full mask meets the MSHR of an empty-mask read that waits for the fill buffer
task automatic test_join_held_mshr();
  addr_t line;
  txn fills[$];
  txn first;
  txn second;
  int delay;
  int reads;
  bit [31:0] misses_before;
  bit [31:0] misses_after;
  if (!$value$plusargs("join_delay=%d", delay)) delay = 100;
  if (!$value$plusargs("fill_reads=%d", reads)) reads = 22;
  start();
  reg_write(REG_PART_MASK, 32'h0);

  // dirty ways in every set of bank 0
  for (int set = 0; set < NUM_SETS; set++)
    for (int way = 0; way < NUM_WAYS; way++)
      fills.push_back(write_line(1, line_at(0, set, 200 + way)));
  wait_idle();

  // stall W so that the dirty victims of 13 fills take the victim buffer and the next 8 fills
  // wait in the fill buffer, which leaves one MSHR held and the port 1 read room to be admitted
  for (int m = 0; m < MASTERS; m++) mem_cfg[m].w_ready_pct = 0;
  fills.delete();
  for (int i = 0; i < reads; i++) fills.push_back(read_line(1, line_at(0, i % NUM_SETS, 300 + i)));
  tick(120 * reads / NUM_MSHRS + 200);

  line  = line_at(0, 5, 500);
  first = read_line(0, line);
  tick(delay);
  second = read_line(1, line);

  // the reads of the line are answered only once the stall ends
  tick(60);
  for (int m = 0; m < MASTERS; m++) mem_cfg[m].w_ready_pct = 100;
  wait_txn(first);
  wait_txn(second);
  foreach (fills[i]) wait_txn(fills[i]);
  wait_idle();
  wait_memory_quiet();

  // the model decides from the log whether this read may hit
  read_counter(0, CNT_READ_MISS, misses_before);
  read_line_sync(1, line);
  read_counter(0, CNT_READ_MISS, misses_after);
  $display("join-held-mshr: later read of line %010h %s", line,
           misses_after == misses_before ? "hit" : "missed");
  final_readback();
endtask

// dispatch
`HL_TB_TEST("join-held-mshr", test_join_held_mshr())
