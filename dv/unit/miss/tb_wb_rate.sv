`include "hl_defs.vh"

module tb;

  localparam int LA_W = `HL_LINE_ADDR_W;
  localparam int WINDOW_START = 40;
  localparam int WINDOW = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [1:0] mem_rd_valid;
  logic [1:0] mem_rd_ready;
  logic [2*LA_W-1:0] mem_rd_line_addr;
  logic [2*`HL_MSHR_ID_W-1:0] mem_rd_mshr;
  logic [1:0] mem_rsp_valid;
  logic [`HL_MSHR_ID_W-1:0] mem_rsp_mshr;
  logic [`HL_LINE_W-1:0] mem_rsp_data;
  logic mem_rsp_error;
  logic [1:0] wbq_valid;
  logic [1:0] wbq_ready;
  logic [2*LA_W-1:0] wbq_line_addr;
  logic [1:0] vb_release;
  logic [1:0] ev_writeback;
  logic err_valid;
  logic [`HL_ERR_TYPE_W-1:0] err_type;
  logic [`HL_ADDR_W-1:0] err_addr;
  logic [7:0] awid;
  logic [39:0] awaddr;
  logic awvalid;
  logic wvalid;
  logic [511:0] wdata;
  logic wuser;
  logic [7:0] bid;
  logic bvalid;
  logic bready;
  logic [7:0] arid;
  logic [39:0] araddr;
  logic arvalid;
  logic [7:0] rid;
  logic rvalid;
  logic rready;

  hl_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .mem_rd_valid(mem_rd_valid),
      .mem_rd_ready(mem_rd_ready),
      .mem_rd_line_addr(mem_rd_line_addr),
      .mem_rd_mshr(mem_rd_mshr),
      .mem_rsp_valid(mem_rsp_valid),
      .mem_rsp_mshr(mem_rsp_mshr),
      .mem_rsp_data(mem_rsp_data),
      .mem_rsp_error(mem_rsp_error),
      .vic_alloc_valid(2'b00),
      .vic_alloc_count(6'd0),
      .vic_alloc_line_addr({2 * `HL_LINES_PER_SB * LA_W{1'b0}}),
      .vic_data_valid(2'b00),
      .vic_data({2 * `HL_LINE_W{1'b0}}),
      .vic_data_poison(2'b00),
      .vic_data_class({2{`HL_CLASS_64}}),
      .wbq_valid(wbq_valid),
      .wbq_ready(wbq_ready),
      .wbq_line_addr(wbq_line_addr),
      .wbq_data({2 * `HL_LINE_W{1'b1}}),
      .wbq_poison(2'b00),
      .vb_release(vb_release),
      .ev_writeback(ev_writeback),
      .err_valid(err_valid),
      .err_type(err_type),
      .err_addr(err_addr),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(),
      .m_axi_wuser(wuser),
      .m_axi_wlast(),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(1'b1),
      .m_axi_bid(bid),
      .m_axi_bresp(2'b00),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid(rid),
      .m_axi_rdata({`HL_LINE_W{1'b0}}),
      .m_axi_rresp(2'b00),
      .m_axi_rlast(1'b1),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready)
  );

  int cycle = 0;
  int reads = 0;
  int writes = 0;
  int errors = 0;
  int next_line[2];
  int next_read[2];
  bit [7:0] b_queue[$];
  bit [7:0] r_queue[$];
  int rsp_seen = 0;

  // every write and read line is different, so nothing waits on a hazard
  always @(negedge clk) begin
    for (int b = 0; b < 2; b++) begin
      wbq_valid[b] = rst_n;
      wbq_line_addr[b*LA_W+:LA_W] = LA_W'(32'h1000_0000 + b * 32'h100_0000 + next_line[b]);
      mem_rd_valid[b] = rst_n;
      mem_rd_line_addr[b*LA_W+:LA_W] = LA_W'(32'h2000_0000 + b * 32'h100_0000 + next_read[b]);
      mem_rd_mshr[b*6+:6] = 6'(next_read[b]);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      next_line = '{0, 0};
      next_read = '{0, 0};
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (wbq_valid[b] && wbq_ready[b]) next_line[b]++;
        if (mem_rd_valid[b] && mem_rd_ready[b]) next_read[b]++;
      end
      if (cycle >= WINDOW_START && cycle < WINDOW_START + WINDOW) begin
        if (awvalid) writes++;
        if (arvalid) reads++;
      end
      if (awvalid) b_queue.push_back(awid);
      if (arvalid) r_queue.push_back(arid);
      if (awvalid && !wvalid) begin
        errors++;
        $error("AW without W");
      end

      // answer one B and one R per cycle, three cycles late
      bvalid <= 1'b0;
      if (bvalid && !bready) bvalid <= 1'b1;
      else if (b_queue.size() > 3) begin
        bvalid <= 1'b1;
        bid <= b_queue.pop_front();
      end
      rvalid <= 1'b0;
      if (rvalid && !rready) rvalid <= 1'b1;
      else if (r_queue.size() > 3) begin
        rvalid <= 1'b1;
        rid <= r_queue.pop_front();
      end
      if (|mem_rsp_valid) rsp_seen++;
      if (mem_rsp_valid[0] && mem_rsp_valid[1]) begin
        errors++;
        $error("read data routed to both banks");
      end
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (WINDOW_START + WINDOW + 20) @(posedge clk);
    $display("wb rate: %0d reads and %0d writes in %0d cycles, %0d read responses", reads, writes,
             WINDOW, rsp_seen);
    if (reads != WINDOW || writes != WINDOW) begin
      errors++;
      $error("wb rate: below one read and one write per cycle");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
