`include "hl_defs.vh"

module hl_xbar_rsp (
    input wire clk,
    input wire rst_n,

    // bank response queue heads, bank 0 lowest
    input wire [`HL_NUM_BANKS-1:0] bank_rsp_valid,
    output wire [`HL_NUM_BANKS-1:0] bank_rsp_ready,
    input wire [`HL_NUM_BANKS*`HL_PORT_W-1:0] bank_rsp_port,
    input wire [`HL_NUM_BANKS*`HL_IDX_W-1:0] bank_rsp_index,
    input wire [`HL_NUM_BANKS*`HL_LINE_W-1:0] bank_rsp_data,
    input wire [`HL_NUM_BANKS-1:0] bank_rsp_error,

    // registered, one line per port per cycle, port 0 lowest
    output wire [`HL_NUM_PORTS-1:0] port_rsp_valid,
    output wire [`HL_NUM_PORTS*`HL_IDX_W-1:0] port_rsp_index,
    output wire [`HL_NUM_PORTS*`HL_ENTRIES-1:0] port_rsp_fill,
    output wire [`HL_NUM_PORTS*`HL_LINE_W-1:0] port_rsp_data,
    output wire [`HL_NUM_PORTS-1:0] port_rsp_error
);

  // per port, round robin over the banks whose head targets it
  reg [`HL_NUM_PORTS*`HL_NUM_BANKS-1:0] request;
  wire [`HL_NUM_PORTS*`HL_NUM_BANKS-1:0] grant;
  integer b;
  integer p;

  always @* begin
    for (p = 0; p < `HL_NUM_PORTS; p = p + 1) begin
      for (b = 0; b < `HL_NUM_BANKS; b = b + 1) begin
        request[p*`HL_NUM_BANKS+b] = bank_rsp_valid[b] &&
            (bank_rsp_port[b*`HL_PORT_W+:`HL_PORT_W] == p[`HL_PORT_W-1:0]);
      end
    end
  end

  // one grant per bank at most, since a bank head targets one port
  reg [`HL_NUM_BANKS-1:0] ready;
  integer port_index;

  always @* begin
    ready = {`HL_NUM_BANKS{1'b0}};
    for (port_index = 0; port_index < `HL_NUM_PORTS; port_index = port_index + 1) begin
      ready = ready | grant[port_index*`HL_NUM_BANKS+:`HL_NUM_BANKS];
    end
  end

  assign bank_rsp_ready = ready;

  // read entry of each head, decoded in parallel with the arbitration
  reg [`HL_NUM_BANKS*`HL_ENTRIES-1:0] bank_fill;
  integer d;
  integer e;

  always @* begin
    for (d = 0; d < `HL_NUM_BANKS; d = d + 1) begin
      for (e = 0; e < `HL_ENTRIES; e = e + 1) begin
        bank_fill[d*`HL_ENTRIES+e] = !bank_rsp_index[d*`HL_IDX_W+`HL_IDX_W-1] &&
            bank_rsp_index[d*`HL_IDX_W+:`HL_IDX_W-1] == e[`HL_IDX_W-2:0];
      end
    end
  end

  genvar port;
  generate
    for (port = 0; port < `HL_NUM_PORTS; port = port + 1) begin : g_port
      wire [`HL_NUM_BANKS-1:0] port_request = request[port*`HL_NUM_BANKS+:`HL_NUM_BANKS];
      wire [`HL_NUM_BANKS-1:0] port_grant;

      hl_arb_rr #(
          .N(`HL_NUM_BANKS)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .request(port_request),
          .advance(|port_request),
          .grant(port_grant)
      );

      assign grant[port*`HL_NUM_BANKS+:`HL_NUM_BANKS] = port_grant;

      // and-or select of the granted head
      reg [`HL_IDX_W-1:0] index_select;
      reg [`HL_ENTRIES-1:0] fill_select;
      reg [`HL_LINE_W-1:0] data_select;
      reg error_select;
      integer i;

      always @* begin
        index_select = {`HL_IDX_W{1'b0}};
        fill_select  = {`HL_ENTRIES{1'b0}};
        data_select  = {`HL_LINE_W{1'b0}};
        error_select = 1'b0;
        for (i = 0; i < `HL_NUM_BANKS; i = i + 1) begin
          index_select = index_select |
              (bank_rsp_index[i*`HL_IDX_W+:`HL_IDX_W] & {`HL_IDX_W{port_grant[i]}});
          fill_select = fill_select |
              (bank_fill[i*`HL_ENTRIES+:`HL_ENTRIES] & {`HL_ENTRIES{port_grant[i]}});
          data_select = data_select |
              (bank_rsp_data[i*`HL_LINE_W+:`HL_LINE_W] & {`HL_LINE_W{port_grant[i]}});
          error_select = error_select | (bank_rsp_error[i] & port_grant[i]);
        end
      end

      // output stage
      reg valid_reg;
      reg [`HL_IDX_W-1:0] index_reg;
      reg [`HL_ENTRIES-1:0] fill_reg;
      reg [`HL_LINE_W-1:0] data_reg;
      reg error_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
          index_reg <= {`HL_IDX_W{1'b0}};
          fill_reg  <= {`HL_ENTRIES{1'b0}};
          error_reg <= 1'b0;
        end else begin
          valid_reg <= |port_grant;
          fill_reg  <= fill_select;
          if (|port_grant) begin
            index_reg <= index_select;
            error_reg <= error_select;
          end
        end
      end

      // line data is not reset
      always @(posedge clk) begin
        if (|port_grant) data_reg <= data_select;
      end

      assign port_rsp_valid[port] = valid_reg;
      assign port_rsp_index[port*`HL_IDX_W+:`HL_IDX_W] = index_reg;
      assign port_rsp_fill[port*`HL_ENTRIES+:`HL_ENTRIES] = fill_reg;
      assign port_rsp_data[port*`HL_LINE_W+:`HL_LINE_W] = data_reg;
      assign port_rsp_error[port] = error_reg;
    end
  endgenerate

endmodule
