`include "hl_defs.vh"

module hl_mshr_tgt #(
    parameter NUM_MSHRS = 32,
    parameter NUM_TARGETS = 64,
    parameter MSHR_W = 5,
    parameter TGT_CNT_W = 7
) (
    input wire clk,
    input wire rst_n,

    // new read target
    input wire add_valid,
    input wire [MSHR_W-1:0] add_owner,
    input wire [`HL_PORT_W-1:0] add_port,
    input wire [`HL_IDX_W-1:0] add_index,

    // targets of the draining entry
    input wire serve_enable,
    input wire [MSHR_W-1:0] serve_owner,
    input wire serve_ready,
    output wire serve_valid,
    output wire [`HL_PORT_W-1:0] serve_port,
    output wire [`HL_IDX_W-1:0] serve_index,
    output wire [TGT_CNT_W-1:0] owner_count,

    output wire [TGT_CNT_W-1:0] free_count
);

  localparam SLOT_W = (NUM_TARGETS > 1) ? $clog2(NUM_TARGETS) : 1;
  localparam [TGT_CNT_W-1:0] TARGET_COUNT = NUM_TARGETS[TGT_CNT_W-1:0];

  integer k;

  reg [NUM_TARGETS-1:0] valid_reg;
  reg [MSHR_W-1:0] owner_reg[0:NUM_TARGETS-1];
  reg [`HL_PORT_W-1:0] port_reg[0:NUM_TARGETS-1];
  reg [`HL_IDX_W-1:0] index_reg[0:NUM_TARGETS-1];
  reg [TGT_CNT_W-1:0] count_reg[0:NUM_MSHRS-1];
  reg [TGT_CNT_W-1:0] free_reg;

  // slot selection
  reg [NUM_TARGETS-1:0] owned;
  reg [SLOT_W-1:0] serve_slot;
  reg [SLOT_W-1:0] add_slot;

  always @* begin
    owned = {NUM_TARGETS{1'b0}};
    serve_slot = {SLOT_W{1'b0}};
    add_slot = {SLOT_W{1'b0}};
    for (k = NUM_TARGETS - 1; k >= 0; k = k - 1) begin
      owned[k] = valid_reg[k] && (owner_reg[k] == serve_owner);
      if (owned[k]) serve_slot = k[SLOT_W-1:0];
      if (!valid_reg[k]) add_slot = k[SLOT_W-1:0];
    end
  end

  wire serve_fire = serve_valid && serve_ready;

  assign serve_valid = serve_enable && |owned;
  assign serve_port  = port_reg[serve_slot];
  assign serve_index = index_reg[serve_slot];
  assign owner_count = count_reg[serve_owner];
  assign free_count  = free_reg;

  // slots and counts
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NUM_TARGETS{1'b0}};
      free_reg  <= TARGET_COUNT;
      for (k = 0; k < NUM_MSHRS; k = k + 1) count_reg[k] <= {TGT_CNT_W{1'b0}};
    end else begin
      if (serve_fire) valid_reg[serve_slot] <= 1'b0;
      if (add_valid) valid_reg[add_slot] <= 1'b1;

      for (k = 0; k < NUM_MSHRS; k = k + 1) begin
        if (add_valid && add_owner == k[MSHR_W-1:0] && !(serve_fire && serve_owner == k[MSHR_W-1:0]))
          count_reg[k] <= count_reg[k] + 1'b1;
        else if (!(add_valid && add_owner == k[MSHR_W-1:0]) && serve_fire && serve_owner == k[MSHR_W-1:0])
          count_reg[k] <= count_reg[k] - 1'b1;
      end

      if (add_valid && !serve_fire) free_reg <= free_reg - 1'b1;
      else if (!add_valid && serve_fire) free_reg <= free_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (add_valid) begin
      owner_reg[add_slot] <= add_owner;
      port_reg[add_slot]  <= add_port;
      index_reg[add_slot] <= add_index;
    end
  end

endmodule
