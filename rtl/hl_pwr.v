`include "hl_defs.vh"

module hl_pwr #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter WAKE_CYCLES = `HL_RAM_WAKE_CYCLES,
    parameter SET_W = $clog2(NUM_SETS),
    parameter COUNT_W = 13,
    parameter MACRO_COUNT_W = 15
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] comp_mode,

    // set dueling, cycle 5 of each bank
    input wire [`HL_NUM_BANKS-1:0] duel_valid,
    input wire [`HL_NUM_BANKS*SET_W-1:0] duel_set,
    input wire [`HL_NUM_BANKS-1:0] duel_hit,
    input wire [`HL_NUM_BANKS-1:0] duel_write,
    input wire [`HL_NUM_BANKS*`HL_HIT_MACROS_W-1:0] duel_macros,
    output wire [`HL_NUM_BANKS-1:0] duel_compress,
    output wire [`HL_NUM_BANKS-1:0] duel_comp,

    // dueling decisions
    output wire [`HL_NUM_BANKS-1:0] duel_log_valid,
    output wire [`HL_NUM_BANKS-1:0] duel_log_comp,
    output wire [`HL_NUM_BANKS*COUNT_W-1:0] duel_log_miss_c,
    output wire [`HL_NUM_BANKS*COUNT_W-1:0] duel_log_miss_n,
    output wire [`HL_NUM_BANKS*COUNT_W-1:0] duel_log_hit_c,
    output wire [`HL_NUM_BANKS*COUNT_W-1:0] duel_log_hit_n,
    output wire [`HL_NUM_BANKS*MACRO_COUNT_W-1:0] duel_log_macro_c,
    output wire [`HL_NUM_BANKS*MACRO_COUNT_W-1:0] duel_log_macro_n,

    // way power change from PWR_CTRL
    input wire pwr_start,
    input wire [NUM_WAYS-1:0] pwr_ways_off,
    output wire pwr_busy,
    output wire pwr_done,

    // sweeps through the maintenance command generator
    output wire sweep_start,
    output wire sweep_clear,
    output wire [NUM_WAYS-1:0] sweep_ways,
    input wire sweep_done,
    output wire drain,
    input wire [`HL_NUM_BANKS-1:0] bank_drained,

    // way state, the same in every bank
    output wire [NUM_WAYS-1:0] way_off,
    output wire [NUM_WAYS-1:0] way_sleep,
    output wire [NUM_WAYS-1:0] ways_masked
);

  genvar b;

  // one dueling engine per bank
  generate
    for (b = 0; b < `HL_NUM_BANKS; b = b + 1) begin : g_duel
      hl_pwr_duel #(
          .NUM_SETS(NUM_SETS),
          .SET_W(SET_W),
          .COUNT_W(COUNT_W),
          .MACRO_COUNT_W(MACRO_COUNT_W)
      ) u_duel (
          .clk(clk),
          .rst_n(rst_n),
          .comp_mode(comp_mode),
          .duel_valid(duel_valid[b]),
          .duel_set(duel_set[b*SET_W+:SET_W]),
          .duel_hit(duel_hit[b]),
          .duel_write(duel_write[b]),
          .duel_macros(duel_macros[b*`HL_HIT_MACROS_W+:`HL_HIT_MACROS_W]),
          .duel_compress(duel_compress[b]),
          .duel_comp(duel_comp[b]),
          .duel_log_valid(duel_log_valid[b]),
          .duel_log_comp(duel_log_comp[b]),
          .duel_log_miss_c(duel_log_miss_c[b*COUNT_W+:COUNT_W]),
          .duel_log_miss_n(duel_log_miss_n[b*COUNT_W+:COUNT_W]),
          .duel_log_hit_c(duel_log_hit_c[b*COUNT_W+:COUNT_W]),
          .duel_log_hit_n(duel_log_hit_n[b*COUNT_W+:COUNT_W]),
          .duel_log_macro_c(duel_log_macro_c[b*MACRO_COUNT_W+:MACRO_COUNT_W]),
          .duel_log_macro_n(duel_log_macro_n[b*MACRO_COUNT_W+:MACRO_COUNT_W])
      );
    end
  endgenerate

  // way power sequencer
  hl_pwr_ways #(
      .NUM_WAYS(NUM_WAYS),
      .NUM_BANKS(`HL_NUM_BANKS),
      .WAKE_CYCLES(WAKE_CYCLES)
  ) u_ways (
      .clk(clk),
      .rst_n(rst_n),
      .pwr_start(pwr_start),
      .pwr_ways_off(pwr_ways_off),
      .pwr_busy(pwr_busy),
      .pwr_done(pwr_done),
      .sweep_start(sweep_start),
      .sweep_clear(sweep_clear),
      .sweep_ways(sweep_ways),
      .sweep_done(sweep_done),
      .drain(drain),
      .bank_drained(bank_drained),
      .way_off(way_off),
      .way_sleep(way_sleep),
      .ways_masked(ways_masked)
  );

endmodule
