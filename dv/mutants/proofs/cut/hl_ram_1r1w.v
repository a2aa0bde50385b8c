`include "hl_defs.vh"

module hl_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter WAKE_CYCLES = `HL_RAM_WAKE_CYCLES
) (
    (* keep *) input wire clk,
    (* keep *) input wire rd_en,
    (* keep *) input wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data,
    (* keep *) input wire wr_en,
    (* keep *) input wire [$clog2(DEPTH)-1:0] wr_addr,
    (* keep *) input wire [WIDTH-1:0] wr_data,
    (* keep *) input wire sleep
);

  (* keep *) wire cut_hl_ram_1r1w = 1'b1;
  // left undriven, the proof drives it from one input of both copies
  (* keep *) wire [WIDTH-1:0] read_data;

  assign rd_data = read_data;

endmodule
