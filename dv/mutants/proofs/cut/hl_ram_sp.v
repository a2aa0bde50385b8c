`include "hl_defs.vh"

module hl_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter WAKE_CYCLES = `HL_RAM_WAKE_CYCLES
) (
    (* keep *) input wire clk,
    (* keep *) input wire en,
    (* keep *) input wire we,
    (* keep *) input wire [$clog2(DEPTH)-1:0] addr,
    (* keep *) input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata,
    (* keep *) input wire sleep
);

  (* keep *) wire cut_hl_ram_sp = 1'b1;
  // left undriven, the proof drives it from one input of both copies
  (* keep *) wire [WIDTH-1:0] read_data;

  assign rdata = read_data;

endmodule
