`include "hl_defs.vh"

module hl_csr_cnt #(
    parameter NUM_COUNTERS = 7,
    parameter COUNTER_SLOTS = 8,
    parameter SLOT_W = `HL_BANK_W + $clog2(COUNTER_SLOTS)
) (
    input wire clk,
    input wire rst_n,

    // counter events per bank
    input wire [`HL_NUM_BANKS*`HL_EV_W-1:0] ev_pulse,
    input wire [`HL_NUM_BANKS*`HL_HIT_MACROS_W-1:0] ev_hit_macros,

    // register writes and reads
    input wire [`HL_NUM_BANKS*COUNTER_SLOTS-1:0] write_counter,
    input wire [`HL_APB_DATA_W-1:0] write_data,
    input wire [`HL_APB_DATA_W-1:0] write_mask,
    input wire [SLOT_W-1:0] counter_slot,
    output wire [`HL_APB_DATA_W-1:0] counter_value
);

  function [31:0] apply_strobes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] byte_mask;
    begin
      apply_strobes = (old_value & ~byte_mask) | (new_value & byte_mask);
    end
  endfunction

  // event counters, inputs registered once
  reg [`HL_NUM_BANKS*`HL_EV_W-1:0] ev_pulse_reg;
  reg [`HL_NUM_BANKS*`HL_HIT_MACROS_W-1:0] ev_hit_macros_reg;
  wire [`HL_NUM_BANKS*COUNTER_SLOTS*32-1:0] counters;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_pulse_reg <= {`HL_NUM_BANKS * `HL_EV_W{1'b0}};
      ev_hit_macros_reg <= {`HL_NUM_BANKS * `HL_HIT_MACROS_W{1'b0}};
    end else begin
      ev_pulse_reg <= ev_pulse;
      ev_hit_macros_reg <= ev_hit_macros;
    end
  end

  genvar b, k;
  generate
    for (b = 0; b < `HL_NUM_BANKS; b = b + 1) begin : g_bank
      for (k = 0; k < NUM_COUNTERS; k = k + 1) begin : g_count
        reg [31:0] count_reg;
        wire [`HL_HIT_MACROS_W-1:0] increment;

        if (k < `HL_EV_W) begin : g_pulse
          assign increment = {{(`HL_HIT_MACROS_W - 1) {1'b0}}, ev_pulse_reg[b*`HL_EV_W+k]};
        end else begin : g_macros
          assign increment = ev_hit_macros_reg[b*`HL_HIT_MACROS_W+:`HL_HIT_MACROS_W];
        end

        always @(posedge clk) begin
          if (!rst_n) count_reg <= 32'd0;
          else if (write_counter[b*COUNTER_SLOTS+k])
            count_reg <= apply_strobes(count_reg, write_data, write_mask);
          else count_reg <= count_reg + {{(32 - `HL_HIT_MACROS_W) {1'b0}}, increment};
        end

        assign counters[(b*COUNTER_SLOTS+k)*32+:32] = count_reg;
      end

      // the spare slot of each bank keeps the read index a full decode
      for (k = NUM_COUNTERS; k < COUNTER_SLOTS; k = k + 1) begin : g_spare
        assign counters[(b*COUNTER_SLOTS+k)*32+:32] = 32'd0;
      end
    end
  endgenerate

  assign counter_value = counters[counter_slot*32+:32];

endmodule
