`timescale 1ns / 1ps

module hl_gate_reset_tb;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unknown_count = 0;
  int active_count = 0;

  wire irq;
  logic [4*8-1:0] s_axi_awid = '0;
  logic [4*40-1:0] s_axi_awaddr = '0;
  logic [4*8-1:0] s_axi_awlen = '0;
  logic [4*3-1:0] s_axi_awsize = '0;
  logic [4*2-1:0] s_axi_awburst = '0;
  logic [4*1-1:0] s_axi_awlock = '0;
  logic [4*4-1:0] s_axi_awcache = '0;
  logic [4*3-1:0] s_axi_awprot = '0;
  logic [4*4-1:0] s_axi_awqos = '0;
  logic [4*4-1:0] s_axi_awregion = '0;
  logic [4*16-1:0] s_axi_awuser = '0;
  logic [4*1-1:0] s_axi_awvalid = '0;
  wire [4*1-1:0] s_axi_awready;
  logic [4*256-1:0] s_axi_wdata = '0;
  logic [4*32-1:0] s_axi_wstrb = '0;
  logic [4*1-1:0] s_axi_wlast = '0;
  logic [4*1-1:0] s_axi_wvalid = '0;
  wire [4*1-1:0] s_axi_wready;
  wire [4*8-1:0] s_axi_bid;
  wire [4*2-1:0] s_axi_bresp;
  wire [4*1-1:0] s_axi_bvalid;
  logic [4*1-1:0] s_axi_bready = '0;
  logic [4*8-1:0] s_axi_arid = '0;
  logic [4*40-1:0] s_axi_araddr = '0;
  logic [4*8-1:0] s_axi_arlen = '0;
  logic [4*3-1:0] s_axi_arsize = '0;
  logic [4*2-1:0] s_axi_arburst = '0;
  logic [4*1-1:0] s_axi_arlock = '0;
  logic [4*4-1:0] s_axi_arcache = '0;
  logic [4*3-1:0] s_axi_arprot = '0;
  logic [4*4-1:0] s_axi_arqos = '0;
  logic [4*4-1:0] s_axi_arregion = '0;
  logic [4*16-1:0] s_axi_aruser = '0;
  logic [4*1-1:0] s_axi_arvalid = '0;
  wire [4*1-1:0] s_axi_arready;
  wire [4*8-1:0] s_axi_rid;
  wire [4*256-1:0] s_axi_rdata;
  wire [4*2-1:0] s_axi_rresp;
  wire [4*1-1:0] s_axi_rlast;
  wire [4*1-1:0] s_axi_rvalid;
  logic [4*1-1:0] s_axi_rready = '0;
  wire [2*8-1:0] m_axi_awid;
  wire [2*40-1:0] m_axi_awaddr;
  wire [2*8-1:0] m_axi_awlen;
  wire [2*3-1:0] m_axi_awsize;
  wire [2*2-1:0] m_axi_awburst;
  wire [2*4-1:0] m_axi_awcache;
  wire [2*3-1:0] m_axi_awprot;
  wire [2*1-1:0] m_axi_awvalid;
  logic [2*1-1:0] m_axi_awready = '0;
  wire [2*512-1:0] m_axi_wdata;
  wire [2*64-1:0] m_axi_wstrb;
  wire [2*1-1:0] m_axi_wuser;
  wire [2*1-1:0] m_axi_wlast;
  wire [2*1-1:0] m_axi_wvalid;
  logic [2*1-1:0] m_axi_wready = '0;
  logic [2*8-1:0] m_axi_bid = '0;
  logic [2*2-1:0] m_axi_bresp = '0;
  logic [2*1-1:0] m_axi_bvalid = '0;
  wire [2*1-1:0] m_axi_bready;
  wire [2*8-1:0] m_axi_arid;
  wire [2*40-1:0] m_axi_araddr;
  wire [2*8-1:0] m_axi_arlen;
  wire [2*3-1:0] m_axi_arsize;
  wire [2*2-1:0] m_axi_arburst;
  wire [2*4-1:0] m_axi_arcache;
  wire [2*3-1:0] m_axi_arprot;
  wire [2*1-1:0] m_axi_arvalid;
  logic [2*1-1:0] m_axi_arready = '0;
  logic [2*8-1:0] m_axi_rid = '0;
  logic [2*512-1:0] m_axi_rdata = '0;
  logic [2*2-1:0] m_axi_rresp = '0;
  logic [2*1-1:0] m_axi_rlast = '0;
  logic [2*1-1:0] m_axi_rvalid = '0;
  wire [2*1-1:0] m_axi_rready;
  logic s_apb_psel = '0;
  logic s_apb_penable = '0;
  logic s_apb_pwrite = '0;
  logic [11:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [3:0] s_apb_pstrb = '0;
  logic [2:0] s_apb_pprot = '0;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  always #1 clk = ~clk;

  hl_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .irq(irq),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  task automatic check_known(input string name, input logic reduced);
    if ($isunknown(reduced)) begin
      if (unknown_count < 20) $display("UNKNOWN %s at %0t", name, $time);
      unknown_count++;
    end
  endtask

  task automatic check_low(input string name, input logic reduced);
    if (reduced !== 1'b0) begin
      if (active_count < 20) $display("ACTIVE %s = %b in reset at %0t", name, reduced, $realtime);
      active_count++;
    end
  endtask

  // gated with rst_n, so they must be low before the registers leave x
  task automatic check_idle();
    check_low("irq", |irq);
    check_low("s_axi_awready", |s_axi_awready);
    check_low("s_axi_wready", |s_axi_wready);
    check_low("s_axi_bvalid", |s_axi_bvalid);
    check_low("s_axi_arready", |s_axi_arready);
    check_low("s_axi_rvalid", |s_axi_rvalid);
    check_low("m_axi_awvalid", |m_axi_awvalid);
    check_low("m_axi_wvalid", |m_axi_wvalid);
    check_low("m_axi_bready", |m_axi_bready);
    check_low("m_axi_arvalid", |m_axi_arvalid);
    check_low("m_axi_rready", |m_axi_rready);
    check_low("s_apb_pready", |s_apb_pready);
  endtask

  task automatic check_controls();
    check_known("irq", ^irq);
    check_known("s_axi_awready", ^s_axi_awready);
    check_known("s_axi_wready", ^s_axi_wready);
    check_known("s_axi_bresp", ^s_axi_bresp);
    check_known("s_axi_bvalid", ^s_axi_bvalid);
    check_known("s_axi_arready", ^s_axi_arready);
    check_known("s_axi_rresp", ^s_axi_rresp);
    check_known("s_axi_rlast", ^s_axi_rlast);
    check_known("s_axi_rvalid", ^s_axi_rvalid);
    check_known("m_axi_awvalid", ^m_axi_awvalid);
    check_known("m_axi_wlast", ^m_axi_wlast);
    check_known("m_axi_wvalid", ^m_axi_wvalid);
    check_known("m_axi_bready", ^m_axi_bready);
    check_known("m_axi_arvalid", ^m_axi_arvalid);
    check_known("m_axi_rready", ^m_axi_rready);
    check_known("s_apb_pready", ^s_apb_pready);
    check_known("s_apb_pslverr", ^s_apb_pslverr);
  endtask

  // every input idle, registers from x, outputs sampled before each rising edge
  initial begin
    #0.5;
    check_idle();
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_idle();
    end
    check_controls();
    rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_controls();
    end
    if (unknown_count == 0 && active_count == 0) begin
      $display("TEST PASSED");
    end else begin
      if (unknown_count != 0) $error("%0d unknown control outputs", unknown_count);
      if (active_count != 0) $error("%0d valid or ready outputs not low in reset", active_count);
    end
    $finish;
  end

endmodule
