module hl_tb_apb (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);
  import hl_tb_pkg::*;

  realtime last_end = -1;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // call right after a rising edge, the setup phase is the cycle that follows
  task automatic transfer(input bit write, input bit [11:0] address, input bit [31:0] data,
                          input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    int waited;

    // a transfer that ended in this time step leaves one idle cycle, so that the two
    // assignments to PSEL never meet in one step, whose order one simulator does not keep
    if (last_end == $time) @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? data : 32'h0;
    pstrb <= write ? strobe : 4'h0;
    pprot <= 3'd0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 64) begin
        fail($sformatf("APB: no PREADY for %03h", address));
        break;
      end
    end while (!pready);
    read_data = prdata;
    error = pslverr;
    last_progress = cycle;
    psel <= 1'b0;
    penable <= 1'b0;
    last_end = $time;
  endtask

  // A write driven phase by phase, for an access that reset cuts short. Call each task right
  // after a rising edge; drop ends the transfer without waiting for PREADY.
  task automatic setup_write(input bit [11:0] address, input bit [31:0] data);
    if (last_end == $time) @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= address;
    pwdata <= data;
    pstrb <= 4'hf;
    pprot <= 3'd0;
  endtask

  task automatic enter_access();
    penable <= 1'b1;
  endtask

  task automatic drop();
    psel <= 1'b0;
    penable <= 1'b0;
    last_end = $time;
  endtask

  task automatic write(input bit [11:0] address, input bit [31:0] data, output bit error);
    bit [31:0] unused;
    transfer(1'b1, address, data, 4'hf, unused, error);
  endtask

  task automatic write_strobe(input bit [11:0] address, input bit [31:0] data,
                              input bit [3:0] strobe, output bit error);
    bit [31:0] unused;
    transfer(1'b1, address, data, strobe, unused, error);
  endtask

  task automatic read(input bit [11:0] address, output bit [31:0] data, output bit error);
    transfer(1'b0, address, 32'h0, 4'h0, data, error);
  endtask

endmodule
