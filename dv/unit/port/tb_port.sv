`include "hl_defs.vh"

module tb;

  localparam NUM_BANKS = `HL_NUM_BANKS;
`ifdef PORT_FULL_SIZE
  localparam ROB_LINES = 64;
  localparam WR_LINES = 16;
`elsif PORT_SMALL_SIZE
  localparam ROB_LINES = 4;
  localparam WR_LINES = 2;
`else
  localparam ROB_LINES = 16;
  localparam WR_LINES = 16;
`endif
  localparam RANDOM_BURSTS = 300;
  localparam WATCHDOG = 200000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg port_open = 1'b0;
  reg sig_from_user = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // AXI signals
  reg [7:0] awid, arid;
  reg [39:0] awaddr, araddr;
  reg [7:0] awlen, arlen;
  reg [2:0] awsize, arsize;
  reg [1:0] awburst, arburst;
  reg [3:0] awqos, arqos;
  reg [3:0] awregion, arregion;
  reg [15:0] awuser, aruser;
  reg awvalid = 1'b0, arvalid = 1'b0;
  wire awready, arready;
  reg [255:0] wdata;
  reg [31:0] wstrb;
  reg wlast;
  reg wvalid = 1'b0;
  wire wready;
  wire [7:0] bid;
  wire [1:0] bresp;
  wire bvalid;
  reg bready = 1'b0;
  wire [7:0] rid;
  wire [255:0] rdata;
  wire [1:0] rresp;
  wire rlast, rvalid;
  reg rready = 1'b0;

  wire [NUM_BANKS-1:0] req_valid;
  reg [NUM_BANKS-1:0] req_ready = '0;
  wire [NUM_BANKS-1:0] req_write;
  wire [NUM_BANKS*34-1:0] req_line_addr;
  wire [NUM_BANKS*7-1:0] req_index;
  wire [NUM_BANKS*16-1:0] req_signature;
  wire [NUM_BANKS*4-1:0] req_qos;
  wire [NUM_BANKS*512-1:0] req_wdata;
  wire [NUM_BANKS*64-1:0] req_wmask;
  reg rsp_valid = 1'b0;
  reg [6:0] rsp_index = '0;
  reg [511:0] rsp_data = '0;
  reg rsp_error = 1'b0;

  // the response crossbar sends the read entry decoded as well
  wire [63:0] rsp_fill = (rsp_valid && !rsp_index[6]) ? 64'd1 << rsp_index[5:0] : 64'd0;

  hl_port #(
      .PORT_ID  (1),
      .ROB_LINES(ROB_LINES),
      .WR_LINES (WR_LINES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .port_open(port_open),
      .sig_from_user(sig_from_user),
      .s_axi_awid(awid),
      .s_axi_awaddr(awaddr),
      .s_axi_awlen(awlen),
      .s_axi_awsize(awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock(1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
      .s_axi_awqos(awqos),
      .s_axi_awregion(awregion),
      .s_axi_awuser(awuser),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata(wdata),
      .s_axi_wstrb(wstrb),
      .s_axi_wlast(wlast),
      .s_axi_wvalid(wvalid),
      .s_axi_wready(wready),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock(1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot(3'd0),
      .s_axi_arqos(arqos),
      .s_axi_arregion(arregion),
      .s_axi_aruser(aruser),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_write(req_write),
      .req_line_addr(req_line_addr),
      .req_index(req_index),
      .req_signature(req_signature),
      .req_qos(req_qos),
      .req_wdata(req_wdata),
      .req_wmask(req_wmask),
      .rsp_valid(rsp_valid),
      .rsp_index(rsp_index),
      .rsp_fill(rsp_fill),
      .rsp_data(rsp_data),
      .rsp_error(rsp_error)
  );

  // test knobs
  int ready_percent = 100;
  int rready_percent = 100;
  int valid_percent = 100;
  int latency_min = 3;
  int latency_max = 3;
  bit error_lines = 1'b0;
  int errors = 0;

  task automatic fail(input string text);
    begin
      errors++;
      $error("%0d: %s", cycle, text);
    end
  endtask

  // memory seen by the bank model and the expected image
  bit [7:0] bank_mem[longint];
  bit [7:0] shadow  [longint];

  function automatic bit [7:0] initial_byte(input longint address);
    return 8'(address * 7 + (address >> 8) * 13 + (address >> 16));
  endfunction

  function automatic bit [7:0] bank_byte(input longint address);
    if (bank_mem.exists(address)) return bank_mem[address];
    return initial_byte(address);
  endfunction

  function automatic bit [7:0] shadow_byte(input longint address);
    if (shadow.exists(address)) return shadow[address];
    return initial_byte(address);
  endfunction

  function automatic bit is_error_line(input longint line);
    return error_lines && (line % 13 == 5);
  endfunction

  function automatic bit [1:0] hash_bank(input longint line);
    bit [1:0] bank;
    bank = 0;
    for (int k = 0; k < 16; k++) bank ^= 2'((line >> (2 + 2 * k)) & 3);
    return bank;
  endfunction

  // burst beat address
  function automatic longint beat_address(input longint start, input int len, input int size,
                                          input int burst, input int n);
    longint bytes, aligned, total, boundary;
    bytes   = longint'(1) << size;
    aligned = start & ~(bytes - 1);
    if (burst == 0) return start;
    if (burst == 1) return (n == 0) ? start : aligned + n * bytes;
    total = bytes * (len + 1);
    boundary = start & ~(total - 1);
    return boundary + ((start - boundary + n * bytes) & (total - 1));
  endfunction

  // bank model
  typedef struct {
    longint due;
    bit [6:0] index;
    bit [511:0] data;
    bit error;
  } response_t;
  response_t pending[$];
  int requests_seen = 0;
  bit stall_banks = 1'b0;
  bit zero_strobes = 1'b0;
  int stalled_bank = 0;

  // one bank at a time stops taking requests for a while
  always @(posedge clk) begin
    if (cycle % 400 == 0) stalled_bank <= $urandom_range(0, NUM_BANKS - 1);
  end
  longint first_req_cycle = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (req_valid[b] && req_ready[b]) begin
          response_t r;
          longint line;
          line = longint'(req_line_addr[b*34+:34]);
          requests_seen++;
          if (first_req_cycle < 0) first_req_cycle = cycle;
          if (hash_bank(line) != b) fail($sformatf("line %h in bank %0d", line, b));
          if (req_index[b*7+6] != req_write[b]) fail("index type bit");
          if (req_signature[b*16+:16] != (sig_from_user ? (req_write[b] ? 16'hcafe : 16'hbeef) :
                                          {2'd1, 4'd0, 10'(line >> 24)}))
            fail($sformatf("signature %h", req_signature[b*16+:16]));
          r.index = req_index[b*7+:7];
          r.error = is_error_line(line);
          r.data  = '0;
          for (int j = 0; j < 64; j++) begin
            if (req_write[b]) begin
              if (req_wmask[b*64+j]) bank_mem[line*64+j] = req_wdata[b*512+j*8+:8];
            end else begin
              r.data[j*8+:8] = bank_byte(line * 64 + j);
            end
          end
          r.due = cycle + latency_min + $urandom_range(0, latency_max - latency_min);
          pending.push_back(r);
        end
      end
      for (int b = 0; b < NUM_BANKS; b++)
      req_ready[b] <= ($urandom_range(
          0, 99
      ) < ready_percent) && !(stall_banks && b == stalled_bank);
    end else begin
      req_ready <= '0;
    end
  end

  longint last_rsp_cycle = -1;
  always @(posedge clk) begin
    int count;
    int pick;
    rsp_valid <= 1'b0;
    count = 0;
    pick  = -1;
    foreach (pending[k]) begin
      if (pending[k].due <= cycle) begin
        count++;
        if ($urandom_range(1, count) == 1) pick = k;
      end
    end
    if (pick >= 0) begin
      rsp_valid <= 1'b1;
      rsp_index <= pending[pick].index;
      rsp_data  <= pending[pick].data;
      rsp_error <= pending[pick].error;
      pending.delete(pick);
      last_rsp_cycle = cycle + 1;
    end
  end

  // AXI master queues
  typedef struct {
    bit [7:0] id;
    longint addr;
    int len;
    int size;
    int burst;
    int qos;
    int beat;
    bit error;
  } burst_t;
  typedef struct {
    bit [255:0] data;
    bit [31:0] strb;
    bit last;
  } wbeat_t;

  burst_t ar_queue[$];
  burst_t aw_queue[$];
  wbeat_t w_queue[$];
  burst_t r_expect[$];
  burst_t b_expect[$];
  int r_bursts_done = 0;
  int b_done = 0;
  longint ar_cycle = -1;
  longint first_r_cycle = -1;
  longint last_r_cycle = -1;
  int r_beats = 0;
  bit [7:0] previous_rid = 8'd0;
  bit line_boundary = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        r_expect.push_back(ar_queue.pop_front());
        if (ar_cycle < 0) ar_cycle = cycle;
      end
      if ((!arvalid || arready) && ar_queue.size() > 0 && $urandom_range(
              0, 99
          ) < valid_percent) begin
        arvalid <= 1'b1;
        arid <= ar_queue[0].id;
        araddr <= 40'(ar_queue[0].addr);
        arlen <= 8'(ar_queue[0].len);
        arsize <= 3'(ar_queue[0].size);
        arburst <= 2'(ar_queue[0].burst);
        arqos <= 4'(ar_queue[0].qos);
        arregion <= 4'd0;
        aruser <= 16'hbeef;
      end else if (arvalid && arready) begin
        arvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        b_expect.push_back(aw_queue.pop_front());
      end
      if ((!awvalid || awready) && aw_queue.size() > 0 && $urandom_range(
              0, 99
          ) < valid_percent) begin
        awvalid <= 1'b1;
        awid <= aw_queue[0].id;
        awaddr <= 40'(aw_queue[0].addr);
        awlen <= 8'(aw_queue[0].len);
        awsize <= 3'(aw_queue[0].size);
        awburst <= 2'(aw_queue[0].burst);
        awqos <= 4'(aw_queue[0].qos);
        awregion <= 4'd0;
        awuser <= 16'hcafe;
      end else if (awvalid && awready) begin
        awvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
    end else begin
      if (wvalid && wready) void'(w_queue.pop_front());
      if ((!wvalid || wready) && w_queue.size() > 0 && $urandom_range(0, 99) < valid_percent) begin
        wvalid <= 1'b1;
        wdata  <= w_queue[0].data;
        wstrb  <= w_queue[0].strb;
        wlast  <= w_queue[0].last;
      end else if (wvalid && wready) begin
        wvalid <= 1'b0;
      end
    end
  end

  // R and B checks
  always @(posedge clk) begin
    if (rst_n) begin
      rready <= ($urandom_range(0, 99) < rready_percent);
      bready <= ($urandom_range(0, 99) < rready_percent);
    end else begin
      rready <= 1'b0;
      bready <= 1'b0;
    end

    if (rst_n && rvalid && rready) begin
      int k;
      k = -1;
      if (first_r_cycle < 0) first_r_cycle = cycle;
      last_r_cycle = cycle;
      r_beats++;
      foreach (r_expect[j]) begin
        if (k < 0 && r_expect[j].id == rid) k = j;
      end
      if (k < 0) begin
        fail($sformatf("R beat for id %h with no burst", rid));
      end else begin
        longint address, aligned;
        int bytes;
        bit error;
        bytes = 1 << r_expect[k].size;
        address = beat_address(r_expect[k].addr, r_expect[k].len, r_expect[k].size,
                               r_expect[k].burst, r_expect[k].beat);
        aligned = address & ~longint'(bytes - 1);
        for (longint a = address; a < aligned + bytes; a++) begin
          if (rdata[(a%32)*8+:8] != shadow_byte(a))
            fail($sformatf(
                 "id %h beat %0d addr %h read %h expected %h",
                 rid,
                 r_expect[k].beat,
                 a,
                 rdata[(a%32)*8+:8],
                 shadow_byte(
                     a
                 )
                 ));
        end
        error = is_error_line(address >> 6);
        if (rresp != (error ? 2'd2 : 2'd0)) fail($sformatf("rresp %0d at %h", rresp, address));
        if (rlast != (r_expect[k].beat == r_expect[k].len))
          fail($sformatf("rlast %0d on beat %0d of %0d", rlast, r_expect[k].beat, r_expect[k].len));
        if (rid != previous_rid && !line_boundary)
          fail($sformatf("id %h interleaved inside a line of id %h", rid, previous_rid));
        previous_rid = rid;
        line_boundary = r_expect[k].beat == r_expect[k].len || beat_address(
          r_expect[k].addr,
          r_expect[k].len,
          r_expect[k].size,
          r_expect[k].burst,
          r_expect[k].beat + 1
        ) >> 6 != address >> 6;
        r_expect[k].beat++;
        if (r_expect[k].beat > r_expect[k].len) begin
          r_expect.delete(k);
          r_bursts_done++;
        end
      end
    end

    if (rst_n && bvalid && bready) begin
      int k;
      k = -1;
      foreach (b_expect[j]) begin
        if (k < 0 && b_expect[j].id == bid) k = j;
      end
      if (k < 0) begin
        fail($sformatf("B for id %h with no burst", bid));
      end else begin
        if (bresp != (b_expect[k].error ? 2'd2 : 2'd0))
          fail($sformatf("bresp %0d for id %h", bresp, bid));
        b_expect.delete(k);
        b_done++;
      end
    end
  end

  // stimulus
  task automatic queue_read(input bit [7:0] id, input longint addr, input int len, input int size,
                            input int burst, input int qos);
    burst_t t;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.qos = qos;
    t.beat = 0;
    t.error = 0;
    ar_queue.push_back(t);
  endtask

  task automatic queue_write(input bit [7:0] id, input longint addr, input int len, input int size,
                             input int burst, input int qos);
    burst_t t;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.qos = qos;
    t.beat = 0;
    t.error = 0;
    for (int n = 0; n <= len; n++) begin
      wbeat_t w;
      longint address, aligned;
      int bytes;
      bytes   = 1 << size;
      address = beat_address(addr, len, size, burst, n);
      aligned = address & ~longint'(bytes - 1);
      w.data  = {8{$urandom}};
      w.strb  = '0;
      w.last  = (n == len);
      for (longint a = address; a < aligned + bytes; a++) begin
        if (!zero_strobes && $urandom_range(0, 7) != 0) begin
          w.strb[a%32] = 1'b1;
          shadow[a] = w.data[(a%32)*8+:8];
        end
      end
      if (is_error_line(address >> 6)) t.error = 1'b1;
      w_queue.push_back(w);
    end
    aw_queue.push_back(t);
  endtask

  task automatic random_burst(output longint addr, output int len, output int size,
                              output int burst, input longint base, input longint span);
    int kind;
    kind = $urandom_range(0, 9);
    size = $urandom_range(0, 5);
    if (kind < 2) begin
      burst = 0;
      len   = $urandom_range(0, 15);
    end else if (kind < 4) begin
      burst = 2;
      len   = (2 << $urandom_range(0, 3)) - 1;
    end else begin
      burst = 1;
      len   = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 255) : $urandom_range(0, 15);
    end
    addr = base + $urandom_range(0, int'(span) - 1);
    if (burst == 2) addr = addr & ~((longint'(1) << size) - 1);
  endtask

  task automatic wait_idle(input int limit);
    int start;
    start = int'(cycle);
    while ((ar_queue.size() > 0 || aw_queue.size() > 0 || w_queue.size() > 0 ||
            r_expect.size() > 0 || b_expect.size() > 0 || pending.size() > 0) &&
           cycle - start < limit)
      @(posedge clk);
    if (cycle - start >= limit) fail("traffic did not drain");
    repeat (4) @(posedge clk);
  endtask

  initial begin
    longint addr;
    int len, size, burst;
    longint ar_handshake, rsp_cycle;

    // reset, then hold the port closed
    repeat (5) @(posedge clk);
    if (arready || awready || wready || rvalid || bvalid || req_valid != 0)
      fail("valid or ready during reset");
    rst_n <= 1'b1;
    queue_read(8'h01, 40'h100, 0, 5, 1, 0);
    repeat (10) @(posedge clk);
    if (arready || awready || wready) fail("ready while the port is closed");
    if (requests_seen != 0) fail("request while the port is closed");
    port_open <= 1'b1;
    wait_idle(1000);

    // unloaded latency
    ar_cycle = -1;
    first_req_cycle = -1;
    first_r_cycle = -1;
    queue_read(8'h02, 40'h12340, 1, 5, 1, 0);
    wait_idle(1000);
    $display("latency: AR handshake to req_valid accepted %0d cycles", first_req_cycle - ar_cycle);
    if (first_req_cycle - ar_cycle > 2) fail("AR to request over 2 cycles");
    rsp_cycle = last_rsp_cycle;
    $display("latency: rsp_valid to first R beat %0d cycles", first_r_cycle - rsp_cycle);
    if (first_r_cycle - rsp_cycle > 2) fail("response to R beat over 2 cycles");

    // R throughput with a free-running master
    r_beats = 0;
    first_r_cycle = -1;
    latency_min = 3;
    latency_max = 8;
    for (int n = 0; n < 64; n++)
    queue_read(8'($urandom_range(0, 3)), 40'h40000 + n * 40'h100, 7, 5, 1, 0);
    wait_idle(5000);
    $display("throughput: %0d R beats in %0d cycles", r_beats, last_r_cycle - first_r_cycle + 1);
    // a small reorder buffer cannot cover the response latency, so only the larger sizes are held to it
    if (ROB_LINES >= 16 && r_beats * 100 < 95 * (last_r_cycle - first_r_cycle + 1))
      fail("R throughput under 95 percent");
    latency_min = 3;
    latency_max = 3;

    // directed bursts of every type and size
    for (int s = 0; s <= 5; s++) begin
      queue_write(8'h10, 40'h4000 + s * 40'h400 + 3, 20, s, 1, 0);
      queue_write(8'h10, 40'h6000 + s * 40'h400, 15, s, 2, 0);
      queue_write(8'h11, 40'h6000 + s * 40'h400 + 40'h20, 7, s, 0, 0);
    end
    wait_idle(20000);
    for (int s = 0; s <= 5; s++) begin
      queue_read(8'h20, 40'h4000 + s * 40'h400 + 3, 20, s, 1, 0);
      queue_read(8'h21, 40'h6000 + s * 40'h400 + 40'h20, 3, s, 2, 0);
      queue_read(8'h20, 40'h6000 + s * 40'h400, 15, s, 0, 0);
      queue_read(8'h22, 40'h4000 + s * 40'h400, 255, s, 1, 0);
    end
    wait_idle(40000);
    $display("directed bursts done: %0d R bursts, %0d B", r_bursts_done, b_done);

    // random traffic with backpressure and errors
    ready_percent = 60;
    rready_percent = 70;
    valid_percent = 80;
    latency_min = 1;
    latency_max = 30;
    error_lines = 1'b1;
    stall_banks = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < RANDOM_BURSTS / 3; n++) begin
        random_burst(addr, len, size, burst, 40'h80000 + round * 40'h10000, 40'h4000);
        queue_write(8'($urandom_range(0, 3)), addr, len, size, burst, $urandom_range(0, 3));
        random_burst(addr, len, size, burst, 40'h200000, 40'h4000);
        queue_read(8'($urandom_range(0, 3)), addr, len, size, burst, $urandom_range(0, 3));
      end
      wait_idle(200000);
      for (int n = 0; n < RANDOM_BURSTS / 3; n++) begin
        random_burst(addr, len, size, burst, 40'h80000 + round * 40'h10000, 40'h4000);
        queue_read(8'($urandom_range(0, 3)), addr, len, size, burst, $urandom_range(0, 3));
      end
      wait_idle(200000);
    end
    stall_banks = 1'b0;
    $display("random traffic done: %0d R bursts, %0d B", r_bursts_done, b_done);

    // signature from AxUSER and lines with no strobe set
    sig_from_user = 1'b1;
    zero_strobes  = 1'b1;
    queue_write(8'h30, 40'h300000, 3, 5, 1, 0);
    queue_write(8'h30, 40'h300100, 0, 2, 1, 0);
    zero_strobes = 1'b0;
    wait_idle(5000);
    queue_read(8'h31, 40'h300000, 7, 5, 1, 0);
    wait_idle(5000);
    sig_from_user = 1'b0;
    $display("signature and empty-strobe lines done");

    // reset in mid-traffic, then traffic from the first cycle after it
    for (int n = 0; n < 20; n++) begin
      random_burst(addr, len, size, burst, 40'h400000, 40'h4000);
      queue_write(8'($urandom_range(0, 3)), addr, len, size, burst, 0);
      random_burst(addr, len, size, burst, 40'h200000, 40'h4000);
      queue_read(8'($urandom_range(0, 3)), addr, len, size, burst, 0);
    end
    repeat (60) @(posedge clk);
    $display("reset with %0d R bursts, %0d B and %0d line responses outstanding", r_expect.size(),
             b_expect.size(), pending.size());
    rst_n <= 1'b0;
    @(posedge clk);
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    r_expect.delete();
    b_expect.delete();
    pending.delete();
    line_boundary = 1'b1;
    shadow.delete();
    bank_mem.delete();
    repeat (3) begin
      @(posedge clk);
      if (arready || awready || wready || rvalid || bvalid || req_valid != 0)
        fail("valid or ready during reset");
    end
    rst_n <= 1'b1;
    queue_write(8'h40, 40'h500000, 15, 5, 1, 0);
    queue_read(8'h41, 40'h200040, 15, 5, 1, 0);
    wait_idle(5000);
    queue_read(8'h40, 40'h500000, 15, 5, 1, 0);
    wait_idle(5000);
    $display("reset in mid-traffic done");

    $display("%0d cycles, %0d line requests", cycle, requests_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $error("watchdog: %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
