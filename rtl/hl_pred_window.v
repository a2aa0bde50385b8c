module hl_pred_window #(
    parameter SLOTS   = 128,
    parameter SLOT_W  = 7,
    parameter COUNT_W = 7,
    parameter GROUPS  = 8
) (
    input wire [SLOTS*COUNT_W-1:0] counts,
    input wire [SLOT_W-1:0] now,
    input wire [SLOT_W-1:0] age,
    input wire [COUNT_W-1:0] limit,
    output reg [SLOTS-1:0] window,
    output reg [GROUPS-1:0] group_ok
);

  localparam GROUP_SLOTS = SLOTS / GROUPS;
  localparam [SLOT_W-1:0] SLOT_ONE = 1;

  // a slot is in the window when it lies fewer than age + 1 slots behind now
  reg [SLOT_W-1:0] distance;
  reg [SLOTS-1:0] ok;
  integer j;
  always @* begin
    distance = {SLOT_W{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      distance  = now - SLOT_ONE - j[SLOT_W-1:0];
      window[j] = distance <= age;
      ok[j]     = !window[j] || counts[j*COUNT_W+:COUNT_W] <= limit;
    end
  end

  integer g;
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_ok[g] = &ok[g*GROUP_SLOTS+:GROUP_SLOTS];
    end
  end

endmodule
