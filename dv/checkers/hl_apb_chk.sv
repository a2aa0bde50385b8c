module hl_apb_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [ 3:0] s_apb_pstrb,
    input wire [ 2:0] s_apb_pprot,
    input wire [31:0] s_apb_prdata,
    input wire        s_apb_pready,
    input wire        s_apb_pslverr,
    input wire        irq
);
  wire access = s_apb_psel && s_apb_penable;
  wire [50:0] request = {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb, s_apb_pprot};
  reg setup_reg;
  reg waiting_reg;
  reg selected_reg;
  reg [50:0] request_reg;
  reg reset_seen_reg;

  // previous cycle
  always @(posedge clk) begin
    setup_reg <= rst_n && s_apb_psel && !s_apb_penable;
    waiting_reg <= rst_n && access && !s_apb_pready;
    selected_reg <= rst_n && s_apb_psel && !(access && s_apb_pready);
    request_reg <= request;
  end

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  // low from the first cycle with rst_n low, after the first reset
  a_ready_in_reset :
  assert property (@(posedge clk) reset_seen_reg && !rst_n |-> s_apb_pready == 0)
  else $error("APB PREADY high in reset");

  a_irq_in_reset :
  assert property (@(posedge clk) reset_seen_reg && !rst_n |-> irq == 0)
  else $error("irq high in reset");

  // setup is followed by access
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup_reg |-> access)
  else $error("APB setup phase not followed by access");

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else $error("APB PENABLE without PSEL");

  // access held until ready
  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_reg |-> access)
  else $error("APB access dropped before PREADY");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) selected_reg |-> request == request_reg)
  else $error("APB request changed during a transfer");

  // no unknown control
  a_select_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_apb_psel, s_apb_penable}))
  else $error("APB PSEL or PENABLE unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> !$isunknown(
      {s_apb_pready, s_apb_pslverr}
  ))
  else $error("APB PREADY or PSLVERR unknown");

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pready && !s_apb_pwrite |-> !$isunknown(
      s_apb_prdata
  ))
  else $error("APB PRDATA unknown");

endmodule

bind hl_top hl_apb_chk u_hl_apb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb),
    .s_apb_pprot(s_apb_pprot),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq)
);
