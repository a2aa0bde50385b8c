package pf_probe_pkg;
  logic gate_enable = 1'b0;
  int gates = 0;
endpackage

module pf_gate_probe (
    input wire enable,
    input wire test_enable
);

  initial pf_probe_pkg::gates++;

  always @* pf_probe_pkg::gate_enable = enable | test_enable;

endmodule

bind hl_clock_gate pf_gate_probe u_pf_gate_probe (
    .enable(enable),
    .test_enable(test_enable)
);
