// register map
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_VERSION = 12'h004;
localparam bit [11:0] REG_CTRL = 12'h008;
localparam bit [11:0] REG_STATUS = 12'h00c;
localparam bit [11:0] REG_SIG_SRC = 12'h010;
localparam bit [11:0] REG_PARAMS = 12'h014;
localparam bit [11:0] REG_PART_MASK = 12'h020;
localparam bit [11:0] REG_IRQ_STATUS = 12'h040;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h044;
localparam bit [11:0] REG_ERR_STATUS = 12'h050;
localparam bit [11:0] REG_ERR_INFO = 12'h054;
localparam bit [11:0] REG_ERR_SET = 12'h058;
localparam bit [11:0] REG_ERR_ADDR_LO = 12'h05c;
localparam bit [11:0] REG_ERR_ADDR_HI = 12'h060;
localparam bit [11:0] REG_ERR_CORRECTED = 12'h064;
localparam bit [11:0] REG_ERR_UNCORRECTABLE = 12'h068;
localparam bit [11:0] REG_INJ_CTRL = 12'h070;
localparam bit [11:0] REG_INJ_MASK_LO = 12'h074;
localparam bit [11:0] REG_INJ_MASK_HI = 12'h078;
localparam bit [11:0] REG_MNT_CTRL = 12'h080;
localparam bit [11:0] REG_MNT_STATUS = 12'h084;
localparam bit [11:0] REG_MNT_SETS = 12'h088;
localparam bit [11:0] REG_MNT_WAYS = 12'h08c;
localparam bit [11:0] REG_MNT_BASE_LO = 12'h090;
localparam bit [11:0] REG_MNT_BASE_HI = 12'h094;
localparam bit [11:0] REG_MNT_LIMIT_LO = 12'h098;
localparam bit [11:0] REG_MNT_LIMIT_HI = 12'h09c;
localparam bit [11:0] REG_PWR_CTRL = 12'h0a0;
localparam bit [11:0] REG_PWR_STATUS = 12'h0a4;

localparam int MNT_CLEAN = 1;
localparam int MNT_INVALIDATE = 2;
localparam int MNT_CLEAN_INVALIDATE = 3;
localparam bit [31:0] MNT_RANGE = 32'h4;
localparam bit [31:0] MNT_START = 32'h8000_0000;
localparam bit [31:0] MNT_STATUS_ERROR = 32'h1;
localparam bit [31:0] MNT_STATUS_REJECTED = 32'h2;
localparam int IRQ_MNT_DONE = 4;
localparam int IRQ_PWR_DONE = 5;
localparam bit [31:0] IRQ_DONE_BITS = (32'h1 << IRQ_MNT_DONE) | (32'h1 << IRQ_PWR_DONE);

localparam int CNT_READ_HIT = 0;
localparam int CNT_READ_MISS = 1;
localparam int CNT_WRITE_HIT = 2;
localparam int CNT_WRITE_MISS = 3;
localparam int CNT_FILL = 4;
localparam int CNT_WRITEBACK = 5;
localparam int CNT_HIT_MACROS = 6;

localparam int ERR_TAG_CORRECTED = 1;
localparam int ERR_TAG_UNCORRECTABLE = 2;
localparam int ERR_DATA_CORRECTED = 3;
localparam int ERR_DATA_UNCORRECTABLE = 4;
localparam int ERR_MEM_READ = 5;
localparam int ERR_MEM_WRITE = 6;

longint release_cycle;
longint init_done_cycle;

function automatic bit [11:0] cnt_addr(int bank, int counter);
  return 12'h100 + 12'(32 * bank) + 12'(4 * counter);
endfunction

task automatic tick(int cycles = 1);
  repeat (cycles) @(posedge clk);
endtask

// registers
task automatic reg_read(input bit [11:0] address, output bit [31:0] data);
  bit error;
  u_apb.read(address, data, error);
  if (error) fail($sformatf("PSLVERR on read of %03h", address));
endtask

task automatic reg_write(input bit [11:0] address, input bit [31:0] data);
  bit error;
  u_apb.write(address, data, error);
  if (error) fail($sformatf("PSLVERR on write of %03h", address));
  else hl_tb_log::register_write(address, data);
endtask

