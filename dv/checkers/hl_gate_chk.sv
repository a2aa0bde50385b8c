`include "hl_defs.vh"

// verilator lint_off DECLFILENAME
package hl_gate_pkg;

  localparam int KINDS = 3;
  localparam int KIND_CMP = 0;
  localparam int KIND_DCMP = 1;
  localparam int KIND_PRED = 2;

  longint unsigned unit_cycles[KINDS];
  longint unsigned stopped_cycles[KINDS];
  int unit_count[KINDS];
  bit reported = 1'b0;

  function automatic void report();
    string text;
    if (reported) return;
    reported = 1'b1;
    text = "MEASURE clock_gated_fraction";
    foreach (unit_count[kind]) begin
      text = {
        text,
        $sformatf(
            " %s %0.3f (%0d of %0d unit cycles)",
            kind == KIND_CMP ? "cmp" : kind == KIND_DCMP ? "dcmp" : "pred",
            unit_cycles[kind] == 0 ? 0.0 : real'(stopped_cycles[kind]) / real'(unit_cycles[kind]),
            stopped_cycles[kind],
            unit_cycles[kind]
        )
      };
    end
    $display("%s", text);
  endfunction

endpackage
// verilator lint_on DECLFILENAME

module hl_gate_chk #(
    parameter KIND = 0
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic gated_clk
);

  longint unsigned active_edges = 0;
  longint unsigned gated_edges = 0;

  initial hl_gate_pkg::unit_count[KIND]++;

  always @(posedge clk) begin
    if (active !== 1'b0) active_edges++;
    if (rst_n === 1'b1) begin
      hl_gate_pkg::unit_cycles[KIND]++;
      if (active === 1'b0) hl_gate_pkg::stopped_cycles[KIND]++;
    end
  end

  always @(posedge gated_clk) gated_edges++;

  // every cycle with the enable set, and no other, reaches the unit as a clock edge
  final begin
    if (gated_edges != active_edges)
      $error("%m: %0d gated clock edges for %0d active cycles", gated_edges, active_edges);
    hl_gate_pkg::report();
  end

endmodule

bind hl_cmp hl_gate_chk #(
    .KIND(hl_gate_pkg::KIND_CMP)
) u_gate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .active(active),
    .gated_clk(gated_clk)
);

bind hl_dcmp hl_gate_chk #(
    .KIND(hl_gate_pkg::KIND_DCMP)
) u_gate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .active(active),
    .gated_clk(gated_clk)
);

bind hl_pred hl_gate_chk #(
    .KIND(hl_gate_pkg::KIND_PRED)
) u_gate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .active(active),
    .gated_clk(gated_clk)
);
