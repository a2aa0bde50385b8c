`include "hl_defs.vh"

module hl_pwr #(
    parameter NUM_SETS = 1024,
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
    output wire [`HL_NUM_BANKS*MACRO_COUNT_W-1:0] duel_log_macro_n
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

endmodule
