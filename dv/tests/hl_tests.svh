// address helpers
function automatic addr_t line_at(int bank, int set, int tag, int line_index = 0);
  return make_addr(bank, set, 64'(tag) + 64'h100, line_index);
endfunction

function automatic bit [31:0] params_value();
  return 32'($clog2(NUM_SETS)) | (32'(NUM_WAYS - 1) << 8) | (32'(NUM_MSHRS - 1) << 16);
endfunction

function automatic bit [31:0] way_mask();
  return NUM_WAYS >= 16 ? 32'h0000ffff : (32'h1 << NUM_WAYS) - 1;
endfunction

// reset values of the register map
task automatic check_reset_values();
  reg_expect(REG_ID, 32'h484c4c43);
  reg_expect(REG_VERSION, 32'h00010000);
  reg_expect(REG_CTRL, 32'h0000000c);
  reg_expect(REG_SIG_SRC, 32'h0);
  reg_expect(REG_PARAMS, params_value());
  for (int p = 0; p < PORTS; p++) reg_expect(REG_PART_MASK + 12'(4 * p), way_mask());
  reg_expect(REG_IRQ_STATUS, 32'h0);
  reg_expect(REG_IRQ_ENABLE, 32'h0);
  reg_expect(REG_ERR_STATUS, 32'h0);
  reg_expect(REG_ERR_INFO, 32'h0);
  reg_expect(REG_ERR_SET, 32'h0);
  reg_expect(REG_ERR_ADDR_LO, 32'h0);
  reg_expect(REG_ERR_ADDR_HI, 32'h0);
  reg_expect(REG_ERR_CORRECTED, 32'h0);
  reg_expect(REG_ERR_UNCORRECTABLE, 32'h0);
  reg_expect(REG_INJ_CTRL, 32'h0);
  reg_expect(REG_INJ_MASK_LO, 32'h0);
  reg_expect(REG_INJ_MASK_HI, 32'h0);
  for (int b = 0; b < BANKS; b++) for (int k = 0; k < 7; k++) reg_expect(cnt_addr(b, k), 32'h0);
endtask

task automatic test_regs();
  bit error;
  bit [31:0] data;
  bit [11:0] unmapped[$];
  start();
  reg_expect(REG_STATUS, 32'h1, 32'h1);
  check_reset_values();

  // read-only registers ignore writes
  reg_write(REG_ID, 32'h0);
  reg_write(REG_VERSION, 32'h0);
  reg_write(REG_STATUS, 32'h0);
  reg_write(REG_PARAMS, 32'h0);
  reg_write(REG_ERR_INFO, 32'hffffffff);
  reg_write(REG_ERR_SET, 32'hffffffff);
  reg_write(REG_ERR_ADDR_LO, 32'hffffffff);
  reg_write(REG_ERR_ADDR_HI, 32'hffffffff);
  reg_expect(REG_ID, 32'h484c4c43);
  reg_expect(REG_VERSION, 32'h00010000);
  reg_expect(REG_STATUS, 32'h1, 32'h1);
  reg_expect(REG_PARAMS, params_value());
  reg_expect(REG_ERR_INFO, 32'h0);
  reg_expect(REG_ERR_SET, 32'h0);
  reg_expect(REG_ERR_ADDR_LO, 32'h0);
  reg_expect(REG_ERR_ADDR_HI, 32'h0);

  // read-write fields
  reg_write(REG_CTRL, 32'h5);
  reg_expect(REG_CTRL, 32'h5, 32'hf);
  reg_write(REG_CTRL, 32'hc);
  reg_expect(REG_CTRL, 32'hc, 32'hf);
  reg_write(REG_SIG_SRC, 32'ha);
  reg_expect(REG_SIG_SRC, 32'ha, 32'hf);
  reg_write(REG_SIG_SRC, 32'h5);
  reg_expect(REG_SIG_SRC, 32'h5, 32'hf);
  reg_write(REG_SIG_SRC, 32'h0);
  for (int p = 0; p < PORTS; p++) begin
    reg_write(REG_PART_MASK + 12'(4 * p), 32'hffff_ffff);
    reg_expect(REG_PART_MASK + 12'(4 * p), way_mask());
    reg_write(REG_PART_MASK + 12'(4 * p), 32'h0000_0005 << p);
    reg_expect(REG_PART_MASK + 12'(4 * p), (32'h5 << p) & way_mask());
    reg_write(REG_PART_MASK + 12'(4 * p), 32'h0000_ffff);
  end
  reg_write(REG_IRQ_ENABLE, 32'hf);
  reg_expect(REG_IRQ_ENABLE, 32'hf, 32'hf);
  if (irq) fail("irq high with IRQ_STATUS clear");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_write(REG_INJ_MASK_LO, 32'hdead_beef);
  reg_write(REG_INJ_MASK_HI, 32'h1234_5678);
  reg_expect(REG_INJ_MASK_LO, 32'hdead_beef);
  reg_expect(REG_INJ_MASK_HI, 32'h1234_5678);
  reg_write(REG_INJ_MASK_LO, 32'h0);
  reg_write(REG_INJ_MASK_HI, 32'h0);
  reg_write(REG_INJ_CTRL, 32'h32);
  reg_expect(REG_INJ_CTRL, 32'h32, 32'h33);
  reg_write(REG_INJ_CTRL, 32'h0);
  for (int b = 0; b < BANKS; b++) begin
    for (int k = 0; k < 7; k++) begin
      reg_write(cnt_addr(b, k), 32'h1000_0000 * b + 32'h0101 * k + 32'h5a);
    end
  end
  for (int b = 0; b < BANKS; b++) begin
    for (int k = 0; k < 7; k++) begin
      reg_expect(cnt_addr(b, k), 32'h1000_0000 * b + 32'h0101 * k + 32'h5a);
      reg_write(cnt_addr(b, k), 32'h0);
    end
  end

  // byte strobes
  reg_write(cnt_addr(1, 2), 32'h1122_3344);
  u_apb.write_strobe(cnt_addr(1, 2), 32'haabb_ccdd, 4'b0101, error);
  if (error) fail("PSLVERR on a strobed write");
  reg_expect(cnt_addr(1, 2), 32'h11bb_33dd);
  u_apb.write_strobe(cnt_addr(1, 2), 32'h0, 4'b0000, error);
  reg_expect(cnt_addr(1, 2), 32'h11bb_33dd);
  reg_write(cnt_addr(1, 2), 32'h0);

  // write-one-to-clear and clear-on-write registers with nothing pending
  reg_write(REG_IRQ_STATUS, 32'hf);
  reg_expect(REG_IRQ_STATUS, 32'h0);
  reg_write(REG_ERR_STATUS, 32'h3);
  reg_expect(REG_ERR_STATUS, 32'h0);
  reg_write(REG_ERR_CORRECTED, 32'h1234);
  reg_expect(REG_ERR_CORRECTED, 32'h0);
  reg_write(REG_ERR_UNCORRECTABLE, 32'h1234);
  reg_expect(REG_ERR_UNCORRECTABLE, 32'h0);

  // address bits 1:0 are ignored
  u_apb.read(REG_ID | 12'h3, data, error);
  if (error || data != 32'h484c4c43)
    fail($sformatf("ID at 003 reads %08h, error %0d", data, error));

  // unmapped addresses
  unmapped = '{
      12'h018,
      12'h01c,
      12'h030,
      12'h03c,
      12'h048,
      12'h04c,
      12'h06c,
      12'h07c,
      12'h0a8,
      12'h0fc,
      12'h11c,
      12'h13c,
      12'h17c,
      12'h180,
      12'h200,
      12'h800,
      12'hffc
  };
  foreach (unmapped[i]) begin
    u_apb.read(unmapped[i], data, error);
    if (!error) fail($sformatf("no PSLVERR on read of unmapped %03h", unmapped[i]));
    if (data != 0) fail($sformatf("unmapped %03h reads %08h", unmapped[i], data));
    u_apb.write(unmapped[i], 32'hffff_ffff, error);
    if (!error) fail($sformatf("no PSLVERR on write of unmapped %03h", unmapped[i]));
  end
  check_reset_values();
endtask

// reset to STATUS.INIT_DONE: one set per cycle after the RAMs' wake-up time
localparam int INIT_LIMIT = NUM_SETS + 32;

// every valid and ready output and irq, with the value of each that is not low
function automatic string outputs_not_low();
  string names;
  names = "";
  if (s_axi_awready !== 0) names = {names, $sformatf(" s_axi_awready %b", s_axi_awready)};
  if (s_axi_wready !== 0) names = {names, $sformatf(" s_axi_wready %b", s_axi_wready)};
  if (s_axi_bvalid !== 0) names = {names, $sformatf(" s_axi_bvalid %b", s_axi_bvalid)};
  if (s_axi_arready !== 0) names = {names, $sformatf(" s_axi_arready %b", s_axi_arready)};
  if (s_axi_rvalid !== 0) names = {names, $sformatf(" s_axi_rvalid %b", s_axi_rvalid)};
  if (m_axi_awvalid !== 0) names = {names, $sformatf(" m_axi_awvalid %b", m_axi_awvalid)};
  if (m_axi_wvalid !== 0) names = {names, $sformatf(" m_axi_wvalid %b", m_axi_wvalid)};
  if (m_axi_bready !== 0) names = {names, $sformatf(" m_axi_bready %b", m_axi_bready)};
  if (m_axi_arvalid !== 0) names = {names, $sformatf(" m_axi_arvalid %b", m_axi_arvalid)};
  if (m_axi_rready !== 0) names = {names, $sformatf(" m_axi_rready %b", m_axi_rready)};
  if (s_apb_pready !== 0) names = {names, $sformatf(" s_apb_pready %b", s_apb_pready)};
  if (irq !== 0) names = {names, $sformatf(" irq %b", irq)};
  return names;
endfunction

// Reset is entered with irq high, a read held on each master port and an APB write in its
// access phase, and every output is checked from the first cycle with rst_n low.
task automatic test_reset();
  bit [31:0] data;
  bit error;
  longint first_one;
  longint last_zero;
  string high;
  int waited;
  txn reads[2];

  apply_reset();
  wait_init();

  for (int round = 0; round < 2; round++) begin
    // registers away from their reset values
    reg_write(REG_SIG_SRC, 32'h5);
    reg_write(REG_PART_MASK, 32'h1);
    reg_write(cnt_addr(2, 3), 32'h77);

    // irq from an empty range clean
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_MNT_DONE);
    reg_write(REG_MNT_BASE_LO, 32'h100);
    reg_write(REG_MNT_CTRL, MNT_START | MNT_RANGE | 32'(MNT_CLEAN));
    waited = 0;
    while (irq !== 1'b1 && waited < 100) begin
      @(posedge clk);
      waited++;
    end

    // read misses to banks 0 and 2, whose AR the memory never accepts
    for (int m = 0; m < MASTERS; m++) mem_cfg[m].ar_ready_pct = 0;
    reads[0] = read_line(0, line_at(0, 1, 11 + round));
    reads[1] = read_line(2, line_at(2, 1, 11 + round));
    waited   = 0;
    while (m_axi_arvalid !== 2'b11 && waited < 200) begin
      @(posedge clk);
      waited++;
    end

    // APB setup phase, then the access phase in the first cycle of reset
    u_apb.setup_write(REG_SIG_SRC, 32'hf);
    @(negedge clk);
    if (irq !== 1'b1 || m_axi_arvalid !== 2'b11 || s_apb_psel !== 1'b1 || s_apb_penable !== 1'b0)
      fail($sformatf(
           "not set up before reset: irq %b, m_axi_arvalid %b, PSEL %b, PENABLE %b",
           irq,
           m_axi_arvalid,
           s_apb_psel,
           s_apb_penable
           ));
    @(posedge clk);
    u_apb.enter_access();
    rst_n <= 1'b0;
    @(negedge clk);
    high = outputs_not_low();
    if (high != "") fail({"first cycle of reset, not low:", high});

    @(posedge clk);
    u_apb.drop();
    reset_traffic();
    for (int m = 0; m < MASTERS; m++) mem_cfg[m].ar_ready_pct = 100;
    for (int i = 0; i < 12; i++) begin
      @(posedge clk);
      high = outputs_not_low();
      if (high != "") fail($sformatf("reset cycle %0d, not low:%s", i + 2, high));
    end

    // the register port works from the first cycle after reset
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    u_apb.read(REG_ID, data, error);
    if (error || data != 32'h484c4c43)
      fail($sformatf("first APB read after reset: ID %08h, error %0d", data, error));

    // the write that met reset was not performed
    u_apb.read(REG_SIG_SRC, data, error);
    if (error || data != 32'h0)
      fail($sformatf("SIG_SRC %08h, error %0d, after a write cut short by reset", data, error));

    // INIT_DONE within INIT_LIMIT cycles and 1 from then on
    first_one = -1;
    last_zero = -1;
    while (cycle - release_cycle < NUM_SETS + 200) begin
      u_apb.read(REG_STATUS, data, error);
      if (data[0]) begin
        if (first_one < 0) first_one = cycle - release_cycle;
      end else begin
        last_zero = cycle - release_cycle;
        if (first_one >= 0) fail("STATUS.INIT_DONE went back to 0");
      end
      if (first_one >= 0 && cycle - release_cycle > NUM_SETS + 40) break;
    end
    if (first_one < 0) fail("STATUS.INIT_DONE never set");
    if (last_zero > INIT_LIMIT)
      fail($sformatf(
           "STATUS.INIT_DONE still 0 %0d cycles after reset, limit %0d", last_zero, INIT_LIMIT));
    $display("MEASURE init_done_cycles %0d limit %0d (round %0d)", first_one, INIT_LIMIT, round);
    check_reset_values();
    reg_expect(REG_MNT_BASE_LO, 32'h0);
  end
endtask

// an access in the first cycle after reset, and in the first cycle the ports must be open
task automatic first_access(bit at_release);
  txn reads[PORTS];
  txn writes[PORTS];
  addr_t address;
  rst_n <= 1'b0;
  @(posedge clk);
  reset_traffic();
  tick(8);
  if (!at_release) begin
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    tick(INIT_LIMIT);
  end
  for (int p = 0; p < PORTS; p++) begin
    address   = line_at(p, 1, 7 + p);
    writes[p] = write_burst(p, 8'h1, address, 1, 5, BURST_INCR, 1);
    reads[p]  = read_burst(p, 8'h2, line_at(p, 2, 3), 3, 4, BURST_INCR);
  end
  if (at_release) begin
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
  end
  wait_idle();

  // the banks clear one set per cycle, so nothing may be accepted earlier
  for (int p = 0; p < PORTS; p++) begin
    if (reads[p].issue_time - release_cycle < NUM_SETS || writes[p].issue_time - release_cycle < NUM_SETS)
      fail($sformatf(
           "port %0d accepted a burst %0d cycles after reset, before the tags were clear",
           p,
           reads[p].issue_time - release_cycle
           ));
    if (at_release)
      $display(
          "MEASURE first_accept_cycles port %0d AR %0d AW %0d",
          p,
          reads[p].issue_time - release_cycle,
          writes[p].issue_time - release_cycle
      );
  end
  for (int p = 0; p < PORTS; p++) read_line_sync((p + 1) % PORTS, line_at(p, 1, 7 + p));
endtask

task automatic test_first_access();
  first_access(1);
  first_access(0);
  final_readback();
endtask

// bursts of every type and size through every port
task automatic test_bursts();
  addr_t base;
  addr_t address;
  int lens[$];
  txn t;
  start();
  for (int p = 0; p < PORTS; p++) begin
    base = 40'h01_0000_0000 + 40'(p) * 40'h10_0000;
    for (int size = 0; size <= 5; size++) begin
      // INCR with unaligned starts
      lens = '{0, 1, 2, 3, 7, 15, 16, 31};
      if (size == 3 || size == 4) lens.push_back(255);
      if (size == 5) lens.push_back(127);
      foreach (lens[i]) begin
        address = base + 40'(size) * 40'h2000 + 40'(i) * 40'h400 + 40'((i * 13 + size) % 64);
        if (((address & 40'hfff) + ((lens[i] + 1) << size)) > 40'h1000) address &= ~40'hfff;
        t = write_burst(p, 8'(i % 3), address, lens[i], size, BURST_INCR, i % 2);
        t = read_burst(p, 8'(i % 3), address, lens[i], size, BURST_INCR);
        t = read_burst(p, 8'(4 + i % 2), address + 40'h8_0000, lens[i], size, BURST_INCR);
        wait_queue(p, 6);
      end

      // WRAP of 2, 4, 8 and 16 beats
      for (int beats = 2; beats <= 16; beats *= 2) begin
        address = base + 40'h2_0000 + 40'(size) * 40'h1000 + 40'(beats) * 40'h40 +
            (40'(beats * 7) << size);
        address &= ~((40'(1) << size) - 1);
        t = write_burst(p, 8'h7, address, beats - 1, size, BURST_WRAP, 1);
        t = read_burst(p, 8'h7, address, beats - 1, size, BURST_WRAP);
        t = read_burst(p, 8'h8, address + 40'h8_0000, beats - 1, size, BURST_WRAP);
        wait_queue(p, 6);
      end

      // FIXED, later beats overwrite earlier ones
      for (int len = 0; len < 16; len += 5) begin
        address = base + 40'h3_0000 + 40'(size) * 40'h800 + 40'(len) * 40'h40 + 40'(len % 64);
        t = write_burst(p, 8'h9, address, len, size, BURST_FIXED, 1);
        t = read_burst(p, 8'h9, address, len, size, BURST_FIXED);
        t = read_burst(p, 8'ha, address + 40'h8_0000, len, size, BURST_FIXED);
        wait_queue(p, 6);
      end
    end
  end
  wait_idle();

  // no strobe set is still a write of zero bytes, acknowledged
  t = write_burst(0, 8'h3, base, 1, 5, BURST_INCR, 2);
  wait_txn(t);
  final_readback();
endtask

// same-ID ordering across banks and with interleaved IDs
task automatic test_order();
  addr_t base;
  txn t;
  start();
  base = 40'h02_0000_0000;

  // one ID, bursts of 1 KiB that cross four superblocks and so four banks
  for (int round = 0; round < 4; round++) begin
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < 6; i++) begin
        t = read_burst(p, 8'h5, base + 40'(p) * 40'h4000 + 40'(i + round) * 40'h400, 31, 5,
                       BURST_INCR);
      end
      // warm lines followed by cold lines under one ID
      t = read_burst(p, 8'h5, base + 40'(p) * 40'h4000 + 40'h40, 0, 5, BURST_INCR);
      t = read_burst(p, 8'h5, base + 40'(p) * 40'h4000 + 40'h8_0000, 7, 5, BURST_INCR);
      t = read_burst(p, 8'h5, base + 40'(p) * 40'h4000 + 40'h80, 0, 5, BURST_INCR);
    end
    wait_idle();
  end

  // interleaved IDs, mixed hits and misses
  for (int p = 0; p < PORTS; p++) begin
    for (int i = 0; i < 24; i++) begin
      t = read_burst(
          p,
          8'(i % 4),
          base + 40'(p) * 40'h4000 + 40'(i) * 40'h140 + ((i % 3 == 0) ? 40'h10_0000 : 40'h0),
          7,
          5,
          BURST_INCR
      );
    end
  end
  wait_idle();

  // writes: one ID across banks, and several IDs to the same bytes
  for (int p = 0; p < PORTS; p++) begin
    for (int i = 0; i < 8; i++) begin
      t = write_burst(p, 8'h3, base + 40'(p) * 40'h4000 + 40'(i) * 40'h100, 31, 5, BURST_INCR, 1);
    end
    for (int i = 0; i < 8; i++) begin
      t = write_burst(p, 8'(i), base + 40'(p) * 40'h4000 + 40'h20, 0, 3, BURST_INCR, 0);
    end
  end
  wait_idle();
  final_readback();
endtask

// hits and partial writes at every byte alignment
task automatic test_partial();
  addr_t line;
  txn t;
  start();
  for (int p = 0; p < PORTS; p++) begin
    line = line_at(p, 3, 20 + p);
    read_line_sync(p, line);

    // narrow writes at every byte offset and size
    for (int size = 0; size <= 5; size++) begin
      for (int offset = 0; offset < 64; offset++) begin
        t = write_burst(p, 8'(offset % 4), line + 40'(offset), 0, size, BURST_INCR, 0);
        if (offset % 8 == 7) t = read_burst(p, 8'h4, line, 1, 5, BURST_INCR);
        wait_queue(p, 4);
      end
      wait_idle();
      read_line_sync(p, line);
    end

    // random strobes on full beats
    for (int i = 0; i < 32; i++) begin
      t = write_burst(p, 8'h1, line, 1, 5, BURST_INCR, 1);
      t = read_burst(p, 8'h1, line + 40'(i % 64), 0, i % 6, BURST_INCR);
    end
    wait_idle();

    // partial write misses at every alignment
    for (int offset = 0; offset < 64; offset++) begin
      t = write_burst(
          p,
          8'h2,
          line_at(
              p, 4 + offset % 8, 40 + offset
          ) + 40'(offset),
          0,
          offset % 6,
          BURST_INCR,
          0
      );
      wait_queue(p, 4);
    end
  end
  final_readback();
endtask

// more lines than a set holds
task automatic test_evict();
  txn t;
  start();
  for (int b = 0; b < BANKS; b++) begin
    for (int i = 0; i < 3 * NUM_WAYS; i++) begin
      t = write_line((b + i) % PORTS, line_at(b, 5, 100 + i, i % 4), 1);
      if (i % 3 == 0) t = read_line((b + i + 1) % PORTS, line_at(b, 5, 100 + i / 2, i % 4));
    end
    // lines of one superblock in one set
    for (int i = 0; i < 4; i++) t = write_line(b, line_at(b, 6, 300, i), 0);
    for (int i = 0; i < 4; i++) t = read_line((b + 1) % PORTS, line_at(b, 6, 300, i));
  end
  wait_idle();
  // a second pass evicts the first, clean and dirty
  for (int b = 0; b < BANKS; b++) begin
    for (int i = 0; i < 2 * NUM_WAYS; i++) t = read_line(b, line_at(b, 5, 500 + i, i % 4));
    for (int i = 0; i < 2 * NUM_WAYS; i++) t = read_line(b, line_at(b, 6, 600 + i, 0));
  end
  final_readback();
endtask

// misses, secondary misses and merged writes
task automatic test_miss();
  txn t;
  addr_t line;
  start();
  for (int b = 0; b < BANKS; b++) begin
    // secondary read misses from every port
    line = line_at(b, 7, 40);
    for (int p = 0; p < PORTS; p++) t = read_line(p, line);
    wait_idle();

    // writes merged into a read miss, from other ports
    line = line_at(b, 7, 41);
    t = read_line(0, line);
    t = write_burst(1, 8'h1, line + 40'h4, 0, 2, BURST_INCR, 0);
    t = write_burst(2, 8'h1, line + 40'h20, 0, 5, BURST_INCR, 1);
    t = read_line(3, line);
    wait_idle();
    read_line_sync(b, line);

    // full-line write miss, no fetch needed
    line = line_at(b, 8, 42);
    write_line_sync(b, line, 0);
    read_line_sync((b + 1) % PORTS, line);

    // partial write miss
    line = line_at(b, 8, 43);
    write_line_sync(b, line, 1);
    read_line_sync((b + 2) % PORTS, line);

    // two partial writes to one cold line, then a read
    line = line_at(b, 9, 44);
    t = write_burst(b, 8'h1, line, 0, 3, BURST_INCR, 0);
    t = write_burst((b + 1) % PORTS, 8'h1, line + 40'h30, 0, 3, BURST_INCR, 0);
    wait_idle();
    read_line_sync((b + 3) % PORTS, line);
  end
  final_readback();
endtask

// resources full: MSHRs, fill buffer and victim buffer
task automatic test_full();
  txn t;
  start();

  // more misses to one bank than it has MSHRs, with slow memory
  mem_cfg[0].latency = 200;
  mem_cfg[1].latency = 200;
  for (int i = 0; i < 4 * NUM_MSHRS; i++) begin
    t = read_line(i % PORTS, line_at(0, i % NUM_SETS, 700 + i, i % 4));
    t = read_line(i % PORTS, line_at(2, i % NUM_SETS, 700 + i, i % 4));
  end
  wait_idle();

  // a burst of fills into one set behind stalled write-backs
  mem_cfg[0].latency = 64;
  mem_cfg[1].latency = 64;
  for (int i = 0; i < 4 * NUM_WAYS; i++)
    t = write_line(i % PORTS, line_at(1, 2, 800 + i, i % 4), 0);
  wait_idle();

  // victim buffer full: B held while dirty lines are evicted
  mem_cfg[0].hold_b = 1;
  mem_cfg[1].hold_b = 1;
  fork
    for (int i = 0; i < 8 * NUM_WAYS * NUM_SETS; i++) begin
      t = write_line(i % PORTS, line_at(i % BANKS, (i / BANKS) % NUM_SETS, 900 + i, i % 4), 1);
      wait_queue(i % PORTS, 4);
    end
    begin
      tick(3000);
      $display("MEASURE write_backs_waiting_for_b %0d %0d (victim buffer %0d per bank)",
               mem_writes_open[0], mem_writes_open[1], VB_ENTRIES);
      if (mem_writes_open[0] + mem_writes_open[1] == 0) fail("no write-back waited for B");
      mem_cfg[0].hold_b = 0;
      mem_cfg[1].hold_b = 0;
    end
  join
  wait_idle();
  final_readback();
endtask

// random traffic
bit traffic_stop;
int traffic_expect = EXPECT_OKAY;

task automatic port_traffic(int port, int count, addr_t base, int lines, int write_percent,
                            int max_len);
  txn t;
  for (int i = 0; i < count && !traffic_stop; i++) begin
    int burst;
    int size;
    int len;
    addr_t address;
    int pick;
    pick = $urandom % 100;
    burst = pick < 70 ? BURST_INCR : pick < 85 ? BURST_WRAP : BURST_FIXED;
    size = $urandom % 6;
    address = base + 40'($urandom % lines) * 64 + 40'($urandom % 64);
    if (burst == BURST_WRAP) begin
      len = (2 << ($urandom % 4)) - 1;
      address &= ~((40'(1) << size) - 1);
    end else if (burst == BURST_FIXED) begin
      len = $urandom % 16;
    end else begin
      len = ($urandom % 8 == 0) ? $urandom % max_len : $urandom % 8;
      while (len > 0 && ((address & 40'hfff) + ((len + 1) << size)) > 40'h1000) len = len / 2;
      if (((address & 40'hfff) + ((len + 1) << size)) > 40'h1000) address &= ~40'hfff;
    end
    if ($urandom % 100 < write_percent)
      t = write_burst(port, 8'($urandom % 4), address, len, size, burst, $urandom % 2);
    else t = read_burst(port, 8'($urandom % 4), address, len, size, burst);
    t.expect_resp = traffic_expect;
    t.qos = 4'($urandom);
    t.lock = ($urandom % 8) == 0;
    wait_queue(port, 4);
  end
endtask

task automatic random_traffic(int count, addr_t base, int lines, int write_percent, int max_len);
  fork
    port_traffic(0, count, base, lines, write_percent, max_len);
    port_traffic(1, count, base, lines, write_percent, max_len);
    port_traffic(2, count, base, lines, write_percent, max_len);
    port_traffic(3, count, base, lines, write_percent, max_len);
  join
  wait_idle();
endtask

function automatic void random_backpressure(int percent);
  for (int p = 0; p < PORTS; p++) begin
    port_cfg[p].r_ready_pct = percent + $urandom % (100 - percent);
    port_cfg[p].b_ready_pct = percent + $urandom % (100 - percent);
    port_cfg[p].valid_pct   = 70 + $urandom % 31;
  end
endfunction

function automatic void memory_backpressure(int percent);
  for (int m = 0; m < MASTERS; m++) begin
    mem_cfg[m].ar_ready_pct = percent;
    mem_cfg[m].r_valid_pct = percent;
    mem_cfg[m].aw_ready_pct = percent;
    mem_cfg[m].w_ready_pct = percent;
    mem_cfg[m].b_valid_pct = percent;
    mem_cfg[m].jitter = 64;
  end
endfunction

task automatic test_random();
  int count;
  int lines;
  if (!$value$plusargs("count=%d", count)) count = 300;
  lines = 8 * NUM_SETS * NUM_WAYS;
  start();
  reg_write(REG_SIG_SRC, $urandom % 16);
  random_backpressure(50);
  memory_backpressure(60 + $urandom % 41);
  random_traffic(count / 2, 40'h03_0000_0000, lines, 40, 32);
  random_traffic(count / 2, 40'h03_0000_0000, 16, 50, 8);
  final_readback();
endtask

// master backpressure on every channel
task automatic test_backpressure();
  start();
  memory_backpressure(25);
  random_traffic(150, 40'h04_0000_0000, 16 * NUM_SETS * NUM_WAYS, 50, 16);
  memory_backpressure(100);
  mem_cfg[0].ar_ready_pct = 10;
  mem_cfg[1].w_ready_pct  = 10;
  random_traffic(100, 40'h04_0000_0000, 16 * NUM_SETS * NUM_WAYS, 50, 16);
  memory_backpressure(100);
  mem_cfg[0].b_valid_pct  = 10;
  mem_cfg[1].r_valid_pct  = 10;
  mem_cfg[1].aw_ready_pct = 10;
  random_traffic(100, 40'h04_0000_0000, 16 * NUM_SETS * NUM_WAYS, 50, 16);
  final_readback();
endtask

// reset asserted in mid-traffic, with hits or with misses
task automatic reset_under_traffic(int lines);
  start();
  random_backpressure(70);
  for (int round = 0; round < 3; round++) begin
    fork
      random_traffic(200, 40'h05_0000_0000, lines, 50, 16);
      begin
        tick(300 + $urandom % 500);
        traffic_stop = 1;
        apply_reset(4 + round);
      end
    join
    traffic_stop = 0;
    wait_init();
    // the block must come back empty and working
    random_traffic(40, 40'h05_0000_0000, lines, 50, 8);
  end
  final_readback();
endtask

task automatic test_reset_traffic();
  reset_under_traffic(2 * NUM_WAYS);
endtask

task automatic test_reset_miss();
  mem_cfg[0].latency = 120;
  mem_cfg[1].latency = 120;
  reset_under_traffic(64 * NUM_SETS * NUM_WAYS);
endtask

// master read and write errors
task automatic test_mem_error();
  int errors_seen;
  txn t;
  addr_t line;
  bit [31:0] data;
  poison_allowed = 1;
  start();
  reg_write(REG_IRQ_ENABLE, 32'hf);

  // read miss answered with an error
  line = line_at(1, 3, 50);
  r_error_lines[line[39:6]] = 1;
  t = read_line(0, line, EXPECT_SLVERR);
  wait_txn(t);
  t = read_burst(1, 8'h3, line + 40'h10, 3, 3, BURST_INCR, EXPECT_SLVERR);
  wait_txn(t);
  expect_error_log(ERR_MEM_READ, 1, line, 1);
  expect_irq(2);
  reg_read(REG_ERR_UNCORRECTABLE, data);
  if (data == 0) fail("ERR_UNCORRECTABLE did not count the memory read error");
  r_error_lines.delete();
  read_line_sync(2, line);
  clear_errors();
  tick(4);
  if (irq) fail("irq still high after IRQ_STATUS was cleared");

  // a write merged into a failing miss is acknowledged and the line stays poisoned
  line = line_at(2, 4, 51);
  r_error_lines[line[39:6]] = 1;
  errors_seen = mem_r_errors;
  t = write_burst(0, 8'h1, line + 40'h8, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(t);
  for (int i = 0; i < 1000 && mem_r_errors == errors_seen; i++) tick(1);
  if (mem_r_errors == errors_seen) fail("the write miss fetched nothing");
  r_error_lines.delete();
  t = read_line(1, line, EXPECT_SLVERR);
  wait_txn(t);
  expect_error_log(ERR_MEM_READ, 2, line, 1);
  clear_errors();

  // write-back answered with an error: logged, no slave response
  line = line_at(3, 5, 52);
  b_error_lines[line[39:6]] = 1;
  write_line_sync(0, line, 0);
  for (int i = 0; i < 2 * NUM_WAYS; i++) read_line_sync(1, line_at(3, 5, 60 + i, i % 4));
  expect_error_log(ERR_MEM_WRITE, 3, line, 1);
  expect_irq(3);
  b_error_lines.delete();
  clear_errors();

  // random errors on both channels
  mem_cfg[0].r_error_pct = 5;
  mem_cfg[1].r_error_pct = 5;
  mem_cfg[0].b_error_pct = 5;
  mem_cfg[1].b_error_pct = 5;
  for (int p = 0; p < PORTS; p++) begin
    for (int i = 0; i < 40; i++) begin
      t = read_line(p, line_at((p + i) % BANKS, i % NUM_SETS, 200 + i), EXPECT_ANY);
      t = write_line(p, line_at((p + i + 1) % BANKS, i % NUM_SETS, 300 + i), 1, EXPECT_ANY);
      t.check_data = 0;
    end
  end
  wait_idle();
  reg_read(REG_ERR_STATUS, data);
  if (mem_r_errors + mem_b_errors > 0 && !data[0]) fail("memory errors left no log entry");
endtask

// a port with an empty partition mask
task automatic test_part_mask();
  txn t;
  bit [31:0] misses_before;
  bit [31:0] misses_after;
  start();
  reg_write(REG_PART_MASK + 12'h4, 32'h0);
  for (int i = 0; i < 16; i++) begin
    t = write_line(1, line_at(i % BANKS, i % NUM_SETS, 70 + i), i % 2);
    t = read_line(1, line_at(i % BANKS, i % NUM_SETS, 90 + i));
  end
  wait_idle();
  for (int i = 0; i < 16; i++) begin
    t = read_line(1, line_at(i % BANKS, i % NUM_SETS, 70 + i));
    t = read_line(0, line_at(i % BANKS, i % NUM_SETS, 70 + i));
  end
  wait_idle();

  // port 1 never allocates, so a repeated read misses again
  read_line_sync(1, line_at(0, 1, 120));
  read_counter(0, CNT_READ_MISS, misses_before);
  read_line_sync(1, line_at(0, 1, 120));
  read_counter(0, CNT_READ_MISS, misses_after);
  if (misses_after != misses_before + 1)
    fail($sformatf("read misses went from %0d to %0d", misses_before, misses_after));
  random_traffic(60, 40'h06_0000_0000, 4 * NUM_SETS * NUM_WAYS, 50, 8);
  final_readback();
endtask

// error injection
task automatic ecc_case(input bit target, input int bank, input int bits, input int error_type,
                        input int resp, output addr_t line);
  txn t;
  bit [31:0] data;
  bit found;
  line = line_at(bank, 2 + bits, 140 + 2 * target + bits);
  inject(target, bank, bits == 1 ? 64'h1 : 64'h3);
  read_line_sync(bank, line);
  reg_poll(REG_INJ_CTRL, 32'h1, 32'h0, 200, found);
  if (!found) fail("INJ_CTRL.ARM not cleared after the fill");
  t = read_line((bank + 1) % PORTS, line, resp);
  wait_txn(t);
  expect_error_log(error_type, bank, line, target);
  reg_read(REG_ERR_SET, data);
  if (data[9:0] != set_of(line))
    fail($sformatf("ERR_SET %0d, expected %0d", data[9:0], set_of(line)));
  expect_irq(bits == 1 ? 0 : 1);
  reg_read(bits == 1 ? REG_ERR_CORRECTED : REG_ERR_UNCORRECTABLE, data);
  if (data == 0) fail("error counter did not count");
  clear_errors();
  tick(200);
endtask

task automatic test_ecc();
  txn t;
  addr_t line;
  poison_allowed = 1;
  start();
  reg_write(REG_IRQ_ENABLE, 32'hf);
  for (int bank = 0; bank < BANKS; bank += 3) begin
    ecc_case(0, bank, 1, ERR_TAG_CORRECTED, EXPECT_OKAY, line);
    ecc_case(1, bank, 1, ERR_DATA_CORRECTED, EXPECT_OKAY, line);
    ecc_case(0, bank, 2, ERR_TAG_UNCORRECTABLE, EXPECT_SLVERR, line);
    // the faulty ways are invalidated, so the line comes back from memory
    read_line_sync(bank, line);
    ecc_case(1, bank, 2, ERR_DATA_UNCORRECTABLE, EXPECT_SLVERR, line);
    // a poisoned line keeps answering SLVERR
    t = read_line(bank, line, EXPECT_SLVERR);
    wait_txn(t);
    tick(200);
    clear_errors();
  end

  // a write into a set with an uncorrectable tag is not performed
  for (int bank = 1; bank < BANKS; bank += 2) begin
    line = line_at(bank, 6, 146);
    inject(0, bank, 64'h3);
    read_line_sync(bank, line);
    t = write_burst((bank + 1) % PORTS, 8'h2, line + 40'h21, 0, 1, BURST_INCR, 0, EXPECT_SLVERR);
    wait_txn(t);
    expect_error_log(ERR_TAG_UNCORRECTABLE, bank, line, 0);
    tick(200);
    clear_errors();
    read_line_sync(bank, line);
  end

  // a second error while the log is valid sets OVERFLOW
  inject(1, 1, 64'h1);
  read_line_sync(1, line_at(1, 9, 150));
  read_line_sync(1, line_at(1, 9, 150));
  inject(1, 1, 64'h1);
  read_line_sync(1, line_at(1, 10, 151));
  read_line_sync(1, line_at(1, 10, 151));
  reg_expect(REG_ERR_STATUS, 32'h3, 32'h3);
  clear_errors();
endtask

// reads streaming into a set with a corrected tag error
// Every read that decides before the scrub has written the tag sees the same error, and exactly
// one of them may report it.
task automatic test_tag_scrub();
  txn t[$];
  addr_t line;
  bit [31:0] first_count;
  bit [31:0] last_count;
  bit found;
  start();
  for (int bank = 0; bank < BANKS; bank++) begin
    line = line_at(bank, 5, 170);
    inject(0, bank, 64'h1);
    read_line_sync(bank, line);
    reg_poll(REG_INJ_CTRL, 32'h1, 32'h0, 200, found);
    if (!found) fail("INJ_CTRL.ARM not cleared after the fill");
    reg_read(REG_ERR_CORRECTED, first_count);

    for (int n = 0; n < 4 * PORTS; n++) t.push_back(read_line(n % PORTS, line));
    while (t.size() != 0) wait_txn(t.pop_front());
    tick(200);

    reg_read(REG_ERR_CORRECTED, last_count);
    if (last_count != first_count + 1)
      fail(
          $sformatf(
          "bank %0d: %0d corrected errors counted for one tag error", bank, last_count - first_count
          ));
    clear_errors();
  end
endtask

// partial write over a double-bit data error
task automatic test_ecc_partial();
  addr_t line;
  txn t;
  bit [31:0] data;
  poison_allowed = 1;
  start();
  for (int bank = 0; bank < BANKS; bank++) begin
    line = line_at(bank, 3, 160 + bank);
    inject(1, bank, 64'h3);
    read_line_sync(0, line);
    t = write_burst(1, 8'h1, line + 40'h11, 0, 2, BURST_INCR, 0, EXPECT_SLVERR);
    wait_txn(t);
    t = read_line(2, line, EXPECT_SLVERR);
    wait_txn(t);
    expect_error_log(ERR_DATA_UNCORRECTABLE, bank, line, 1);
    clear_errors();
    // only a full-line write clears the poison
    write_line_sync(3, line, 0);
    read_line_sync(0, line);
  end

  // a dirty line whose data fails at the victim read leaves with WUSER set
  line = line_at(2, 5, 168);
  write_line_sync(0, line, 0);
  tick(300);
  inject(1, 2, 64'h3);
  write_line_sync(1, line, 0);
  // the write hit left the line at RRPV 0, so it takes many fills to age it out
  for (int i = 0; i < 24 * NUM_WAYS; i++) read_line_sync(2, line_at(2, 5, 169 + i, i % 4));
  tick(300);
  if (!poisoned_lines.exists(line[39:6]))
    fail($sformatf("line %010h was not written back with WUSER set", line));
  clear_errors();
endtask

// polling reads on one line while another port writes it
localparam int POLL_WRITE_BOUND = 1000;

task automatic test_polling();
  txn t;
  addr_t line;
  longint worst;
  bit stop;
  start();
  line = line_at(2, 1, 170);
  read_line_sync(0, line);
  worst = 0;
  stop  = 0;
  fork
    while (!stop) begin
      t = read_line(0, line);
      t = read_line(2, line);
      wait_queue(0, 2);
      tick(1);
    end
    begin
      for (int i = 0; i < 16; i++) begin
        txn w;
        tick(50 + $urandom % 100);
        w = write_burst(1, 8'h1, line + 40'(4 * (i % 16)), 0, 2, BURST_INCR, 0);
        if (i % 4 == 3) w = write_line(3, line, 1);
        wait_txn(w);
        if (w.b_time - w.issue_time > worst) worst = w.b_time - w.issue_time;
        if (w.b_time - w.issue_time > POLL_WRITE_BOUND)
          fail($sformatf(
               "write B took %0d cycles under polling, bound %0d",
               w.b_time - w.issue_time,
               POLL_WRITE_BOUND
               ));
      end
      stop = 1;
    end
  join
  wait_idle();
  $display("MEASURE polled_write_b_cycles %0d bound %0d", worst, POLL_WRITE_BOUND);
  final_readback();
endtask

// all four banks hitting for one port with R backpressure
task automatic test_bank_rbp();
  txn t;
  start();
  for (int b = 0; b < BANKS; b++)
    for (int i = 0; i < 4; i++) read_line_sync(0, line_at(b, i, 180, i));
  port_cfg[0].r_ready_pct = 20;
  port_cfg[0].max_reads   = 32;
  for (int round = 0; round < 8; round++) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < 4; i++)
      t = read_burst(0, 8'((b + round) % 3), line_at(b, i, 180, i), 1, 5, BURST_INCR);
    end
  end
  wait_idle();
  port_cfg[0].r_ready_pct = 5;
  for (int i = 0; i < 64; i++)
    t = read_burst(0, 8'(i % 5), line_at(i % BANKS, (i / 4) % 4, 180, (i / 4) % 4), 1, 5,
                   BURST_INCR);
  wait_idle();
endtask

// unloaded hit latency
localparam int HIT_LATENCY_LIMIT = 14;

task automatic test_hit_latency();
  txn t;
  longint worst;
  longint latency;
  start();
  worst = 0;
  for (int p = 0; p < PORTS; p++) begin
    for (int b = 0; b < BANKS; b++) begin
      read_line_sync(p, line_at(b, p, 190 + b));
      tick(100);
      t = read_burst(p, 8'h0, line_at(b, p, 190 + b), 0, 5, BURST_INCR);
      wait_txn(t);
      latency = t.first_time - t.issue_time;
      if (latency > worst) worst = latency;
      if (latency > HIT_LATENCY_LIMIT)
        fail($sformatf(
             "port %0d bank %0d: read hit took %0d cycles, limit %0d",
             p,
             b,
             latency,
             HIT_LATENCY_LIMIT
             ));
      tick(20);
    end
  end
  $display("MEASURE hit_latency_cycles %0d limit %0d", worst, HIT_LATENCY_LIMIT);
endtask

// hit bandwidth of four ports
int busy_beats;
int busy_cycles;
bit measuring;

always @(posedge clk) begin
  if (measuring) begin
    busy_cycles++;
    for (int p = 0; p < PORTS; p++) if (s_axi_rvalid[p]) busy_beats++;
    for (int p = 0; p < PORTS; p++) if (!s_axi_rready[p]) fail("rready low in a bandwidth run");
  end
end

task automatic stream_hits(int port, int superblocks, int rounds);
  txn t;
  for (int i = 0; i < rounds * superblocks; i++) begin
    t = read_burst(port, 8'(i % 2), {32'((port * 5 + i) % superblocks) + 32'h2000, 8'h0}, 7, 5,
                   BURST_INCR);
    wait_queue(port, 4);
  end
endtask

task automatic test_hit_bw();
  txn  t;
  int  superblocks;
  real busy;
  start();
  superblocks = NUM_SETS * NUM_WAYS / 2;
  for (int s = 0; s < superblocks; s++) begin
    t = read_burst(s % PORTS, 8'h0, {32'(s) + 32'h2000, 8'h0}, 7, 5, BURST_INCR);
    wait_queue(s % PORTS, 4);
  end
  wait_idle();
  for (int p = 0; p < PORTS; p++) port_cfg[p].max_reads = 32;
  fork
    stream_hits(0, superblocks, 8);
    stream_hits(1, superblocks, 8);
    stream_hits(2, superblocks, 8);
    stream_hits(3, superblocks, 8);
    begin
      tick(200);
      measuring = 1;
      tick(1500);
      measuring = 0;
    end
  join
  wait_idle();
  busy = real'(busy_beats) / real'(PORTS * busy_cycles);
  $display("MEASURE hit_r_busy_fraction %0.3f limit 0.900", busy);
  if (busy < 0.9) fail($sformatf("R busy %0.3f of cycles, limit 0.900", busy));
endtask

// miss bandwidth and fill rate
int memory_beats;
int writeback_beats;
longint memory_open_sum;
int bank_reads_open[BANKS];
longint bank_open_sum[BANKS];
int bank_open_peak[BANKS];
int bank_reads[BANKS];
int bank_writebacks_open[BANKS];
longint bank_writeback_open_sum[BANKS];
int bank_writeback_open_peak[BANKS];
int ar_stalled_cycles;
int aw_stalled_cycles;
int read_capped_cycles;
longint slave_reads_open_sum;
txn window_txns[$];

// the bank of a master transaction is its master port and bit 6 of its ID
always @(posedge clk) begin
  if (!rst_n) begin
    bank_reads_open = '{default: 0};
    bank_writebacks_open = '{default: 0};
  end else begin
    for (int m = 0; m < MASTERS; m++) begin
      if (m_axi_arvalid[m] && m_axi_arready[m]) begin
        bank_reads_open[2*m+int'(m_axi_arid[m*8+6])]++;
        if (measuring) bank_reads[2*m+int'(m_axi_arid[m*8+6])]++;
      end
      if (m_axi_rvalid[m] && m_axi_rready[m]) bank_reads_open[2*m+int'(m_axi_rid[m*8+6])]--;
      if (m_axi_awvalid[m] && m_axi_awready[m]) bank_writebacks_open[2*m+int'(m_axi_awid[m*8+6])]++;
      if (m_axi_bvalid[m] && m_axi_bready[m]) bank_writebacks_open[2*m+int'(m_axi_bid[m*8+6])]--;
    end
  end
  if (measuring) begin
    memory_open_sum += mem_reads_open[0] + mem_reads_open[1];
    for (int m = 0; m < MASTERS; m++) begin
      if (m_axi_rvalid[m] && m_axi_rready[m]) memory_beats++;
      if (m_axi_wvalid[m] && m_axi_wready[m]) writeback_beats++;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (s_axi_arvalid[p] && !s_axi_arready[p]) ar_stalled_cycles++;
      if (s_axi_awvalid[p] && !s_axi_awready[p]) aw_stalled_cycles++;
      if (reads_outstanding[p] >= port_cfg[p].max_reads) read_capped_cycles++;
      slave_reads_open_sum += reads_outstanding[p];
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_open_sum[b] += bank_reads_open[b];
      if (bank_reads_open[b] > bank_open_peak[b]) bank_open_peak[b] = bank_reads_open[b];
      bank_writeback_open_sum[b] += bank_writebacks_open[b];
      if (bank_writebacks_open[b] > bank_writeback_open_peak[b])
        bank_writeback_open_peak[b] = bank_writebacks_open[b];
    end
  end
end

bit stream_stop;

// With dirty set, one line of every second pair is written once its read has returned, so that
// a quarter of the lines the reads bring in are dirty when a later fill evicts them. A write
// pushed together with its read reaches the bank first, because the port holds AR but not AW,
// and then the read hits the written line.
task automatic stream_misses(int port, bit sequential, bit dirty);
  txn t;
  txn waiting[$];
  addr_t address;
  for (int i = 0; !stream_stop; i++) begin
    if (sequential) begin
      t = read_burst(
          port,
          8'(i % 4),
          40'h08_0000_0000 + 40'(port) * 40'h100_0000 + 40'(i) * 256,
          7,
          5,
          BURST_INCR
      );
      if (measuring) window_txns.push_back(t);
    end else begin
      address = 40'h09_0000_0000 + 40'(port) * 40'h100_0000 + 40'($urandom % 65536) * 128;
      t = read_burst(port, 8'(i % 4), address, 3, 5, BURST_INCR);
      if (measuring) window_txns.push_back(t);
      if (dirty && i % 2 == 1) waiting.push_back(t);
    end
    while (waiting.size() > 0 && waiting[0].done) begin
      t = waiting.pop_front();
      t = write_burst(port, 8'(4 + i % 4), t.addr + 40'($urandom % 2) * 64, 1, 5, BURST_INCR);
      if (measuring) window_txns.push_back(t);
    end
    wait_queue(port, 4);
  end
endtask

// the window leaves out the ramp at the start and the drain at the end
localparam int MISS_WARMUP = 400;
localparam int MISS_WINDOW = 4000;
localparam int MISS_COUNTERS = CNT_WRITEBACK + 1;

// each bank's counters are read together, and its rates use the cycles between its two reads
task automatic read_miss_counters(output bit [31:0] values[BANKS][MISS_COUNTERS],
                                  output longint taken[BANKS]);
  for (int b = 0; b < BANKS; b++) begin
    taken[b] = cycle;
    for (int k = 0; k < MISS_COUNTERS; k++) read_counter(b, k, values[b][k]);
  end
endtask

task automatic miss_run(bit sequential, bit dirty = 0);
  bit [31:0] start_counts[BANKS][MISS_COUNTERS];
  bit [31:0] end_counts[BANKS][MISS_COUNTERS];
  longint start_cycles[BANKS];
  longint end_cycles[BANKS];
  real cycles;
  real slots;
  int fills;
  int writebacks;
  int read_hits;
  int read_misses;
  int write_hits;
  int write_misses;
  int reads;
  longint read_latency_sum;
  longint write_latency_sum;
  int window_reads;
  int window_writes;
  start();
  for (int p = 0; p < PORTS; p++) port_cfg[p].max_reads = 64;
  stream_stop = 0;
  fork
    stream_misses(0, sequential, dirty);
    stream_misses(1, sequential, dirty);
    stream_misses(2, sequential, dirty);
    stream_misses(3, sequential, dirty);
    begin
      tick(MISS_WARMUP);
      read_miss_counters(start_counts, start_cycles);
      measuring = 1;
      tick(MISS_WINDOW);
      measuring = 0;
      read_miss_counters(end_counts, end_cycles);
      stream_stop = 1;
    end
  join
  wait_idle();

  // master ports
  if (!sequential)
    $display(
        "MEASURE miss_bytes_per_cycle %0.1f of 128 (memory latency %0d)",
        real'(memory_beats) * 64.0 / real'(MISS_WINDOW),
        mem_cfg[0].latency
    );
  if (dirty)
    $display(
        "MEASURE writeback_bytes_per_cycle %0.1f, master ports together %0.1f of 128",
        real'(writeback_beats) * 64.0 / real'(MISS_WINDOW),
        real'(memory_beats + writeback_beats) * 64.0 / real'(MISS_WINDOW)
    );
  $display("MEASURE memory_reads_in_flight %0.1f", real'(memory_open_sum) / real'(MISS_WINDOW));

  // slave ports, latency of the bursts pushed in the window
  read_latency_sum = 0;
  write_latency_sum = 0;
  window_reads = 0;
  window_writes = 0;
  foreach (window_txns[i]) begin
    if (window_txns[i].is_write) begin
      write_latency_sum += window_txns[i].b_time - window_txns[i].issue_time;
      window_writes++;
    end else begin
      read_latency_sum += window_txns[i].done_time - window_txns[i].issue_time;
      window_reads++;
    end
  end
  $display("MEASURE slave_reads_open %0.1f bursts per port, capped at %0d in %0.3f of cycles",
           real'(slave_reads_open_sum) / real'(PORTS * MISS_WINDOW), port_cfg[0].max_reads,
           real'(read_capped_cycles) / real'(PORTS * MISS_WINDOW));
  $display("MEASURE slave_stalled_fraction ar %0.3f aw %0.3f",
           real'(ar_stalled_cycles) / real'(PORTS * MISS_WINDOW),
           real'(aw_stalled_cycles) / real'(PORTS * MISS_WINDOW));
  if (window_reads > 0)
    $display(
        "MEASURE read_burst_latency %0.1f cycles, AR to last R, %0d bursts",
        real'(read_latency_sum) / real'(window_reads),
        window_reads
    );
  if (window_writes > 0)
    $display(
        "MEASURE write_burst_latency %0.1f cycles, AW to B, %0d bursts",
        real'(write_latency_sum) / real'(window_writes),
        window_writes
    );

  // per bank
  reads = bank_reads.sum();
  fills = 0;
  writebacks = 0;
  read_hits = 0;
  read_misses = 0;
  write_hits = 0;
  write_misses = 0;
  for (int b = 0; b < BANKS; b++) begin
    cycles = real'(end_cycles[b] - start_cycles[b]);
    slots  = 0.0;
    for (int k = CNT_READ_HIT; k <= CNT_FILL; k++)
    slots += real'(end_counts[b][k] - start_counts[b][k]);
    fills += int'(end_counts[b][CNT_FILL] - start_counts[b][CNT_FILL]);
    writebacks += int'(end_counts[b][CNT_WRITEBACK] - start_counts[b][CNT_WRITEBACK]);
    read_hits += int'(end_counts[b][CNT_READ_HIT] - start_counts[b][CNT_READ_HIT]);
    read_misses += int'(end_counts[b][CNT_READ_MISS] - start_counts[b][CNT_READ_MISS]);
    write_hits += int'(end_counts[b][CNT_WRITE_HIT] - start_counts[b][CNT_WRITE_HIT]);
    write_misses += int'(end_counts[b][CNT_WRITE_MISS] - start_counts[b][CNT_WRITE_MISS]);
    $display("MEASURE fills_per_cycle bank %0d %0.3f", b,
             real'(end_counts[b][CNT_FILL] - start_counts[b][CNT_FILL]) / cycles);
    $display("MEASURE memory_reads_open bank %0d %0.1f of %0d MSHRs, peak %0d", b,
             real'(bank_open_sum[b]) / real'(MISS_WINDOW), num_mshrs, bank_open_peak[b]);
    if (dirty)
      $display(
          "MEASURE memory_writebacks_open bank %0d %0.1f of %0d victim-buffer entries, peak %0d",
          b,
          real'(bank_writeback_open_sum[b]) / real'(MISS_WINDOW),
          vb_entries,
          bank_writeback_open_peak[b]
      );
    $display("MEASURE admission_slots_per_cycle bank %0d %0.3f", b, slots / cycles);
    $display("MEASURE memory_read_share bank %0d %0.3f", b,
             real'(bank_reads[b]) / real'(reads > 0 ? reads : 1));
  end
  $display("MEASURE read_lines hits %0d misses %0d", read_hits, read_misses);
  if (dirty) begin
    $display("MEASURE dirty_writes hits %0d misses %0d", write_hits, write_misses);
    $display("MEASURE dirty_writebacks_per_fill %0.3f (%0d of %0d)",
             real'(writebacks) / real'(fills > 0 ? fills : 1), writebacks, fills);
  end

  // traffic checks
  if (!sequential) begin
    if (reads == 0) fail("no memory read in the measurement window");
    for (int b = 0; b < BANKS; b++)
    if (bank_reads[b] * 10 < reads * 2 || bank_reads[b] * 10 > reads * 3)
      fail($sformatf(
           "bank %0d took %0d of %0d memory reads, outside 20%% to 30%%", b, bank_reads[b], reads));
  end
  if (dirty && (writebacks * 20 < fills * 4 || writebacks * 20 > fills * 6))
    fail($sformatf("%0d dirty write-backs for %0d fills, outside 20%% to 30%%", writebacks, fills));
endtask

task automatic test_miss_bw();
  miss_run(0);
endtask

task automatic test_miss_bw_dirty();
  miss_run(0, 1);
endtask

task automatic test_fill_rate();
  miss_run(1);
endtask

// full size smoke run
task automatic test_smoke();
  txn t;
  start();
  check_reset_values();
  for (int p = 0; p < PORTS; p++) begin
    t = write_burst(p, 8'h1, 40'h0a_0000_0000 + 40'(p) * 40'h1000 + 40'h13, 15, 5, BURST_INCR, 1);
    t = read_burst(p, 8'h1, 40'h0a_0000_0000 + 40'(p) * 40'h1000, 15, 5, BURST_INCR);
    t = read_burst(p, 8'h2, 40'h0a_1000_0000 + 40'(p) * 40'h1000, 3, 4, BURST_WRAP);
  end
  wait_idle();
  random_traffic(50, 40'h0a_0000_0000, 1024, 50, 16);
  final_readback();
endtask

// poison and error helpers
function automatic line_t read_data_line(txn t);
  return {t.rdata[1], t.rdata[0]};
endfunction

function automatic line_t write_data_line(txn t);
  return {t.wdata[1], t.wdata[0]};
endfunction

function automatic bit every_beat_slverr(txn t);
  foreach (t.rresp[i]) if (t.rresp[i] != RESP_SLVERR) return 0;
  return t.rresp.size() > 0;
endfunction

// memory now holds a poisoned write-back, so the shadow no longer predicts the bytes that differ
function automatic void unsettle_from_memory(line_addr_t line_address);
  bit [63:0] mask;
  line_t data;
  bit ambiguous;
  mask = unsettled.exists(line_address) ? unsettled[line_address] : 64'h0;
  data = mem_line(line_address);
  for (int i = 0; i < 64; i++)
  if (final_byte({line_address, 6'(i)}, ambiguous) != data[8*i+:8] || ambiguous) mask[i] = 1'b1;
  unsettled[line_address] = mask;
endfunction

task automatic wait_injected();
  bit found;
  reg_poll(REG_INJ_CTRL, 32'h1, 32'h0, 400, found);
  if (!found) fail("INJ_CTRL.ARM not cleared");
endtask

task automatic wait_memory_quiet();
  while (mem_reads_open[0] + mem_reads_open[1] + mem_writes_open[0] + mem_writes_open[1] > 0)
    tick(1);
  tick(20);
endtask

// fills of other superblocks until the line is written back, or a fixed count for a clean line
task automatic evict_line(int port, addr_t line, int tag_base, int count, bit until_written,
                          output int record);
  int previous;
  previous = count_write_backs(line[39:6]);
  for (int i = 0; i < count; i++) begin
    if (until_written && count_write_backs(line[39:6]) > previous) break;
    read_line_sync(port, line_at(bank_of(line), set_of(line), tag_base + i, i % 4));
  end
  for (int i = 0; i < 400 && until_written && count_write_backs(line[39:6]) == previous; i++)
    tick(1);
  record = count_write_backs(line[39:6]) > previous ? last_write_back(line[39:6]) : -1;
endtask

// read of a line that may be poisoned: SLVERR, or OKAY with exactly what memory holds
task automatic read_maybe_poisoned(int port, addr_t line, output bit slverr);
  txn t;
  t = read_line(port, line, EXPECT_ANY);
  t.check_data = 0;
  wait_txn(t);
  slverr = t.had_error;
  if (t.had_error && !every_beat_slverr(t))
    fail($sformatf("line %010h: SLVERR on some beats only", line));
  if (!t.had_error && read_data_line(t) != mem_line(line[39:6]))
    fail($sformatf("line %010h: OKAY read differs from memory", line));
endtask

// a dirty line with a double-bit data error that is evicted without being read
task automatic test_victim_poison();
  addr_t line;
  txn t;
  int record;
  line_t written;
  line_t stored;
  bit [31:0] data;
  poison_allowed = 1;
  start();
  reg_write(REG_IRQ_ENABLE, 32'hf);
  for (int bank = 0; bank < BANKS; bank++) begin
    line = line_at(bank, 5, 400 + bank);

    // the flip lands in the fill of the full-line write miss, which takes way 0 of the empty set
    inject(1, bank, 64'h3);
    t = write_line(bank, line, 0);
    wait_txn(t);
    written = write_data_line(t);
    wait_injected();

    evict_line((bank + 1) % PORTS, line, 410, 16 * NUM_WAYS, 1, record);
    if (record < 0) begin
      fail($sformatf("line %010h was never written back", line));
      continue;
    end
    stored = mem_write_log[record].data;
    if (!mem_write_log[record].poison)
      fail($sformatf("line %010h written back with WUSER 0 after a double-bit error", line));
    note($sformatf(
         "line %010h written back with WUSER %0d, %0d bits differ from the written data",
         line,
         mem_write_log[record].poison,
         $countones(
             stored ^ written
         )
         ));
    expect_error_log(ERR_DATA_UNCORRECTABLE, bank, line, 1, 0);
    reg_expect(REG_ERR_SET, 32'(set_of(line)), 32'h3ff);
    expect_irq(1);
    clear_errors();

    // the line now misses and memory answers OKAY with the bytes it stored from the write-back
    unsettle_from_memory(line[39:6]);
    t = read_line((bank + 2) % PORTS, line, EXPECT_OKAY);
    t.check_data = 0;
    wait_txn(t);
    if (read_data_line(t) != stored)
      fail($sformatf("line %010h: read after the write-back differs from memory", line));
  end
  final_readback();
endtask

// a read that meets a double-bit error and a full-line write of the same line, one cycle apart
// on two ports. The read is SLVERR when it is admitted first, otherwise OKAY with the new bytes.
task automatic poison_race_write(int bank, int set, int tag, int delay, ref int first_count);
  addr_t line;
  txn r;
  txn w;
  line = line_at(bank, set, tag);
  inject(1, bank, 64'h3);
  read_line_sync(2, line);
  wait_injected();

  r = read_line(0, line, EXPECT_ANY);
  r.check_data = 0;
  tick(delay);
  w = write_line(1, line, 0, EXPECT_OKAY);
  wait_txn(r);
  wait_txn(w);
  if (r.had_error) begin
    first_count++;
    if (!every_beat_slverr(r)) fail($sformatf("line %010h: SLVERR on some beats only", line));
  end else if (read_data_line(r) != write_data_line(w)) begin
    fail($sformatf("line %010h: OKAY read with old data after a double-bit error", line));
  end

  // the poison operation must not mark the newer data
  read_line_sync(3, line, EXPECT_OKAY);
  tick(100);
  read_line_sync(0, line, EXPECT_OKAY);
  read_line_sync(2, line, EXPECT_OKAY);
  clear_errors();
endtask

// the read of L meets a fill of another line of its superblock that evicts L from its way.
// Every way sits at RRPV 0, so the fill takes the lowest way, which holds L.
task automatic poison_race_fill(int bank, int set, int tag, int delay);
  addr_t line;
  addr_t sibling;
  txn r;
  txn f;
  bit slverr;
  line = line_at(bank, set, tag, 0);
  sibling = line_at(bank, set, tag, 1);
  inject(1, bank, 64'h3);
  read_line_sync(2, line);
  wait_injected();
  for (int way = 1; way < NUM_WAYS; way++) read_line_sync(2, line_at(bank, set, tag + way, 2));
  for (int way = 1; way < NUM_WAYS; way++) read_line_sync(2, line_at(bank, set, tag + way, 2));

  // memory answers only when released, so the fill time is set by the test
  mem_cfg[bank/2].latency = 2;
  mem_cfg[bank/2].jitter = 0;
  mem_cfg[bank/2].hold_r = 1;
  f = read_line(3, sibling, EXPECT_OKAY);
  while (mem_reads_open[bank/2] == 0) tick(1);
  tick(4);
  mem_cfg[bank/2].hold_r = 0;
  tick(delay);
  r = read_line(0, line, EXPECT_ANY);
  r.check_data = 0;
  wait_txn(r);
  wait_txn(f);
  mem_defaults();
  if (r.had_error && !every_beat_slverr(r))
    fail($sformatf("line %010h: SLVERR on some beats only", line));
  if (!r.had_error && read_data_line(r) != mem_line(line[39:6]))
    fail($sformatf("line %010h: OKAY read differs from memory", line));

  // only L may be poisoned, and L was clean, so memory still holds its data
  tick(100);
  read_line_sync(1, sibling, EXPECT_OKAY);
  for (int way = 1; way < NUM_WAYS; way++)
    read_line_sync(1, line_at(bank, set, tag + way, 2), EXPECT_OKAY);
  read_maybe_poisoned(1, line, slverr);
  clear_errors();
endtask

task automatic test_poison_race();
  int first_count;
  int cases;
  poison_allowed = 1;
  start();
  first_count = 0;
  cases = 0;
  for (int delay = 0; delay < 16; delay++) begin
    poison_race_write(delay % BANKS, 1 + delay / BANKS, 420 + delay, delay, first_count);
    cases++;
  end
  $display("MEASURE poison_race_reads_first %0d of %0d", first_count, cases);
  for (int delay = 0; delay < 24; delay++)
    poison_race_fill(delay % BANKS, 8 + delay / BANKS, 440 + 8 * delay, delay);
  wait_memory_quiet();
  final_readback();
endtask

// a double-bit error found while misses to the same set are held at memory
task automatic test_poison_fill();
  addr_t failing;
  addr_t clean;
  addr_t dirty;
  addr_t spare;
  addr_t misses[$];
  txn held[$];
  txn r;
  bit slverr;
  int bank;
  int set;
  poison_allowed = 1;
  start();

  // memory answers only when released, so the fill time is set by the test
  for (int m = 0; m < MASTERS; m++) begin
    mem_cfg[m].latency = 2;
    mem_cfg[m].jitter  = 0;
  end
  for (int round = 0; round < 24; round++) begin
    bank = round % BANKS;
    set = 1 + (round / BANKS) % (NUM_SETS - 1);
    failing = line_at(bank, set, 600 + 8 * round, 0);
    clean = line_at(bank, set, 601 + 8 * round, 0);
    dirty = line_at(bank, set, 602 + 8 * round, 1);
    spare = line_at(bank, set, 605 + 8 * round, 2);

    // the failing line takes the last way, so that ties send the fills to the other ways
    read_line_sync(1, clean);
    write_line_sync(2, dirty, 0);
    read_line_sync(1, spare);
    inject(1, bank, 64'h3);
    read_line_sync(1, failing);
    wait_injected();

    // three misses leave one MSHR for the read that finds the error
    misses = '{
        line_at(bank, set, 600 + 8 * round, 1 + round % 3),
        line_at(bank, set, 603 + 8 * round, 2),
        line_at(bank, set, 604 + 8 * round, 3)
    };
    mem_cfg[bank/2].hold_r = 1;
    held.delete();
    held.push_back(read_line(0, misses[0]));
    held.push_back(write_burst(3, 8'h1, misses[1] + 40'h10, 0, 3, BURST_INCR, 0));
    held.push_back(read_line(2, misses[2]));
    while (mem_reads_open[bank/2] < 3) tick(1);
    tick(2);
    mem_cfg[bank/2].hold_r = 0;
    tick(round % 12);
    r = read_line(0, failing, EXPECT_SLVERR);
    foreach (held[i]) wait_txn(held[i]);
    wait_txn(r);
    tick(100);

    // the poison marks the failing line alone
    read_line_sync(1, clean, EXPECT_OKAY);
    read_line_sync(2, dirty, EXPECT_OKAY);
    read_line_sync(2, spare, EXPECT_OKAY);
    foreach (misses[i]) read_line_sync(3, misses[i], EXPECT_OKAY);
    read_maybe_poisoned(0, failing, slverr);
    for (int i = 0; i < mem_write_log.size(); i++)
    if (mem_write_log[i].poison && mem_write_log[i].line != failing[39:6])
      fail($sformatf("line %010h written back poisoned", {mem_write_log[i].line, 6'd0}));
    if (count_write_backs(failing[39:6], 1) > 0) unsettle_from_memory(failing[39:6]);
    clear_errors();
  end
  final_readback();
endtask

// partial writes meeting poison
task automatic test_poison_partial();
  addr_t line;
  txn t;
  txn first;
  txn second;
  int record;
  int errors_seen;
  line_t old_data;
  line_t stored;
  bit slverr;
  poison_allowed = 1;
  start();

  // partial write miss whose memory read fails: OKAY at the merge, the line stays poisoned
  line = line_at(1, 3, 700);
  r_error_lines[line[39:6]] = 1;
  errors_seen = mem_r_errors;
  first = write_burst(0, 8'h1, line + 40'h8, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(first);
  for (int i = 0; i < 1000 && mem_r_errors == errors_seen; i++) tick(1);
  if (mem_r_errors == errors_seen) fail("the partial write miss fetched nothing");
  r_error_lines.delete();
  t = read_line(1, line, EXPECT_SLVERR);
  wait_txn(t);
  expect_error_log(ERR_MEM_READ, 1, line, 1);
  clear_errors();

  // partial write hit on that poisoned line: performed, reads stay SLVERR
  second = write_burst(2, 8'h1, line + 40'h28, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(second);
  t = read_line(3, line, EXPECT_SLVERR);
  wait_txn(t);
  evict_line(0, line, 710, 24 * NUM_WAYS, 1, record);
  if (record < 0) begin
    fail($sformatf("poisoned dirty line %010h was never written back", line));
  end else begin
    stored = mem_write_log[record].data;
    if (!mem_write_log[record].poison) fail("poisoned line written back with WUSER 0");
    if (stored[64+:64] != first.wdata[0][64+:64])
      fail("bytes of the write merged into the failing miss were lost");
    if (stored[320+:64] != second.wdata[0][64+:64])
      fail("bytes of the write to the poisoned line were lost");
    unsettle_from_memory(line[39:6]);
  end
  clear_errors();

  // partial write to a line poisoned by a read that found a double-bit error
  line = line_at(2, 4, 720);
  inject(1, 2, 64'h3);
  read_line_sync(0, line);
  wait_injected();
  old_data = mem_line(line[39:6]);
  t = read_line(1, line, EXPECT_SLVERR);
  wait_txn(t);
  tick(100);
  clear_errors();
  t = write_burst(2, 8'h1, line + 40'h8, 0, 3, BURST_INCR, 0, EXPECT_SLVERR);
  wait_txn(t);
  partial_unwritten(line, old_data, 8, 8, 730);

  // partial write over a double-bit error not yet found, clean and dirty
  line = line_at(3, 5, 740);
  inject(1, 3, 64'h3);
  read_line_sync(0, line);
  wait_injected();
  old_data = mem_line(line[39:6]);
  t = write_burst(1, 8'h1, line + 40'h18, 0, 3, BURST_INCR, 0, EXPECT_SLVERR);
  wait_txn(t);
  expect_error_log(ERR_DATA_UNCORRECTABLE, 3, line, 1, 0);
  clear_errors();
  partial_unwritten(line, old_data, 24, 8, 750);

  line = line_at(0, 6, 760);
  inject(1, 0, 64'h3);
  t = write_line(0, line, 0);
  wait_txn(t);
  old_data = write_data_line(t);
  wait_injected();
  t = write_burst(1, 8'h1, line + 40'h28, 0, 3, BURST_INCR, 0, EXPECT_SLVERR);
  wait_txn(t);
  expect_error_log(ERR_DATA_UNCORRECTABLE, 0, line, 1, 0);
  clear_errors();
  partial_unwritten(line, old_data, 40, 8, 770);
  final_readback();
endtask

// after a refused partial write: reads SLVERR, and once evicted the bytes are the old ones
task automatic partial_unwritten(addr_t line, line_t old_data, int offset, int count, int tag_base);
  txn t;
  int record;
  line_t after;
  bit slverr;
  t = read_line(0, line, EXPECT_SLVERR);
  wait_txn(t);
  evict_line(3, line, tag_base, 24 * NUM_WAYS, 1, record);
  if (record >= 0) begin
    if (!mem_write_log[record].poison)
      fail($sformatf("line %010h written back with WUSER 0 after a double-bit error", line));
    unsettle_from_memory(line[39:6]);
  end
  note($sformatf("line %010h %s", line, record >= 0 ? "written back" : "dropped at eviction"));
  read_maybe_poisoned(2, line, slverr);
  after = mem_line(line[39:6]);
  if (slverr) fail($sformatf("line %010h still SLVERR after its eviction", line));
  if (after[8*offset+:64] != old_data[8*offset+:64])
    fail($sformatf(
         "line %010h: bytes %0d to %0d changed by a write answered SLVERR",
         line,
         offset,
         offset + count - 1
         ));
  clear_errors();
endtask

// a port that places nothing, racing its own write-back
task automatic test_noalloc_hazard();
  addr_t line;
  txn w;
  txn w0;
  txn r;
  txn p;
  int record;
  start();
  reg_write(REG_PART_MASK + 12'h4, 32'h0);
  for (int round = 0; round < 24; round++) begin
    memory_backpressure(100);
    mem_cfg[0].jitter = 8;
    mem_cfg[1].jitter = 8;
    if (round % 3 == 1) begin
      mem_cfg[0].w_ready_pct = 10;
      mem_cfg[1].w_ready_pct = 10;
    end else if (round % 3 == 2) begin
      mem_cfg[0].b_valid_pct = 5;
      mem_cfg[1].b_valid_pct = 5;
    end
    line = line_at(round % BANKS, round % NUM_SETS, 800 + round, round % 4);

    // the read and the partial write come right after port 1's B
    w = write_line(1, line, 0);
    wait_txn(w);
    r = read_line(0, line);
    p = write_burst(0, 8'h2, line + 40'(8 * (round % 8)), 0, 3, BURST_INCR, 0);
    wait_txn(r);
    wait_txn(p);
    read_line_sync(0, line);
  end
  memory_backpressure(100);
  wait_idle();
  wait_memory_quiet();

  // port 0 rewrites the whole line right after port 1's B, and memory must end with port 0's copy
  for (int round = 0; round < 16; round++) begin
    memory_backpressure(100);
    if (round % 2 == 1) begin
      mem_cfg[0].w_ready_pct = 10;
      mem_cfg[1].w_ready_pct = 10;
      mem_cfg[0].b_valid_pct = 10;
      mem_cfg[1].b_valid_pct = 10;
    end
    line = line_at(round % BANKS, (round + 5) % NUM_SETS, 830 + round, round % 4);
    w = write_line(1, line, 0);
    wait_txn(w);
    w0 = write_line(0, line, 0);
    wait_txn(w0);
    evict_line(2, line, 850 + 16 * round, 8 * NUM_WAYS, 0, record);
    memory_backpressure(100);
    wait_memory_quiet();
    if (count_write_backs(line[39:6]) < 2)
      fail($sformatf("line %010h: %0d write-backs, expected 2", line, count_write_backs(line[39:6])
           ));
    if (mem_line(line[39:6]) != write_data_line(w0))
      fail($sformatf(
           "line %010h: memory holds %s copy",
           line,
           mem_line(
               line[39:6]
           ) == write_data_line(
               w
           ) ? "the older" : "an unknown"
           ));
  end
  final_readback();
endtask

// per-bank arbitration by AxQOS and promotion of a waiting port
localparam int QOS_BATCH = 6;
localparam int QOS_SKEW = 2;
localparam int QOS_PROMOTED_BOUND = QOS_WAIT_LIMIT + HIT_LATENCY_LIMIT + RSPQ_DEPTH;

function automatic addr_t qos_line(int i);
  return line_at(0, i % 8, 900 + i / 32, (i / 8) % 4);
endfunction

task automatic qos_stream(int port, ref bit stop);
  txn t;
  for (int i = 0; !stop; i++) begin
    t = read_burst(port, 8'(i % 4), qos_line(i % 32) + 40'(32 * (i % 2)), 0, 5, BURST_INCR);
    t.qos = 4'd15;
    wait_queue(port, 2);
  end
endtask

task automatic test_qos();
  txn high[$];
  txn low[$];
  txn t;
  longint high_last;
  longint low_first;
  longint worst;
  int late;
  int served;
  bit stop;
  start();
  for (int i = 0; i < 32; i++) read_line_sync(i % PORTS, qos_line(i));
  mem_cfg[0].latency = 2;
  mem_cfg[0].jitter  = 0;

  // both ports wait at bank 0 while a held miss owns every MSHR
  for (int round = 0; round < 4; round++) begin
    int high_port;
    int low_port;
    high_port = round % 2;
    low_port = 1 - high_port;
    mem_cfg[0].hold_r = 1;
    for (int i = 0; i < NUM_MSHRS; i++)
    t = read_line(2, line_at(0, 8 + i % 8, 960 + 8 * round + i));
    while (mem_reads_open[0] < NUM_MSHRS) tick(1);
    high.delete();
    low.delete();
    for (int i = 0; i < QOS_BATCH; i++) begin
      t = read_burst(high_port, 8'h1, qos_line(i + 8 * round) + 40'h20, 0, 5, BURST_INCR);
      t.qos = 4'd12;
      high.push_back(t);
      t = read_burst(low_port, 8'h1, qos_line((i + 8 * round + 16) % 32) + 40'h20, 0, 5,
                     BURST_INCR);
      t.qos = 4'd3;
      low.push_back(t);
    end
    tick(QOS_BATCH + 4);
    mem_cfg[0].hold_r = 0;
    wait_idle();
    high_last = 0;
    low_first = NEVER;
    foreach (high[i]) if (high[i].first_time > high_last) high_last = high[i].first_time;
    foreach (low[i]) if (low[i].first_time < low_first) low_first = low[i].first_time;
    $display("MEASURE qos_order round %0d high port %0d last R %0d, low port %0d first R %0d",
             round, high_port, high_last - low[0].issue_time, low_port,
             low_first - low[0].issue_time);
    if (low_first + QOS_SKEW < high_last)
      fail($sformatf(
           "QoS 3 read on port %0d answered %0d cycles before the last QoS 12 read on port %0d",
           low_port,
           high_last - low_first,
           high_port
           ));
  end

  // a QoS 0 port under two QoS 15 streams to the same bank
  for (int p = 1; p <= 2; p++) port_cfg[p].max_reads = 32;
  stop   = 0;
  worst  = 0;
  served = 0;
  late   = 0;
  fork
    qos_stream(1, stop);
    qos_stream(2, stop);
    begin
      tick(200);
      for (int i = 0; i < 40; i++) begin
        t = read_burst(0, 8'h3, qos_line(i % 32), 0, 5, BURST_INCR);
        t.qos = 4'd0;
        wait_txn(t);
        served++;
        if (t.first_time - t.issue_time > worst) worst = t.first_time - t.issue_time;
        if (t.first_time - t.issue_time > QOS_PROMOTED_BOUND) late++;
      end
      stop = 1;
    end
  join
  wait_idle();
  $display("MEASURE qos_low_latency_cycles %0d bound %0d (%0d reads)", worst, QOS_PROMOTED_BOUND,
           served);
  if (late > 0)
    fail($sformatf(
         "%0d of %0d QoS 0 reads took longer than %0d cycles, worst %0d",
         late,
         served,
         QOS_PROMOTED_BOUND,
         worst
         ));
endtask

// Misses of three QoS 15 ports keep bank 0's MSHRs full, so the bank admits a port request
// only when an MSHR frees and every waiting port is promoted between two admissions. A QoS 0
// port must still be admitted within three admissions of the others.
localparam int QOS_MISS_LATENCY = 150;
localparam int QOS_MISS_READS = 12;
localparam int QOS_MISS_BOUND = QOS_WAIT_LIMIT + 5 * (QOS_MISS_LATENCY + 64) + HIT_LATENCY_LIMIT;

task automatic qos_miss_stream(int port, ref bit stop);
  txn t;
  for (int i = 0; !stop; i++) begin
    t = read_burst(port, 8'(i % 4), line_at(0, i % 16, 3000 + 1000 * port + i / 16), 0, 5,
                   BURST_INCR);
    t.qos = 4'd15;
    wait_queue(port, 4);
  end
endtask

task automatic test_qos_promoted();
  txn t;
  longint worst;
  int late;
  bit stop;
  start();
  mem_cfg[0].latency = QOS_MISS_LATENCY;
  mem_cfg[1].latency = QOS_MISS_LATENCY;
  stop  = 0;
  worst = 0;
  late  = 0;
  fork
    qos_miss_stream(1, stop);
    qos_miss_stream(2, stop);
    qos_miss_stream(3, stop);
    begin
      tick(400);
      for (int i = 0; i < QOS_MISS_READS; i++) begin
        t = read_burst(0, 8'h5, line_at(0, (i * 5) % 16, 2000 + i), 0, 5, BURST_INCR);
        t.qos = 4'd0;
        for (int c = 0; c < 8 * QOS_MISS_BOUND && !t.done; c++) tick(1);
        if (!t.done) begin
          late++;
          worst = 8 * QOS_MISS_BOUND;
          break;
        end
        if (t.first_time - t.issue_time > worst) worst = t.first_time - t.issue_time;
        if (t.first_time - t.issue_time > QOS_MISS_BOUND) late++;
      end
      stop = 1;
    end
  join
  wait_idle();
  $display("MEASURE qos_promoted_read_cycles %0d bound %0d (%0d reads)", worst, QOS_MISS_BOUND,
           QOS_MISS_READS);
  if (late > 0)
    fail($sformatf(
         "%0d of %0d QoS 0 misses under three QoS 15 miss streams took longer than %0d cycles, worst %0d",
         late,
         QOS_MISS_READS,
         QOS_MISS_BOUND,
         worst
         ));
endtask

// Three QoS 15 miss streams keep bank 0's two MSHRs full, so every waiting port is promoted.
// Each QoS 0 read of port 0 is to the line of the youngest miss of another port that has not yet
// been filled. That line moves into the fill buffer at the edge where its MSHR frees, so port 0
// is held in the cycles in which the freed MSHR is granted, and admissible again once the fill
// is placed.
localparam int QOS_HELD_READS = 24;
localparam int QOS_HELD_TIMEOUT = 20000;

typedef struct {
  longint cycle;
  int port;
  bit [33:0] line;
} qos_held_admit_t;

longint qos_held_scanned;
bit [33:0] qos_held_pending[$];
qos_held_admit_t qos_held_admits[$];

function automatic void qos_held_scan();
  foreach (hl_oplog_pkg::held[i]) begin
    string op;
    string result;
    longint record_cycle;
    int bank;
    int port;
    int fields;
    bit [63:0] line;
    bit [63:0] index;
    if (hl_oplog_pkg::held[i].cycle < qos_held_scanned || hl_oplog_pkg::held[i].cycle >= cycle)
      continue;
    if (hl_oplog_pkg::held[i].bank != 0) continue;
    fields = $sscanf(
        hl_oplog_pkg::held[i].text,
        "op cycle=%d bank=%d op=%s line=0x%h port=%d index=0x%h result=%s",
        record_cycle,
        bank,
        op,
        line,
        port,
        index,
        result
    );
    if (fields != 7) continue;
    if (op == "fill") begin
      foreach (qos_held_pending[j])
      if (qos_held_pending[j] == line[33:0]) begin
        qos_held_pending.delete(j);
        break;
      end
    end else if (op == "read" || op == "write") begin
      qos_held_admits.push_back('{record_cycle, port, line[33:0]});
      if (op == "read" && result == "miss" && port != 0) qos_held_pending.push_back(line[33:0]);
    end
  end
  qos_held_scanned = cycle;
endfunction

task automatic qos_held_stream(int port, ref bit stop);
  txn t;
  for (int i = 0; !stop; i++) begin
    t = read_burst(port, 8'(i % 4), line_at(0, i % NUM_SETS, 5000 + 1000 * port + i), 0, 5,
                   BURST_INCR);
    t.qos = 4'd15;
    wait_queue(port, 4);
  end
endtask

// admission record of port 0's read of the line after the cycle given, or -1
function automatic longint qos_held_admitted(bit [33:0] line, longint after);
  foreach (qos_held_admits[j])
  if (qos_held_admits[j].port == 0 && qos_held_admits[j].line == line &&
      qos_held_admits[j].cycle > after)
    return qos_held_admits[j].cycle;
  return -1;
endfunction

task automatic test_qos_promoted_held();
  txn t;
  bit [33:0] line;
  longint offset;
  longint admitted;
  longint waited;
  longint worst;
  longint wait_limit;
  int passed;
  int most_passed;
  int late;
  int served;
  bit stop;
  bit scanning;
  bit streaming;
  start();
  mem_cfg[0].latency = QOS_MISS_LATENCY;
  mem_cfg[1].latency = QOS_MISS_LATENCY;
  qos_held_scanned   = cycle;
  qos_held_pending.delete();
  qos_held_admits.delete();
  stop = 0;
  scanning = 1;
  streaming = 0;
  worst = 0;
  wait_limit = 0;
  most_passed = 0;
  late = 0;
  served = 0;
  offset = -1;
  fork
    begin
      wait (streaming);
      qos_held_stream(1, stop);
    end
    begin
      wait (streaming);
      qos_held_stream(2, stop);
    end
    begin
      wait (streaming);
      qos_held_stream(3, stop);
    end
    while (scanning) begin
      @(negedge clk);
      qos_held_scan();
    end
    begin
      // Cycles from the AR handshake to the admission record of a read that does not wait, so
      // that the wait at the head of the bank queue can be told from the records.
      line = 34'(line_at(0, 0, 4900) >> 6);
      t = read_burst(0, 8'h5, {line, 6'd0}, 0, 5, BURST_INCR);
      wait_txn(t);
      tick(HIT_LATENCY_LIMIT);
      if (qos_held_admitted(line, t.issue_time) < 0)
        fail("no admission record of port 0's first read");
      else offset = qos_held_admitted(line, t.issue_time) - t.issue_time;
      qos_held_admits.delete();
      qos_held_pending.delete();
      streaming = 1;
      tick(400);
      for (int i = 0; i < QOS_HELD_READS && offset >= 0; i++) begin
        while (qos_held_pending.size() == 0) tick(1);
        line = qos_held_pending[$];
        t = read_burst(0, 8'h5, {line, 6'd0} + 40'(32 * (i % 2)), 0, 5, BURST_INCR);
        t.qos = 4'd0;
        for (int c = 0; c < QOS_HELD_TIMEOUT && !t.done; c++) tick(1);
        if (!t.done) begin
          fail($sformatf(
               "port 0's read of line 0x%h not answered after %0d cycles", line, QOS_HELD_TIMEOUT));
          break;
        end
        tick(HIT_LATENCY_LIMIT);
        admitted = qos_held_admitted(line, t.issue_time);
        if (admitted < 0) begin
          fail($sformatf("no admission record of port 0's read of line 0x%h", line));
          break;
        end

        // grants to other ports from the cycle port 0 was promoted
        passed = 0;
        foreach (qos_held_admits[j])
        if (qos_held_admits[j].port != 0 &&
            qos_held_admits[j].cycle >= t.issue_time + offset + QOS_WAIT_LIMIT &&
            qos_held_admits[j].cycle < admitted)
          passed++;
        qos_held_admits.delete();
        waited = admitted - t.issue_time - offset;
        if (passed > 3)
          $display(
              "port 0 read of line 0x%h: records from cycle %0d at the head, promoted from %0d, admitted at %0d after %0d grants to other ports",
              line,
              t.issue_time + offset,
              t.issue_time + offset + QOS_WAIT_LIMIT,
              admitted,
              passed
          );
        wait_limit = hl_oplog_pkg::port_bound(longint'(hl_oplog_pkg::memory_term()),
                                              longint'(hl_oplog_pkg::victim_term()));
        served++;
        if (passed > most_passed) most_passed = passed;
        if (waited > worst) worst = waited;
        if (passed > 3 || waited > wait_limit) late++;
      end
      stop = 1;
      wait_idle();
      tick(16);
      scanning = 0;
    end
  join
  $display(
      "MEASURE qos_promoted_held_wait_cycles %0d bound %0d (%0d reads), at most %0d grants to other ports after promotion, limit 3",
      worst, wait_limit, served, most_passed);
  if (late > 0)
    fail($sformatf(
         "%0d of %0d held QoS 0 reads under three QoS 15 miss streams waited over %0d cycles or were passed over three times, worst %0d cycles and %0d grants",
         late,
         QOS_HELD_READS,
         wait_limit,
         worst,
         most_passed
         ));
endtask

// Four ports read resident lines of one set so that the bank admits an operation on that set in
// every cycle, while a read of port 0 misses in the set and waits for its fill. A fill is not
// admitted in the cycle after an operation on its set, so without a wait limit for fills the
// stream holds it for as long as it lasts.
localparam int SET_STREAM_SET = 5;
localparam int SET_STREAM_LINES = 3;
localparam int SET_STREAM_CYCLES = 20000;
localparam int SET_STREAM_GIVE_WAY = 7;

int set_stream_lines;
longint set_stream_scanned;
longint set_stream_miss_cycle;
longint set_stream_fill_cycle;
bit set_stream_admits[longint];

function automatic addr_t set_stream_line(int i);
  return line_at(0, SET_STREAM_SET, 4000 + i % set_stream_lines) +
      40'(32 * ((i / set_stream_lines) % 2));
endfunction

// T_R of a port whose bursts have one beat
function automatic longint single_beat_read_bound(longint answer);
  return 4 * (2 * answer + 3) + answer + ROB_LINES * (ROB_LINES + 1) / 2 + 2;
endfunction

// no fill waits ahead of this one, so it is offered once its line has moved and its targets
// are served
function automatic longint set_stream_fill_limit();
  return longint'(hl_oplog_pkg::memory_term()) + 15 + hl_oplog_pkg::target_bound() +
      hl_oplog_pkg::fill_bound(longint'(hl_oplog_pkg::victim_term()));
endfunction

// Records of a cycle are complete on the falling edge, so the log is read up to the cycle before.
function automatic void set_stream_scan(addr_t miss);
  foreach (hl_oplog_pkg::held[i]) begin
    string op;
    longint record_cycle;
    int bank;
    int fields;
    bit [63:0] line;
    if (hl_oplog_pkg::held[i].cycle < set_stream_scanned || hl_oplog_pkg::held[i].cycle >= cycle)
      continue;
    if (hl_oplog_pkg::held[i].bank != 0) continue;
    if (hl_oplog_pkg::held[i].order != hl_oplog_pkg::ORDER_OP &&
        hl_oplog_pkg::held[i].order != hl_oplog_pkg::ORDER_FILL)
      continue;
    fields = $sscanf(
        hl_oplog_pkg::held[i].text,
        "op cycle=%d bank=%d op=%s line=0x%h",
        record_cycle,
        bank,
        op,
        line
    );
    if (fields != 4) continue;
    if (int'((line >> 4) % NUM_SETS) != SET_STREAM_SET) continue;
    set_stream_admits[record_cycle] = 1'b1;
    if (line[33:0] != miss[39:6]) continue;
    if (op == "read" && set_stream_miss_cycle < 0) set_stream_miss_cycle = record_cycle;
    if (op == "fill" && set_stream_miss_cycle >= 0 && set_stream_fill_cycle < 0)
      set_stream_fill_cycle = record_cycle;
  end
  set_stream_scanned = cycle;
endfunction

task automatic set_stream(int port, bit write, ref bit stop, ref int issued);
  txn t;
  for (int i = port; !stop; i++) begin
    if (write) t = write_burst(port, 8'(i % 8), set_stream_line(i), 0, 5, BURST_INCR);
    else t = read_burst(port, 8'(i % 8), set_stream_line(i), 0, 5, BURST_INCR);
    issued++;
    wait_queue(port, 4);
  end
endtask

task automatic test_set_stream_fill();
  txn miss;
  txn again;
  addr_t miss_line;
  longint fill_limit;
  longint read_limit;
  longint fill_wait;
  longint run;
  longint longest;
  int issued = 0;
  bit stop;
  bit scanning;
  bit writes;

  // With +writes=1 port 3 writes the lines it reads otherwise, and the set is full, so the fill
  // evicts a line that the stream has just written.
  if (!$value$plusargs("writes=%d", writes)) writes = 0;
  set_stream_lines = writes ? NUM_WAYS : SET_STREAM_LINES;
  start();
  for (int w = 0; w < set_stream_lines; w++)
    read_line_sync(1, line_at(0, SET_STREAM_SET, 4000 + w));
  for (int p = 0; p < PORTS; p++) port_cfg[p].max_reads = 32;
  miss_line = line_at(0, SET_STREAM_SET, 4100);
  set_stream_scanned = cycle;
  set_stream_miss_cycle = -1;
  set_stream_fill_cycle = -1;
  set_stream_admits.delete();
  stop = 0;
  scanning = 1;
  fill_limit = 0;
  fork
    set_stream(1, 1'b0, stop, issued);
    set_stream(2, 1'b0, stop, issued);
    set_stream(3, writes, stop, issued);

    // The miss is answered from memory before its fill is placed, so a second read of the
    // line, which waits at admission while the line is in the fill buffer, shows the wait.
    // The streams stop at the fill or once the fill is past its bound.
    begin
      tick(200);
      miss = read_burst(0, 8'h2, miss_line, 0, 5, BURST_INCR);
      wait_txn(miss);
      again = read_burst(0, 8'h3, miss_line + 40'd32, 0, 5, BURST_INCR);
      fill_limit = set_stream_fill_limit();
      // The fill's own victim is written back after it, so the bound is taken as it stood
      // while the fill waited.
      for (int c = 0; c < SET_STREAM_CYCLES && set_stream_fill_cycle < 0; c++) begin
        tick(1);
        fill_limit = set_stream_fill_limit();
        if (set_stream_miss_cycle >= 0 && cycle - set_stream_miss_cycle > fill_limit + 1) break;
      end
      stop = 1;
    end

    while (scanning) begin
      @(negedge clk);
      set_stream_scan(miss_line);
    end
    begin
      wait (stop);
      wait_idle();
      tick(16);
      scanning = 0;
    end
  join

  // admissions on the set while the miss waited for its fill
  longest = 0;
  run = 0;
  if (set_stream_miss_cycle >= 0) begin
    longint last;
    last = set_stream_fill_cycle >= 0 ? set_stream_fill_cycle : set_stream_scanned;
    for (longint c = set_stream_miss_cycle + 1; c < last; c++) begin
      run = set_stream_admits.exists(c) ? run + 1 : 0;
      if (run > longest) longest = run;
    end
  end
  read_limit = single_beat_read_bound(hl_oplog_pkg::answer_limit());
  fill_wait  = set_stream_fill_cycle - set_stream_miss_cycle;
  $display(
      "MEASURE set_stream_fill_cycles %0d bound %0d after the miss's admission, set admitted in %0d consecutive cycles at most, %0d stream bursts",
      fill_wait, fill_limit, longest, issued);
  $display("MEASURE set_stream_read_cycles miss %0d, read of the filling line %0d, bound %0d",
           miss.first_time - miss.issue_time, again.first_time - again.issue_time, read_limit);
  if (set_stream_miss_cycle < 0 || set_stream_fill_cycle < 0)
    fail("no miss or fill record of the line in the operation log");
  if (longest <= SET_STREAM_GIVE_WAY)
    fail($sformatf(
         "the stream admitted an operation on set %0d in at most %0d consecutive cycles, not more than %0d",
         SET_STREAM_SET,
         longest,
         SET_STREAM_GIVE_WAY
         ));
  if (fill_wait > fill_limit)
    fail($sformatf(
         "the fill of a miss under a stream of hits to its set was admitted %0d cycles after the miss, bound %0d",
         fill_wait,
         fill_limit
         ));
  if (miss.first_time - miss.issue_time > read_limit ||
      again.first_time - again.issue_time > read_limit)
    fail($sformatf(
         "a read under a stream of hits to its set took %0d and %0d cycles, bound %0d",
         miss.first_time - miss.issue_time,
         again.first_time - again.issue_time,
         read_limit
         ));
  if (writes) final_readback();
endtask

// A QoS 15 stream of single-beat reads can take the splitter in every cycle, because each
// read frees its reorder-buffer line after one beat. QoS 0 writes on the same port must still
// be placed within the splitter's wait limit per line.
localparam int QOS_SPLIT_WRITES = 8;
localparam int QOS_SPLIT_BOUND = (QOS_WAIT_LIMIT + 2) * 2 + HIT_LATENCY_LIMIT + 64;

task automatic qos_beat_stream(int port, ref bit stop);
  txn t;
  for (int i = 0; !stop; i++) begin
    t = read_burst(port, 8'(i % 4), qos_line(i % 32) + 40'(32 * (i % 2)), 0, 5, BURST_INCR);
    t.qos = 4'd15;
    wait_queue(port, 4);
  end
endtask

task automatic test_qos_split();
  txn t;
  longint worst;
  int late;
  bit stop;
  start();
  for (int i = 0; i < 32; i++) read_line_sync(0, qos_line(i));
  for (int i = 0; i < QOS_SPLIT_WRITES; i++) read_line_sync(1, qos_line(i) + 40'h1000);
  stop  = 0;
  worst = 0;
  late  = 0;
  fork
    qos_beat_stream(0, stop);
    begin
      tick(200);
      for (int i = 0; i < QOS_SPLIT_WRITES; i++) begin
        t = write_burst(0, 8'h9, qos_line(i) + 40'h1000, 1, 5, BURST_INCR);
        t.qos = 4'd0;
        for (int c = 0; c < 8 * QOS_SPLIT_BOUND && !t.done; c++) tick(1);
        if (!t.done) begin
          late++;
          worst = 8 * QOS_SPLIT_BOUND;
          break;
        end
        if (t.done_time - t.issue_time > worst) worst = t.done_time - t.issue_time;
        if (t.done_time - t.issue_time > QOS_SPLIT_BOUND) late++;
      end
      stop = 1;
    end
  join
  wait_idle();
  $display("MEASURE qos_split_write_cycles %0d bound %0d (%0d writes)", worst, QOS_SPLIT_BOUND,
           QOS_SPLIT_WRITES);
  if (late > 0)
    fail($sformatf(
         "%0d of %0d QoS 0 writes under a QoS 15 read stream took longer than %0d cycles, worst %0d",
         late,
         QOS_SPLIT_WRITES,
         QOS_SPLIT_BOUND,
         worst
         ));
  final_readback();
endtask

// corrected error in macro 0 and uncorrectable error in macro 1 of one line, found by one read.
// The poison bit shows only once macro 1 is rewritten whole, which leaves its data clean.
// Hits on another set of the bank can be placed before the failing read, so that the records
// of the two injecting writes have retired when its error events arrive. Earlier writes to
// macro 2 leave records of the same set and way whose line is cancelled by the later writes.
task automatic poison_macro_case(int bank, addr_t line, int hits, int rewrites);
  txn t;
  addr_t other;
  other = line_at(bank, 8, 790 + bank);
  write_line_sync(bank, other, 0);
  write_line_sync(bank, line, 0);
  for (int i = 0; i < rewrites; i++) begin
    t = write_burst(i % PORTS, 8'h5, line + 40'h20, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
    wait_txn(t);
  end
  inject(1, bank, 64'h1);
  t = write_burst((bank + 1) % PORTS, 8'h3, line, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(t);
  wait_injected();
  inject(1, bank, 64'h3);
  t = write_burst((bank + 1) % PORTS, 8'h3, line + 40'h10, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(t);
  wait_injected();
  for (int i = 0; i < hits; i++) read_line_sync((bank + i) % PORTS, other);

  t = read_line((bank + 2) % PORTS, line, EXPECT_SLVERR);
  wait_txn(t);
  if (!every_beat_slverr(t)) fail($sformatf("line %010h: SLVERR on some beats only", line));
  tick(200);
  clear_errors();

  // partial write over the failing macro only, so the tag poison bit alone answers
  t = write_burst((bank + 3) % PORTS, 8'h4, line + 40'h10, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(t);
  t = read_line(bank, line, EXPECT_SLVERR);
  wait_txn(t);
  if (!every_beat_slverr(t)) fail($sformatf("line %010h: SLVERR on some beats only", line));
  tick(100);
  clear_errors();
endtask

task automatic test_poison_macro();
  int hits;
  int rewrites;
  if (!$value$plusargs("hits=%d", hits)) hits = 0;
  if (!$value$plusargs("rewrites=%d", rewrites)) rewrites = 0;
  poison_allowed = 1;
  start();
  for (int bank = 0; bank < BANKS; bank++)
    poison_macro_case(bank, line_at(bank, 7, 780 + bank), hits, rewrites);
  final_readback();
endtask

// a double-bit read among a stream of reads of a line with single-bit errors in every macro,
// from reset, so the error events trail their responses while reads stay open
task automatic poison_stream_case(int bank, int position, int reads);
  txn t[$];
  txn failing;
  addr_t noisy;
  addr_t line;
  start();
  noisy = line_at(bank, 9, 800 + position);
  line  = line_at(bank, 10, 800 + position);
  inject(1, bank, 64'h1);
  write_line_sync(bank, noisy, 0);
  wait_injected();
  inject(1, bank, 64'h3);
  write_line_sync(bank, line, 0);
  wait_injected();

  for (int i = 0; i < reads; i++) begin
    if (i == position) begin
      failing = read_line(i % PORTS, line, EXPECT_SLVERR);
      t.push_back(failing);
    end
    t.push_back(read_line(i % PORTS, noisy));
  end
  while (t.size() != 0) wait_txn(t.pop_front());
  if (!every_beat_slverr(failing)) fail($sformatf("line %010h: SLVERR on some beats only", line));
  tick(300);
  read_line_sync(bank, line, EXPECT_SLVERR);
  clear_errors();
endtask

task automatic test_poison_stream();
  poison_allowed = 1;
  for (int position = 0; position < 16; position++)
    poison_stream_case(position % BANKS, position, 32);
  final_readback();
endtask

`include "hl_tests_records.svh"

// dispatch
`HL_TB_TEST("regs", test_regs())
`HL_TB_TEST("reset", test_reset())
`HL_TB_TEST("first-access", test_first_access())
`HL_TB_TEST("bursts", test_bursts())
`HL_TB_TEST("order", test_order())
`HL_TB_TEST("partial", test_partial())
`HL_TB_TEST("evict", test_evict())
`HL_TB_TEST("miss", test_miss())
`HL_TB_TEST("full", test_full())
`HL_TB_TEST("random", test_random())
`HL_TB_TEST("backpressure", test_backpressure())
`HL_TB_TEST("reset-traffic", test_reset_traffic())
`HL_TB_TEST("reset-miss", test_reset_miss())
`HL_TB_TEST("mem-error", test_mem_error())
`HL_TB_TEST("part-mask", test_part_mask())
`HL_TB_TEST("ecc", test_ecc())
`HL_TB_TEST("ecc-partial", test_ecc_partial())
`HL_TB_TEST("tag-scrub", test_tag_scrub())
`HL_TB_TEST("polling", test_polling())
`HL_TB_TEST("bank-rbp", test_bank_rbp())
`HL_TB_TEST("hit-latency", test_hit_latency())
`HL_TB_TEST("hit-bw", test_hit_bw())
`HL_TB_TEST("miss-bw", test_miss_bw())
`HL_TB_TEST("miss-bw-dirty", test_miss_bw_dirty())
`HL_TB_TEST("fill-rate", test_fill_rate())
`HL_TB_TEST("smoke", test_smoke())
`HL_TB_TEST("victim-poison", test_victim_poison())
`HL_TB_TEST("poison-race", test_poison_race())
`HL_TB_TEST("poison-fill", test_poison_fill())
`HL_TB_TEST("poison-partial", test_poison_partial())
`HL_TB_TEST("noalloc-hazard", test_noalloc_hazard())
`HL_TB_TEST("qos", test_qos())
`HL_TB_TEST("qos-split", test_qos_split())
`HL_TB_TEST("qos-promoted", test_qos_promoted())
`HL_TB_TEST("set-stream-fill", test_set_stream_fill())
`HL_TB_TEST("qos-promoted-held", test_qos_promoted_held())
`HL_TB_TEST("poison-macro", test_poison_macro())
`HL_TB_TEST("poison-stream", test_poison_stream())
`HL_TB_TEST("poison-younger", test_poison_younger())
`HL_TB_TEST("poison-older", test_poison_older())
`HL_TB_TEST("hit-under-miss", test_hit_under_miss())