task automatic reg_expect(input bit [11:0] address, input bit [31:0] expected,
                          input bit [31:0] mask = 32'hffff_ffff);
  bit [31:0] data;
  reg_read(address, data);
  if ((data & mask) != (expected & mask))
    fail($sformatf(
         "register %03h reads %08h, expected %08h under mask %08h", address, data, expected, mask));
endtask

task automatic reg_poll(input bit [11:0] address, input bit [31:0] mask, input bit [31:0] value,
                        input int limit, output bit found);
  bit [31:0] data;
  longint start;
  start = cycle;
  found = 0;
  while (cycle - start < limit) begin
    reg_read(address, data);
    if ((data & mask) == value) begin
      found = 1;
      break;
    end
  end
endtask

// reset and start
task automatic apply_reset(int cycles = 8);
  rst_n <= 1'b0;
  @(posedge clk);
  reset_traffic();
  repeat (cycles - 1) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  release_cycle = cycle;
endtask

task automatic wait_init();
  bit found;
  reg_poll(REG_STATUS, 32'h1, 32'h1, num_sets + 400, found);
  if (!found) fail("STATUS.INIT_DONE never set");
  init_done_cycle = cycle;
endtask

task automatic start();
  apply_reset();
  wait_init();
endtask

// waiting
task automatic wait_txn(txn t);
  while (!t.done && !t.aborted) @(posedge clk);
endtask

task automatic wait_idle();
  while (!idle()) @(posedge clk);
endtask

task automatic wait_queue(int port, int depth);
  while (ar_queue[port].size() + aw_queue[port].size() > depth) @(posedge clk);
endtask

// single bursts
function automatic txn read_burst(int port, bit [7:0] id, addr_t address, int len, int size,
                                  int burst, int expect_resp = EXPECT_OKAY);
  txn t;
  t = new_read(port, id, address, len, size, burst);
  t.expect_resp = expect_resp;
  push(t);
  return t;
endfunction

function automatic txn write_burst(int port, bit [7:0] id, addr_t address, int len, int size,
                                   int burst, int strobe_mode = 0, int expect_resp = EXPECT_OKAY);
  txn t;
  t = new_write(port, id, address, len, size, burst, strobe_mode);
  t.expect_resp = expect_resp;
  push(t);
  return t;
endfunction

function automatic txn read_line(int port, addr_t address, int expect_resp = EXPECT_OKAY);
  return read_burst(port, 8'(port), {address[39:6], 6'd0}, 1, 5, BURST_INCR, expect_resp);
endfunction

function automatic txn write_line(int port, addr_t address, int strobe_mode = 0,
                                  int expect_resp = EXPECT_OKAY);
  return write_burst(port, 8'(port), {address[39:6], 6'd0}, 1, 5, BURST_INCR, strobe_mode,
                     expect_resp);
endfunction

task automatic read_line_sync(int port, addr_t address, int expect_resp = EXPECT_OKAY);
  txn t;
  t = read_line(port, address, expect_resp);
  wait_txn(t);
endtask

task automatic write_line_sync(int port, addr_t address, int strobe_mode = 0,
                               int expect_resp = EXPECT_OKAY);
  txn t;
  t = write_line(port, address, strobe_mode, expect_resp);
  wait_txn(t);
endtask

// recorded sequences
task automatic seq_record_start(string what);
  string path;
  int seed;
  if (!$value$plusargs("record=%s", path)) return;
  seq_out = $fopen(path, "w");
  if (seq_out == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  seed = 0;
  void'($value$plusargs("seed=%d", seed));
  $fdisplay(seq_out,
            "# written by the %s test with +record, %0d sets, %0d ways, %0d MSHRs, +seed=%0d",
            what, num_sets, num_ways, num_mshrs, seed);
endtask

task automatic seq_record_stop();
  if (seq_out == 0) return;
  $fclose(seq_out);
  seq_out = 0;
endtask

task automatic seq_note_command(string kind, int op, bit [63:0] first, bit [63:0] last,
                                bit [31:0] ways = 0, bit [31:0] banks = 0);
  seq_command_t command;
  command = '{
      at: cycle,
      kind: kind,
      op: op,
      first: first,
      last: last,
      ways: ways,
      banks: banks
  };
  seq_write_command(command);
endtask

// pushes between edges, so that the order against the port models is the same in every simulator
task automatic seq_replay_traffic();
  while (seq_pushes_left()) begin
    @(negedge clk);
    seq_push_due();
  end
endtask

