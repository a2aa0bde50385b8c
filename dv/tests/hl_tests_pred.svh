// signature predictor and set dueling
localparam int PRED_EPOCH = 4096;
localparam int PRED_PLAIN_LEADER = NUM_SETS / 2;
localparam int PRED_PAD_SETS = 4;
localparam int PRED_PAD_TAG = 900;
localparam int PRED_LOOP_TAG = 20;
localparam int PRED_LOOP_LINES = 3;
localparam int PRED_STREAM_TAG = 100;
localparam int PRED_STREAM_LINES = 72;
localparam int PRED_FILL_TAG = 40;
localparam int PRED_QUEUE_TAG = 60;
localparam int PRED_QUEUE_ROUNDS = 100;
localparam int PRED_DUEL_READS = 256;
localparam int PRED_4X_TAG = 3000;
localparam int PRED_RAW_TAG = 5000;
localparam int PRED_PROBE_TAG = 7000;
localparam int PRED_PROBE_SET = 5;
localparam int PRED_COLD_TAG = 9000;
localparam int PRED_COLD_LINES = 32;
localparam int PRED_QUEUE_DEPTH = 32;

// leader traffic of a dueling epoch
localparam int PRED_RAW = 0;
localparam int PRED_4X_SPILL = 1;
localparam int PRED_4X_FIT = 2;

typedef addr_t pred_lines_t[$];

// line requests per bank since the last reset, which the dueling epoch counts
int pred_requests[BANKS];
int pred_probe_tag = PRED_PROBE_TAG;
int pred_cold_tag = PRED_COLD_TAG;

task automatic pred_start();
  start();
  foreach (pred_requests[bank]) pred_requests[bank] = 0;
endtask

// one 32 B beat, so that each port makes one line request a cycle
function automatic txn pred_read(int port, addr_t line);
  pred_requests[bank_of(line)]++;
  return read_burst(port, 8'(port), {line[39:6], 6'd0}, 0, 5, BURST_INCR);
endfunction

task automatic pred_read_sync(int port, addr_t line);
  txn t;
  t = pred_read(port, line);
  wait_txn(t);
endtask

task automatic pred_throttle();
  for (int port = 0; port < PORTS; port++) wait_queue(port, PRED_QUEUE_DEPTH);
endtask

// a read of line 0 of superblock tag in set, in every bank
task automatic pred_each_bank(int port, int set, int tag);
  for (int bank = 0; bank < BANKS; bank++) void'(pred_read(port, line_at(bank, set, tag)));
endtask

// Port 0 loops over three lines of sampled set 0. Each reuse fits well within the set's
// capacity, so the signature of port 0 (entry 0x000) trains up.
task automatic pred_loop(int rounds);
  for (int round = 0; round < rounds; round++) begin
    for (int line = 0; line < PRED_LOOP_LINES; line++) pred_each_bank(0, 0, PRED_LOOP_TAG + line);
    wait_idle();
  end
endtask

// Port 1 streams distinct lines through sampled set 0. Once the history holds 64 lines, every
// new line removes one that was never reused and trains the signature of port 1 (entry 0x600)
// down.
task automatic pred_stream(int first_tag, int lines);
  for (int line = 0; line < lines; line++) begin
    pred_each_bank(1, 0, first_tag + line);
    pred_throttle();
  end
  wait_idle();
endtask

// follower hits until every bank has made count line requests since reset
task automatic pred_pad(int count);
  int port;
  int step;
  int set;
  int tag;
  bit more;
  port = 0;
  step = 0;
  more = 1;
  while (more) begin
    more = 0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (pred_requests[bank] < count) begin
        set = 1 + step % PRED_PAD_SETS;
        tag = PRED_PAD_TAG + (step / PRED_PAD_SETS) % 2;
        void'(pred_read(port, line_at(bank, set, tag)));
        port = (port + 1) % PORTS;
        more = 1;
      end
    end
    step++;
    if (step % 16 == 0) pred_throttle();
  end
  wait_idle();
endtask

// pads every bank to the end of its current epoch and waits for the decision
task automatic pred_end_epoch();
  int target;
  target = 0;
  foreach (pred_requests[bank]) begin
    if (pred_requests[bank] > target) target = pred_requests[bank];
  end
  target = (target + PRED_EPOCH - 1) / PRED_EPOCH * PRED_EPOCH;
  pred_pad(target);
  tick(100);
endtask

// Four raw lines of four superblocks, or 4x lines two from each superblock, eight of them to
// spill over the plain leader or four to fit both leaders. Each superblock takes its own way,
// and no superblock of the memory mix has more than two 4x lines.
function automatic pred_lines_t pred_kind_lines(int bank, int set, int traffic);
  pred_lines_t lines;
  int kind;
  int per;
  int count;
  int tag;
  kind  = traffic == PRED_RAW ? KIND_RAW : KIND_4X;
  per   = traffic == PRED_RAW ? 1 : 2;
  count = traffic == PRED_4X_FIT ? 4 : 4 * per;
  tag   = traffic == PRED_RAW ? PRED_RAW_TAG : PRED_4X_TAG;
  while (lines.size() < count) begin
    pred_lines_t found;
    for (int line = 0; line < 4; line++) begin
      addr_t address;
      address = line_at(bank, set, tag, line);
      if (line_kind(address[39:6]) == kind) found.push_back(address);
    end
    if (found.size() >= per) begin
      for (int line = 0; line < per; line++) lines.push_back(found[line]);
    end
    tag++;
  end
  return lines;
