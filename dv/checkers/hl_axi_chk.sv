module hl_axi_chk (
    input wire clk,
    input wire rst_n,
    input wire [4*8-1:0] s_axi_awid,
    input wire [4*40-1:0] s_axi_awaddr,
    input wire [4*8-1:0] s_axi_awlen,
    input wire [4*3-1:0] s_axi_awsize,
    input wire [4*2-1:0] s_axi_awburst,
    input wire [4*1-1:0] s_axi_awlock,
    input wire [4*4-1:0] s_axi_awcache,
    input wire [4*3-1:0] s_axi_awprot,
    input wire [4*4-1:0] s_axi_awqos,
    input wire [4*4-1:0] s_axi_awregion,
    input wire [4*16-1:0] s_axi_awuser,
    input wire [4*1-1:0] s_axi_awvalid,
    input wire [4*1-1:0] s_axi_awready,
    input wire [4*256-1:0] s_axi_wdata,
    input wire [4*32-1:0] s_axi_wstrb,
    input wire [4*1-1:0] s_axi_wlast,
    input wire [4*1-1:0] s_axi_wvalid,
    input wire [4*1-1:0] s_axi_wready,
    input wire [4*8-1:0] s_axi_bid,
    input wire [4*2-1:0] s_axi_bresp,
    input wire [4*1-1:0] s_axi_bvalid,
    input wire [4*1-1:0] s_axi_bready,
    input wire [4*8-1:0] s_axi_arid,
    input wire [4*40-1:0] s_axi_araddr,
    input wire [4*8-1:0] s_axi_arlen,
    input wire [4*3-1:0] s_axi_arsize,
    input wire [4*2-1:0] s_axi_arburst,
    input wire [4*1-1:0] s_axi_arlock,
    input wire [4*4-1:0] s_axi_arcache,
    input wire [4*3-1:0] s_axi_arprot,
    input wire [4*4-1:0] s_axi_arqos,
    input wire [4*4-1:0] s_axi_arregion,
    input wire [4*16-1:0] s_axi_aruser,
    input wire [4*1-1:0] s_axi_arvalid,
    input wire [4*1-1:0] s_axi_arready,
    input wire [4*8-1:0] s_axi_rid,
    input wire [4*256-1:0] s_axi_rdata,
    input wire [4*2-1:0] s_axi_rresp,
    input wire [4*1-1:0] s_axi_rlast,
    input wire [4*1-1:0] s_axi_rvalid,
    input wire [4*1-1:0] s_axi_rready,
    input wire [2*8-1:0] m_axi_awid,
    input wire [2*40-1:0] m_axi_awaddr,
    input wire [2*8-1:0] m_axi_awlen,
    input wire [2*3-1:0] m_axi_awsize,
    input wire [2*2-1:0] m_axi_awburst,
    input wire [2*4-1:0] m_axi_awcache,
    input wire [2*3-1:0] m_axi_awprot,
    input wire [2*1-1:0] m_axi_awvalid,
    input wire [2*1-1:0] m_axi_awready,
    input wire [2*512-1:0] m_axi_wdata,
    input wire [2*64-1:0] m_axi_wstrb,
    input wire [2*1-1:0] m_axi_wuser,
    input wire [2*1-1:0] m_axi_wlast,
    input wire [2*1-1:0] m_axi_wvalid,
    input wire [2*1-1:0] m_axi_wready,
    input wire [2*8-1:0] m_axi_bid,
    input wire [2*2-1:0] m_axi_bresp,
    input wire [2*1-1:0] m_axi_bvalid,
    input wire [2*1-1:0] m_axi_bready,
    input wire [2*8-1:0] m_axi_arid,
    input wire [2*40-1:0] m_axi_araddr,
    input wire [2*8-1:0] m_axi_arlen,
    input wire [2*3-1:0] m_axi_arsize,
    input wire [2*2-1:0] m_axi_arburst,
    input wire [2*4-1:0] m_axi_arcache,
    input wire [2*3-1:0] m_axi_arprot,
    input wire [2*1-1:0] m_axi_arvalid,
    input wire [2*1-1:0] m_axi_arready,
    input wire [2*8-1:0] m_axi_rid,
    input wire [2*512-1:0] m_axi_rdata,
    input wire [2*2-1:0] m_axi_rresp,
    input wire [2*1-1:0] m_axi_rlast,
    input wire [2*1-1:0] m_axi_rvalid,
    input wire [2*1-1:0] m_axi_rready
);

  reg reset_seen;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Outputs are low from the first cycle with rst_n low. The first reset is checked from its
  // second cycle, because the state before it is unknown.
  property quiet_in_reset;
    @(posedge clk) reset_seen && !rst_n |-> s_axi_awready == 0 && s_axi_wready == 0 &&
        s_axi_bvalid == 0 && s_axi_arready == 0 && s_axi_rvalid == 0 && m_axi_awvalid == 0 &&
        m_axi_wvalid == 0 && m_axi_bready == 0 && m_axi_arvalid == 0 && m_axi_rready == 0;
  endproperty
  a_quiet_in_reset :
  assert property (quiet_in_reset)
  else $error("AXI valid or ready high in reset");

  // The previous cycle of every channel is kept in registers because one simulator
  // misjudged |=> on these wires.

  // slave port channels
  genvar s_index;
  generate
    for (s_index = 0; s_index < 4; s_index = s_index + 1) begin : g_s
      wire aw_valid = s_axi_awvalid[s_index];
      wire aw_ready = s_axi_awready[s_index];
      wire [8+40+8+3+2+1+4+3+4+4+16-1:0] aw_payload = {
        s_axi_awid[s_index*8+:8],
        s_axi_awaddr[s_index*40+:40],
        s_axi_awlen[s_index*8+:8],
        s_axi_awsize[s_index*3+:3],
        s_axi_awburst[s_index*2+:2],
        s_axi_awlock[s_index],
        s_axi_awcache[s_index*4+:4],
        s_axi_awprot[s_index*3+:3],
        s_axi_awqos[s_index*4+:4],
        s_axi_awregion[s_index*4+:4],
        s_axi_awuser[s_index*16+:16]
      };
      reg aw_waiting;
      reg [8+40+8+3+2+1+4+3+4+4+16-1:0] aw_held;

      always @(posedge clk) begin
        aw_waiting <= rst_n && aw_valid && !aw_ready;
        aw_held <= aw_payload;
      end

      a_aw_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) aw_waiting |-> aw_valid)
      else $error("s_axi AW valid dropped before ready");
      a_aw_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) aw_waiting |-> aw_payload == aw_held)
      else $error("s_axi AW payload changed while waiting");
      a_aw_valid_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(aw_valid))
      else $error("s_axi AW valid unknown");
      a_aw_ready_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(aw_ready))
      else $error("s_axi AW ready unknown");

      wire w_valid = s_axi_wvalid[s_index];
      wire w_ready = s_axi_wready[s_index];
      wire [256+32+1-1:0] w_payload = {
        s_axi_wdata[s_index*256+:256], s_axi_wstrb[s_index*32+:32], s_axi_wlast[s_index]
      };
      reg w_waiting;
      reg [256+32+1-1:0] w_held;

      always @(posedge clk) begin
        w_waiting <= rst_n && w_valid && !w_ready;
        w_held <= w_payload;
      end

      a_w_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) w_waiting |-> w_valid)
      else $error("s_axi W valid dropped before ready");
      a_w_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) w_waiting |-> w_payload == w_held)
      else $error("s_axi W payload changed while waiting");
      a_w_valid_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(w_valid))
      else $error("s_axi W valid unknown");
      a_w_ready_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(w_ready))
      else $error("s_axi W ready unknown");

      wire b_valid = s_axi_bvalid[s_index];
      wire b_ready = s_axi_bready[s_index];
      wire [8+2-1:0] b_payload = {s_axi_bid[s_index*8+:8], s_axi_bresp[s_index*2+:2]};
      reg b_waiting;
      reg [8+2-1:0] b_held;

      always @(posedge clk) begin
        b_waiting <= rst_n && b_valid && !b_ready;
        b_held <= b_payload;
      end

      a_b_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) b_waiting |-> b_valid)
      else $error("s_axi B valid dropped before ready");
      a_b_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) b_waiting |-> b_payload == b_held)
      else $error("s_axi B payload changed while waiting");
      a_b_valid_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(b_valid))
      else $error("s_axi B valid unknown");
      a_b_ready_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(b_ready))
      else $error("s_axi B ready unknown");

      wire ar_valid = s_axi_arvalid[s_index];
      wire ar_ready = s_axi_arready[s_index];
      wire [8+40+8+3+2+1+4+3+4+4+16-1:0] ar_payload = {
        s_axi_arid[s_index*8+:8],
        s_axi_araddr[s_index*40+:40],
        s_axi_arlen[s_index*8+:8],
        s_axi_arsize[s_index*3+:3],
        s_axi_arburst[s_index*2+:2],
        s_axi_arlock[s_index],
        s_axi_arcache[s_index*4+:4],
        s_axi_arprot[s_index*3+:3],
        s_axi_arqos[s_index*4+:4],
        s_axi_arregion[s_index*4+:4],
        s_axi_aruser[s_index*16+:16]
      };
      reg ar_waiting;
      reg [8+40+8+3+2+1+4+3+4+4+16-1:0] ar_held;

      always @(posedge clk) begin
        ar_waiting <= rst_n && ar_valid && !ar_ready;
        ar_held <= ar_payload;
      end

      a_ar_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) ar_waiting |-> ar_valid)
      else $error("s_axi AR valid dropped before ready");
      a_ar_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) ar_waiting |-> ar_payload == ar_held)
      else $error("s_axi AR payload changed while waiting");
      a_ar_valid_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ar_valid))
      else $error("s_axi AR valid unknown");
      a_ar_ready_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ar_ready))
      else $error("s_axi AR ready unknown");

      wire r_valid = s_axi_rvalid[s_index];
      wire r_ready = s_axi_rready[s_index];
      wire [8+256+2+1-1:0] r_payload = {
        s_axi_rid[s_index*8+:8],
        s_axi_rdata[s_index*256+:256],
        s_axi_rresp[s_index*2+:2],
        s_axi_rlast[s_index]
      };
      reg r_waiting;
      reg [8+256+2+1-1:0] r_held;

      always @(posedge clk) begin
        r_waiting <= rst_n && r_valid && !r_ready;
        r_held <= r_payload;
      end

      a_r_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) r_waiting |-> r_valid)
      else $error("s_axi R valid dropped before ready");
      a_r_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) r_waiting |-> r_payload == r_held)
      else $error("s_axi R payload changed while waiting");
      a_r_valid_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(r_valid))
      else $error("s_axi R valid unknown");
      a_r_ready_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(r_ready))
      else $error("s_axi R ready unknown");

    end
  endgenerate

  // master port channels
  genvar m_index;
  generate
    for (m_index = 0; m_index < 2; m_index = m_index + 1) begin : g_m
      wire aw_valid = m_axi_awvalid[m_index];
      wire aw_ready = m_axi_awready[m_index];
      wire [8+40+8+3+2+4+3-1:0] aw_payload = {
        m_axi_awid[m_index*8+:8],
        m_axi_awaddr[m_index*40+:40],
        m_axi_awlen[m_index*8+:8],
        m_axi_awsize[m_index*3+:3],
        m_axi_awburst[m_index*2+:2],
        m_axi_awcache[m_index*4+:4],
        m_axi_awprot[m_index*3+:3]
      };
      reg aw_waiting;
      reg [8+40+8+3+2+4+3-1:0] aw_held;

      always @(posedge clk) begin
        aw_waiting <= rst_n && aw_valid && !aw_ready;
        aw_held <= aw_payload;
      end

      a_aw_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) aw_waiting |-> aw_valid)
      else $error("m_axi AW valid dropped before ready");
      a_aw_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) aw_waiting |-> aw_payload == aw_held)
      else $error("m_axi AW payload changed while waiting");
      a_aw_valid_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(aw_valid))
      else $error("m_axi AW valid unknown");
      a_aw_ready_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(aw_ready))
      else $error("m_axi AW ready unknown");

      wire w_valid = m_axi_wvalid[m_index];
      wire w_ready = m_axi_wready[m_index];
      wire [512+64+1+1-1:0] w_payload = {
        m_axi_wdata[m_index*512+:512],
        m_axi_wstrb[m_index*64+:64],
        m_axi_wuser[m_index],
        m_axi_wlast[m_index]
      };
      reg w_waiting;
      reg [512+64+1+1-1:0] w_held;

      always @(posedge clk) begin
        w_waiting <= rst_n && w_valid && !w_ready;
        w_held <= w_payload;
      end

      a_w_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) w_waiting |-> w_valid)
      else $error("m_axi W valid dropped before ready");
      a_w_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) w_waiting |-> w_payload == w_held)
      else $error("m_axi W payload changed while waiting");
      a_w_valid_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(w_valid))
      else $error("m_axi W valid unknown");
      a_w_ready_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(w_ready))
      else $error("m_axi W ready unknown");
      a_w_user_known :
      assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> !$isunknown(
          m_axi_wuser[m_index]
      ))
      else $error("m_axi W poison flag unknown");

      wire b_valid = m_axi_bvalid[m_index];
      wire b_ready = m_axi_bready[m_index];
      wire [8+2-1:0] b_payload = {m_axi_bid[m_index*8+:8], m_axi_bresp[m_index*2+:2]};
      reg b_waiting;
      reg [8+2-1:0] b_held;

      always @(posedge clk) begin
        b_waiting <= rst_n && b_valid && !b_ready;
        b_held <= b_payload;
      end

      a_b_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) b_waiting |-> b_valid)
      else $error("m_axi B valid dropped before ready");
      a_b_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) b_waiting |-> b_payload == b_held)
      else $error("m_axi B payload changed while waiting");
      a_b_valid_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(b_valid))
      else $error("m_axi B valid unknown");
      a_b_ready_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(b_ready))
      else $error("m_axi B ready unknown");

      wire ar_valid = m_axi_arvalid[m_index];
      wire ar_ready = m_axi_arready[m_index];
      wire [8+40+8+3+2+4+3-1:0] ar_payload = {
        m_axi_arid[m_index*8+:8],
        m_axi_araddr[m_index*40+:40],
        m_axi_arlen[m_index*8+:8],
        m_axi_arsize[m_index*3+:3],
        m_axi_arburst[m_index*2+:2],
        m_axi_arcache[m_index*4+:4],
        m_axi_arprot[m_index*3+:3]
      };
      reg ar_waiting;
      reg [8+40+8+3+2+4+3-1:0] ar_held;

      always @(posedge clk) begin
        ar_waiting <= rst_n && ar_valid && !ar_ready;
        ar_held <= ar_payload;
      end

      a_ar_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) ar_waiting |-> ar_valid)
      else $error("m_axi AR valid dropped before ready");
      a_ar_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) ar_waiting |-> ar_payload == ar_held)
      else $error("m_axi AR payload changed while waiting");
      a_ar_valid_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ar_valid))
      else $error("m_axi AR valid unknown");
      a_ar_ready_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ar_ready))
      else $error("m_axi AR ready unknown");

      wire r_valid = m_axi_rvalid[m_index];
      wire r_ready = m_axi_rready[m_index];
      wire [8+512+2+1-1:0] r_payload = {
        m_axi_rid[m_index*8+:8],
        m_axi_rdata[m_index*512+:512],
        m_axi_rresp[m_index*2+:2],
        m_axi_rlast[m_index]
      };
      reg r_waiting;
      reg [8+512+2+1-1:0] r_held;

      always @(posedge clk) begin
        r_waiting <= rst_n && r_valid && !r_ready;
        r_held <= r_payload;
      end

      a_r_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) r_waiting |-> r_valid)
      else $error("m_axi R valid dropped before ready");
      a_r_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) r_waiting |-> r_payload == r_held)
      else $error("m_axi R payload changed while waiting");
      a_r_valid_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(r_valid))
      else $error("m_axi R valid unknown");
      a_r_ready_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(r_ready))
      else $error("m_axi R ready unknown");

    end
  endgenerate

endmodule

bind hl_top hl_axi_chk u_hl_axi_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .m_axi_rready(m_axi_rready)
);
