`include "hl_defs.vh"

module hl_cov_top #(
    parameter PORTS = 4,
    parameter RACE_WINDOW = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [PORTS-1:0] s_axi_arvalid,
    input logic [PORTS-1:0] s_axi_arready,
    input logic [PORTS*2-1:0] s_axi_arburst,
    input logic [PORTS*3-1:0] s_axi_arsize,
    input logic [PORTS-1:0] s_axi_awvalid,
    input logic [PORTS-1:0] s_axi_awready,
    input logic [PORTS*2-1:0] s_axi_awburst,
    input logic [PORTS*3-1:0] s_axi_awsize,
    input logic [PORTS-1:0] s_axi_rvalid,
    input logic [PORTS-1:0] s_axi_rready,
    input logic [PORTS*2-1:0] s_axi_rresp,
    input logic [PORTS-1:0] s_axi_bvalid,
    input logic [PORTS-1:0] s_axi_bready,
    input logic [PORTS*2-1:0] s_axi_bresp,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic s_apb_pready,
    input logic [`HL_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`HL_APB_DATA_W-1:0] s_apb_pwdata
);

  localparam logic [`HL_APB_ADDR_W-1:0] PART_MASK_FIRST = 'h020;
  localparam logic [`HL_APB_ADDR_W-1:0] PART_MASK_LAST = 'h02c;
  localparam logic [`HL_APB_ADDR_W-1:0] MNT_CTRL = 'h080;
  localparam logic [`HL_APB_ADDR_W-1:0] PWR_CTRL = 'h0a0;
  localparam int START_BIT = 31;
  localparam int RANGE_BIT = 2;

  covergroup cg_burst with function sample (logic write, logic [1:0] burst, logic [2:0] size);
    cp_write: coverpoint write {bins read = {0}; bins write = {1};}
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_size: coverpoint size {bins size[] = {[0 : 5]};}
    x_burst_size: cross cp_write, cp_burst, cp_size;
  endgroup

  covergroup cg_response with function sample (logic write, logic [1:0] resp);
    cp_write: coverpoint write {bins read = {0}; bins write = {1};}
    cp_resp: coverpoint resp {bins okay = {`HL_RESP_OKAY}; bins slverr = {`HL_RESP_SLVERR};}
    x_write_resp: cross cp_write, cp_resp;
  endgroup

  cg_burst u_burst = new();
  cg_response u_response = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (s_axi_arvalid[p] && s_axi_arready[p])
          u_burst.sample(1'b0, s_axi_arburst[p*2+:2], s_axi_arsize[p*3+:3]);
        if (s_axi_awvalid[p] && s_axi_awready[p])
          u_burst.sample(1'b1, s_axi_awburst[p*2+:2], s_axi_awsize[p*3+:3]);
        if (s_axi_rvalid[p] && s_axi_rready[p]) u_response.sample(1'b0, s_axi_rresp[p*2+:2]);
        if (s_axi_bvalid[p] && s_axi_bready[p]) u_response.sample(1'b1, s_axi_bresp[p*2+:2]);
      end
    end
  end

  // register writes around maintenance and power commands
  logic apb_write;
  logic range_start;
  logic power_start;
  logic mask_write;
  int   range_age;
  int   power_age;

  assign apb_write = rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite;
  assign range_start = apb_write && s_apb_paddr == MNT_CTRL && s_apb_pwdata[START_BIT]
      && s_apb_pwdata[RANGE_BIT];
  assign power_start = apb_write && s_apb_paddr == PWR_CTRL && s_apb_pwdata[START_BIT];
  assign mask_write = apb_write && s_apb_paddr >= PART_MASK_FIRST && s_apb_paddr <= PART_MASK_LAST;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      range_age <= RACE_WINDOW;
      power_age <= RACE_WINDOW;
    end else begin
      range_age <= range_start ? 0 : (range_age < RACE_WINDOW ? range_age + 1 : range_age);
      power_age <= power_start ? 0 : (power_age < RACE_WINDOW ? power_age + 1 : power_age);
    end
  end

  covergroup cg_commands;
    cp_range_mask: coverpoint range_age iff (mask_write) {
      bins within_8 = {[0 : 7]}; bins within_64 = {[8 : RACE_WINDOW - 1]};
    }
    cp_power_mask: coverpoint power_age iff (mask_write) {bins within_64 = {[0 : RACE_WINDOW - 1]};}
  endgroup

  cg_commands u_commands = new();

  // Sampled from a process on the clock, because an event-sampled covergroup in Verilator saw
  // continuous assignments and registers of different cycles.
  always @(posedge clk) begin
    u_commands.sample();
  end

endmodule

bind hl_top hl_cov_top u_hl_cov_top (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_bresp(s_axi_bresp),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_pready(s_apb_pready),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata)
);
