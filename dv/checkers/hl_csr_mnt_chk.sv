`include "hl_defs.vh"

module hl_csr_mnt_chk #(
    parameter SET_W = 10,
    parameter WAY_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire cmd_start,
    input wire cmd_range,
    input wire [`HL_NUM_BANKS-1:0] cmd_banks,
    input wire cmd_busy,
    input wire cmd_done,
    input wire passed_all,
    input wire range_reg,
    input wire [`HL_NUM_BANKS-1:0] outstanding_zero,
    input wire [`HL_NUM_BANKS-1:0] mnt_valid,
    input wire [`HL_NUM_BANKS-1:0] mnt_ready,
    input wire [`HL_NUM_BANKS*2-1:0] mnt_op,
    input wire [`HL_NUM_BANKS-1:0] mnt_clear,
    input wire [`HL_NUM_BANKS*`HL_LINE_ADDR_W-1:0] mnt_line_addr,
    input wire [`HL_NUM_BANKS*SET_W-1:0] mnt_set,
    input wire [`HL_NUM_BANKS*WAY_W-1:0] mnt_way,
    input wire [`HL_NUM_BANKS-1:0] mnt_passed
);
  localparam NUM_BANKS = `HL_NUM_BANKS;
  localparam SB_W = `HL_LINE_ADDR_W - 2;

  function automatic [1:0] bank_of(input [SB_W-1:0] superblock);
    bank_of = 2'b00;
    for (int field = 0; field < SB_W / 2; field++) bank_of ^= superblock[2*field+:2];
  endfunction

  // banks of the running set and way command
  reg [NUM_BANKS-1:0] banks_reg;
  always @(posedge clk) begin
    if (!rst_n) banks_reg <= '0;
    else if (cmd_start && !cmd_busy) banks_reg <= cmd_range ? '0 : cmd_banks;
  end

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_start |-> !cmd_busy)
  else $error("maintenance command started while one runs");

  a_done_after_passed :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> passed_all)
  else $error("command completed with operations outstanding");

  a_idle_silent :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_busy |-> mnt_valid == '0)
  else $error("maintenance operation offered with no command running");

  generate
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      wire [`HL_LINE_ADDR_W-1:0] line_addr = mnt_line_addr[b*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W];
      wire [SET_W+WAY_W+2:0] payload = {
        mnt_op[b*2+:2], mnt_clear[b], mnt_set[b*SET_W+:SET_W], mnt_way[b*WAY_W+:WAY_W]
      };

      a_range_bank :
      assert property (@(posedge clk) disable iff (!rst_n) mnt_valid[b] && range_reg |-> bank_of(
          line_addr[`HL_LINE_ADDR_W-1:2]
      ) == b && line_addr[1:0] == 2'b00)
      else $error("range operation offered to bank %0d, not the bank of its superblock", b);

      a_scope_bank :
      assert property (@(posedge clk) disable iff (!rst_n) mnt_valid[b] && !range_reg |-> banks_reg[b])
      else $error("set and way operation offered to bank %0d outside BANKS", b);

      // previous offer, kept by hand to avoid sampled-value functions on
      // the concatenations
      reg held_reg;
      reg [`HL_LINE_ADDR_W-1:0] line_addr_reg;
      reg [SET_W+WAY_W+2:0] payload_reg;
      always @(posedge clk) begin
        held_reg <= rst_n && mnt_valid[b] && !mnt_ready[b];
        line_addr_reg <= line_addr;
        payload_reg <= payload;
      end

      a_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_reg |-> mnt_valid[b] && line_addr == line_addr_reg && payload == payload_reg)
      else $error("maintenance operation to bank %0d changed before its handshake", b);

      a_passed_outstanding :
      assert property (@(posedge clk) disable iff (!rst_n) mnt_passed[b] |-> !outstanding_zero[b])
      else $error("mnt_passed from bank %0d with no operation outstanding", b);
    end
  endgenerate

endmodule

bind hl_csr_mnt hl_csr_mnt_chk #(
    .SET_W(SET_W),
    .WAY_W(WAY_W)
) u_hl_csr_mnt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_start(cmd_start),
    .cmd_range(cmd_range),
    .cmd_banks(cmd_banks),
    .cmd_busy(cmd_busy),
    .cmd_done(cmd_done),
    .passed_all(passed_all),
    .range_reg(range_reg),
    .outstanding_zero(outstanding_zero),
    .mnt_valid(mnt_valid),
    .mnt_ready(mnt_ready),
    .mnt_op(mnt_op),
    .mnt_clear(mnt_clear),
    .mnt_line_addr(mnt_line_addr),
    .mnt_set(mnt_set),
    .mnt_way(mnt_way),
    .mnt_passed(mnt_passed)
);
