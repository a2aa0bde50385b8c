`include "hl_defs.vh"

module hl_dcmp_chk #(
    parameter TAG_W   = 4,
    parameter LATENCY = 8
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire out_valid,
    input wire [TAG_W-1:0] out_tag
);

  // fixed latency
  a_out_after_in :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else $error("no decompressor result %0d cycles after its payload", LATENCY);

  a_out_needs_in :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY))
  else $error("decompressor result without a payload %0d cycles before", LATENCY);

  a_tag_carried :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tag == $past(
      in_tag, LATENCY
  ))
  else $error("decompressor result with another tag than its payload");

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !out_valid)
  else $error("decompressor valid during reset");

endmodule
