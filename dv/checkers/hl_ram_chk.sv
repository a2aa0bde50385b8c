module hl_ram_chk #(
    parameter WAKE_CYCLES = 16
) (
    input wire clk,
    input wire sleep,
    input wire read,
    input wire write
);

  // cycles since the sleep pin fell, held at WAKE_CYCLES once awake; the pin is unknown only
  // before the power unit leaves reset
  int awake_cycles = WAKE_CYCLES;

  always @(posedge clk) begin
    if (sleep) awake_cycles <= 0;
    else if (awake_cycles < WAKE_CYCLES) awake_cycles <= awake_cycles + 1;
  end

  wire waking = !sleep && awake_cycles < WAKE_CYCLES;

  a_wake_write :
  assert property (@(posedge clk) $isunknown(sleep) || !(waking && write))
  else $error("RAM written during its wake-up time");

  a_sleep_write :
  assert property (@(posedge clk) $isunknown(sleep) || !(sleep && write))
  else $error("RAM written while asleep");

  a_wake_read :
  assert property (@(posedge clk) $isunknown(sleep) || !(waking && read))
  else $error("RAM read during its wake-up time");

endmodule

bind hl_ram_sp hl_ram_chk #(
    .WAKE_CYCLES(WAKE_CYCLES)
) u_hl_ram_chk (
    .clk  (clk),
    .sleep(sleep),
    .read (en && !we),
    .write(en && we)
);

bind hl_ram_1r1w hl_ram_chk #(
    .WAKE_CYCLES(WAKE_CYCLES)
) u_hl_ram_chk (
    .clk  (clk),
    .sleep(sleep),
    .read (rd_en),
    .write(wr_en)
);