endfunction

// Leader traffic of one epoch. The compressing leader holds eight 4x lines, two in each way,
// and the plain leader thrashes on them, so the misses set comp. Four 4x lines fit both
// leaders, so only the macros of their hits set comp. Four raw lines fit both leaders alike,
// or fit the plain leader better while the compressing leader still protects earlier 4x
// lines, and clear comp.
task automatic pred_duel_phase(int traffic);
  pred_lines_t lines[BANKS][2];
  int port;
  for (int bank = 0; bank < BANKS; bank++) begin
    lines[bank][0] = pred_kind_lines(bank, 0, traffic);
    lines[bank][1] = pred_kind_lines(bank, PRED_PLAIN_LEADER, traffic);
  end

  // Both leaders first miss on the same number of lines read once. A difference of a few
  // misses in the loop then stays within the margin, which is only (M_c + M_n) >> 3.
  port = 0;
  for (int line = 0; line < PRED_COLD_LINES; line++) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      void'(pred_read(port, line_at(bank, 0, pred_cold_tag)));
      void'(pred_read((port + 1) % PORTS, line_at(bank, PRED_PLAIN_LEADER, pred_cold_tag)));
      port = (port + 2) % PORTS;
    end
    pred_cold_tag++;
    pred_throttle();
  end
  wait_idle();

  // one miss per line of the loop, so that none of its reads meets a miss still in flight
  for (int bank = 0; bank < BANKS; bank++) begin
    for (int group = 0; group < 2; group++) begin
      foreach (lines[bank][group][line]) begin
        void'(pred_read(port, lines[bank][group][line]));
        port = (port + 1) % PORTS;
      end
    end
  end
  wait_idle();

  for (int read = 0; read < PRED_DUEL_READS; read++) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int group = 0; group < 2; group++) begin
        void'(pred_read(port, lines[bank][group][read%lines[bank][group].size()]));
        port = (port + 1) % PORTS;
      end
    end
    if (read % 8 == 7) pred_throttle();
  end
  wait_idle();
  pred_end_epoch();
endtask

