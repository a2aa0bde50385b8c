`include "hl_defs.vh"

module hl_cmp_chk #(
    parameter TAG_W   = 4,
    parameter LATENCY = 6
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire in_ready,
    input wire [`HL_LINE_W-1:0] in_line,
    input wire in_zero_en,
    input wire [TAG_W-1:0] in_tag,
    input wire out_valid,
    input wire [`HL_CLASS_W-1:0] out_class,
    input wire [2*`HL_MACRO_DATA_W-1:0] out_payload,
    input wire [TAG_W-1:0] out_tag
);

  wire accept = in_valid && in_ready;
  wire zero_line = in_zero_en && in_line == {`HL_LINE_W{1'b0}};

  // accept rate
  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !in_ready)
  else $error("compressor ready in the cycle after an accept");

  // fixed latency
  a_out_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##LATENCY out_valid)
  else $error("no compressor result %0d cycles after an accept", LATENCY);

  a_out_needs_accept :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(accept, LATENCY))
  else $error("compressor result without an accept %0d cycles before", LATENCY);

  a_tag_carried :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tag == $past(
      in_tag, LATENCY
  ))
  else $error("compressor result with another tag than its line");

  // classes
  a_zero_class :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      (out_class == `HL_CLASS_NONE) == $past(
      zero_line, LATENCY
  ))
  else $error("zero line class disagrees with the line and zero detection");

  a_small_payload :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_class == `HL_CLASS_16 |->
      out_payload[2*`HL_MACRO_DATA_W-1:`HL_MACRO_DATA_W] == {`HL_MACRO_DATA_W{1'b0}})
  else $error("16 B payload with bits set above bit 127");

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !in_ready && !out_valid)
  else $error("compressor ready or valid during reset");

endmodule
