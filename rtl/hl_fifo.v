module hl_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire [WIDTH-1:0] push_data,
    input wire pop,
    output wire [WIDTH-1:0] pop_data,
    output wire full,
    output wire empty,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam integer DEPTH_INDEX = DEPTH;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH_INDEX[COUNT_W-1:0];

  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  // a push while full is taken only together with a pop
  wire do_pop = pop && !empty;
  wire do_push = push && (!full || pop);

  // one register per entry and a flat copy for the head select
  wire [DEPTH*WIDTH-1:0] entries;

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_entry
      localparam [PTR_W-1:0] SLOT_ID = slot;
      reg [WIDTH-1:0] entry_reg;

      always @(posedge clk) begin
        if (do_push && wr_ptr_reg == SLOT_ID) entry_reg <= push_data;
      end

      assign entries[slot*WIDTH+:WIDTH] = entry_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (do_pop) rd_ptr_reg <= (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + PTR_ONE;
      if (do_push) wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + PTR_ONE;
      if (do_push && !do_pop) count_reg <= count_reg + COUNT_ONE;
      else if (do_pop && !do_push) count_reg <= count_reg - COUNT_ONE;
    end
  end

  // head select, by compare when the depth is no power of two
  reg [WIDTH-1:0] head;
  generate
    if (DEPTH == (1 << PTR_W)) begin : g_index
      always @(*) head = entries[rd_ptr_reg*WIDTH+:WIDTH];
    end else begin : g_compare
      integer index;
      always @(*) begin
        head = entries[WIDTH-1:0];
        for (index = 1; index < DEPTH; index = index + 1) begin
          if (rd_ptr_reg == index[PTR_W-1:0]) head = entries[index*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  assign pop_data = head;
  assign full = count_reg == COUNT_FULL;
  assign empty = count_reg == {COUNT_W{1'b0}};
  assign count = count_reg;

endmodule