// A 4x line missed in a follower set is compressed only while the bank's dueling state is set,
// which its hit shows by the data macros it enables.
task automatic pred_probe(int set, bit compressed, string what);
  for (int bank = 0; bank < BANKS; bank++) begin
    addr_t line;
    int tag;
    tag = find_superblock(bank, set, '{KIND_4X, -1, -1, -1}, pred_probe_tag);
    pred_probe_tag = tag + 1;
    line = line_at(bank, set, tag);
    pred_read_sync(0, line);
    pred_requests[bank]++;
    expect_hit_macros(1, line, compressed ? 1 : 4, what);
  end
endtask

task automatic test_pred_train_up();
  pred_start();
  for (int bank = 0; bank < BANKS; bank++) pred_read_sync(0, line_at(bank, 1, PRED_FILL_TAG));
  pred_loop(8);
  tick(100);
  for (int bank = 0; bank < BANKS; bank++) pred_read_sync(0, line_at(bank, 1, PRED_FILL_TAG + 1));
  wait_fills();
  final_readback();
endtask

task automatic test_pred_train_down();
  pred_start();
  for (int bank = 0; bank < BANKS; bank++) pred_read_sync(1, line_at(bank, 1, PRED_FILL_TAG));
  pred_stream(PRED_STREAM_TAG, PRED_STREAM_LINES);
  tick(100);
  for (int bank = 0; bank < BANKS; bank++) pred_read_sync(1, line_at(bank, 1, PRED_FILL_TAG + 1));
  wait_fills();
  final_readback();
endtask

// All four ports read the four lines of bank 0's sampled set back to back. The sampler takes
// one sample of a set every four cycles, so admission must hold the requests once the eight
// places of the sample queue are taken.
task automatic test_pred_sample_queue();
  pred_start();
  for (int port = 0; port < PORTS; port++) begin
    pred_read_sync(port, line_at(0, 0, PRED_QUEUE_TAG + port));
  end
  for (int round = 0; round < PRED_QUEUE_ROUNDS; round++) begin
    for (int port = 0; port < PORTS; port++) begin
      void'(pred_read(port, line_at(0, 0, PRED_QUEUE_TAG + (round + port) % 4)));
    end
    if (round % 8 == 7) pred_throttle();
  end
  wait_idle();
  tick(200);
  $display("MEASURE pred_sampled_requests %0d", pred_requests[0]);
  wait_fills();
  final_readback();
endtask

// compressible then incompressible traffic: comp stays set, then is cleared
task automatic test_pred_duel_off();
  need_mix();
  pred_start();
  reg_write(REG_CTRL, CTRL_ZERO_EN);
  pred_duel_phase(PRED_4X_SPILL);
  pred_probe(PRED_PROBE_SET, 1, "follower after a compressible epoch");
  pred_duel_phase(PRED_RAW);
  pred_probe(PRED_PROBE_SET, 0, "follower after an incompressible epoch");
  wait_fills();
  final_readback();
endtask

// incompressible then compressible traffic: comp is cleared, then set again
task automatic test_pred_duel_on();
  need_mix();
  pred_start();
  reg_write(REG_CTRL, CTRL_ZERO_EN);
  pred_duel_phase(PRED_RAW);
  pred_probe(PRED_PROBE_SET, 0, "follower after an incompressible epoch");
  pred_duel_phase(PRED_4X_SPILL);
  pred_probe(PRED_PROBE_SET, 1, "follower after a compressible epoch");
  wait_fills();
  final_readback();
endtask

// incompressible traffic, then 4x lines that fit with or without compression: the misses are
// within the margin and the macro count sets comp again
task automatic test_pred_duel_macros();
  need_mix();
  pred_start();
  reg_write(REG_CTRL, CTRL_ZERO_EN);
  pred_duel_phase(PRED_RAW);
  pred_probe(PRED_PROBE_SET, 0, "follower after an incompressible epoch");
  pred_duel_phase(PRED_4X_FIT);
  pred_probe(PRED_PROBE_SET, 1, "follower after an epoch that fits either way");
  wait_fills();
  final_readback();
endtask

// Requests under COMP_MODE 2 and 1 count for no epoch, and the return to mode 0 starts a full
// one, so each bank makes exactly one decision, at the last request of the test.
task automatic test_pred_modes();
  need_mix();
  pred_start();
  pred_pad(1000);
  reg_write(REG_CTRL, CTRL_DEFAULT | CTRL_COMP_ON);
  pred_probe(PRED_PLAIN_LEADER, 1, "plain leader under COMP_MODE 2");
  pred_pad(2500);
  reg_write(REG_CTRL, CTRL_DEFAULT | CTRL_COMP_OFF);
  pred_probe(0, 0, "compressing leader under COMP_MODE 1");
  pred_probe(PRED_PROBE_SET, 0, "follower under COMP_MODE 1");
  pred_pad(4000);
  reg_write(REG_CTRL, CTRL_DEFAULT);
  foreach (pred_requests[bank]) pred_requests[bank] = 0;
  pred_pad(PRED_EPOCH);
  tick(100);
  wait_fills();
  final_readback();
endtask

// Port 1 trains its signature down to 0, which inserts at 7 and promotes to 7. With PRED_EN
// clear the same requests take 6 and 0 and no sample is taken, and once it is set again the
// trained counter applies.
task automatic test_pred_disable();
  pred_start();
  pred_stream(PRED_STREAM_TAG, PRED_STREAM_LINES);
  tick(100);
  reg_write(REG_CTRL, CTRL_ZERO_EN);
  for (int bank = 0; bank < BANKS; bank++) pred_read_sync(1, line_at(bank, 1, PRED_FILL_TAG));
  for (int bank = 0; bank < BANKS; bank++) pred_read_sync(1, line_at(bank, 1, PRED_FILL_TAG));
  pred_stream(PRED_STREAM_TAG + 2 * PRED_STREAM_LINES, 8);
  tick(100);
  reg_write(REG_CTRL, CTRL_DEFAULT);
  for (int bank = 0; bank < BANKS; bank++) pred_read_sync(1, line_at(bank, 1, PRED_FILL_TAG + 1));
  for (int bank = 0; bank < BANKS; bank++) pred_read_sync(1, line_at(bank, 1, PRED_FILL_TAG + 1));
  pred_stream(PRED_STREAM_TAG + 3 * PRED_STREAM_LINES, 8);
  tick(100);
  wait_fills();
  final_readback();
endtask

// A reset in mid-epoch drops the requests counted so far and the trained counters.
task automatic test_pred_reset();
  pred_start();
  pred_loop(6);
  pred_pad(2000);
  tick(100);
  pred_start();
  for (int bank = 0; bank < BANKS; bank++) pred_read_sync(0, line_at(bank, 1, PRED_FILL_TAG));
  pred_pad(PRED_EPOCH);
  tick(100);
  wait_fills();
  final_readback();
endtask

// dispatch
`HL_TB_TEST("pred-train-up", test_pred_train_up())
`HL_TB_TEST("pred-train-down", test_pred_train_down())
`HL_TB_TEST("pred-sample-queue", test_pred_sample_queue())
`HL_TB_TEST("pred-duel-off", test_pred_duel_off())
`HL_TB_TEST("pred-duel-on", test_pred_duel_on())
`HL_TB_TEST("pred-duel-macros", test_pred_duel_macros())
`HL_TB_TEST("pred-modes", test_pred_modes())
`HL_TB_TEST("pred-disable", test_pred_disable())
`HL_TB_TEST("pred-reset", test_pred_reset())