// every written line is read back once the block is quiet
task automatic final_readback();
  int port;
  port = 0;
  wait_idle();
  foreach (written_lines[line_address]) begin
    txn t;
    t = read_line(port, {line_address, 6'd0}, EXPECT_ANY);
    port = (port + 1) % PORTS;
    wait_queue(port, 8);
  end
  wait_idle();
endtask

// error log
task automatic clear_errors();
  reg_write(REG_ERR_STATUS, 32'h3);
  reg_write(REG_IRQ_STATUS, 32'hf);
  reg_write(REG_ERR_CORRECTED, 32'h0);
  reg_write(REG_ERR_UNCORRECTABLE, 32'h0);
endtask

// way and macro of -1 are not checked
task automatic expect_error_log(int error_type, int bank, addr_t address, bit check_address,
                                int way = -1, int macro = -1);
  bit found;
  bit [31:0] info;
  bit [31:0] address_low;
  bit [31:0] address_high;
  reg_poll(REG_ERR_STATUS, 32'h1, 32'h1, 400, found);
  if (!found) begin
    fail($sformatf("no error log entry of type %0d", error_type));
    return;
  end
  reg_read(REG_ERR_INFO, info);
  if (info[3:0] != error_type)
    fail($sformatf("ERR_INFO.TYPE %0d, expected %0d (ERR_INFO %08h)", info[3:0], error_type, info));
  if (error_type <= ERR_DATA_UNCORRECTABLE && info[5:4] != bank)
    fail($sformatf("ERR_INFO.BANK %0d, expected %0d", info[5:4], bank));

  // WAY, MACRO and SYNDROME
  if (error_type <= ERR_DATA_UNCORRECTABLE && info[24:16] == 0)
    fail($sformatf("ERR_INFO.SYNDROME is 0 for type %0d (ERR_INFO %08h)", error_type, info));
  if (error_type >= ERR_MEM_READ && info[24:8] != 0)
    fail($sformatf("ERR_INFO %08h: WAY, MACRO or SYNDROME set for a memory error", info));
  if ((error_type == ERR_TAG_CORRECTED || error_type == ERR_TAG_UNCORRECTABLE) && info[13:12] != 0)
    fail($sformatf("ERR_INFO.MACRO %0d for a tag error", info[13:12]));
  if (way >= 0 && info[11:8] != way)
    fail($sformatf("ERR_INFO.WAY %0d, expected %0d", info[11:8], way));
  if (macro >= 0 && info[13:12] != macro)
    fail($sformatf("ERR_INFO.MACRO %0d, expected %0d", info[13:12], macro));
  if (check_address) begin
    reg_read(REG_ERR_ADDR_LO, address_low);
    reg_read(REG_ERR_ADDR_HI, address_high);
    if (!address_high[31]) fail("ERR_ADDR_HI says the address is unknown");
    else if ({address_high[7:0], address_low[31:6]} != address[39:6])
      fail($sformatf(
           "ERR_ADDR %02h%08h, expected line %010h", address_high[7:0], address_low, address));
  end
endtask

task automatic expect_irq(int status_bit);
  bit [31:0] status;
  bit found;
  reg_poll(REG_IRQ_STATUS, 32'(1) << status_bit, 32'(1) << status_bit, 400, found);
  if (!found) fail($sformatf("IRQ_STATUS bit %0d not set", status_bit));
  reg_read(REG_IRQ_ENABLE, status);
  if (status[status_bit] && !irq)
    fail($sformatf("irq low with IRQ_STATUS bit %0d enabled", status_bit));
endtask

// The flip goes to the next tag or data write of the bank. A read miss is answered before its
// fill writes the line, so earlier fills are given time to finish before the arm.
task automatic inject(bit target, int bank, bit [63:0] mask);
  tick(100);
  reg_write(REG_INJ_MASK_LO, mask[31:0]);
  reg_write(REG_INJ_MASK_HI, mask[63:32]);
  reg_write(REG_INJ_CTRL, 32'h1 | (32'(target) << 1) | (32'(bank) << 4));
endtask

task automatic read_counter(int bank, int counter, output bit [31:0] value);
  reg_read(cnt_addr(bank, counter), value);
endtask

// end of test
function automatic void report_open();
  for (int p = 0; p < PORTS; p++) begin
    if (reads_outstanding[p] + writes_outstanding[p] + ar_queue[p].size() + aw_queue[p].size() > 0)
      note($sformatf(
           "port %0d: %0d reads and %0d writes open, %0d AR and %0d AW queued",
           p,
           reads_outstanding[p],
           writes_outstanding[p],
           ar_queue[p].size(),
           aw_queue[p].size()
           ));
    for (int id = 0; id < 256; id++) begin
      if (read_open[p][id].size() > 0)
        note($sformatf(
             "port %0d id %0h: read at %010h, AR at %0d, %0d of %0d beats",
             p,
             id,
             read_open[p][id][0].addr,
             read_open[p][id][0].issue_time,
             read_open[p][id][0].beats_done,
             read_open[p][id][0].len + 1
             ));
      if (write_open[p][id].size() > 0)
        note($sformatf(
             "port %0d id %0h: write at %010h, AW at %0d, no B",
             p,
             id,
             write_open[p][id][0].addr,
             write_open[p][id][0].issue_time
             ));
    end
  end
  for (int m = 0; m < MASTERS; m++)
  note($sformatf(
       "master %0d: %0d reads and %0d writes open", m, mem_reads_open[m], mem_writes_open[m]));
endfunction

function automatic void finish_test();
  string path;
  if ($value$plusargs("shadow=%s", path)) dump_shadow(path);
  if ($value$plusargs("memdump=%s", path)) dump_memory(path);
  $display("checked %0d bytes, %0d memory reads, %0d memory writes", checked_bytes,
           mem_reads[0] + mem_reads[1], mem_writes[0] + mem_writes[1]);
  if (errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED with %0d errors", errors);
    $fatal(1, "test failed");
  end
endfunction
