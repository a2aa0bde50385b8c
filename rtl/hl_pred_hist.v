module hl_pred_hist #(
    parameter ENTRIES = 64,
    parameter ENTRY_W = 38,
    parameter TAG_W   = 16,
    parameter SIG_W   = 11,
    parameter AGE_W   = 7,
    parameter SIZE_W  = 3
) (
    input wire [ENTRIES*ENTRY_W-1:0] row,
    input wire access,
    input wire [ENTRIES-1:0] hit,
    input wire [ENTRIES-1:0] shift,
    input wire [TAG_W-1:0] tag,
    input wire [SIG_W-1:0] sig,
    input wire [SIZE_W-1:0] size,
    output reg [ENTRIES*ENTRY_W-1:0] new_row
);

  localparam TAG_LSB = 1;
  localparam SIG_LSB = TAG_LSB + TAG_W;
  localparam AGE_LSB = SIG_LSB + SIG_W;
  localparam SIZE_LSB = AGE_LSB + AGE_W;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] AGE_ONE = 1;

  reg [ENTRY_W-1:0] entry;
  integer i;
  always @* begin
    new_row = row;
    entry   = {ENTRY_W{1'b0}};

    // access: the line moves to the front and every other valid entry ages
    if (access) begin
      for (i = 1; i < ENTRIES; i = i + 1) begin
        entry = shift[i] ? row[(i-1)*ENTRY_W+:ENTRY_W] : row[i*ENTRY_W+:ENTRY_W];
        if (entry[0] && entry[AGE_LSB+:AGE_W] != AGE_MAX) begin
          entry[AGE_LSB+:AGE_W] = entry[AGE_LSB+:AGE_W] + AGE_ONE;
        end
        new_row[i*ENTRY_W+:ENTRY_W] = entry;
      end
      new_row[0+:ENTRY_W] = {size, {AGE_W{1'b0}}, sig, tag, 1'b1};

      // fill: the size of the line's entry only
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (hit[i]) new_row[i*ENTRY_W+SIZE_LSB+:SIZE_W] = size;
      end
    end
  end

endmodule
