module hl_arb_rr #(
    parameter N = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] request,
    input wire advance,
    output wire [N-1:0] grant
);

  localparam [N-1:0] ONE = 1;

  reg  [N-1:0] mask_reg;
  reg  [N-1:0] mask_next;

  // requesters above the last grant first, then from the bottom
  wire [N-1:0] masked_request = request & mask_reg;
  wire [N-1:0] masked_grant = masked_request & (~masked_request + ONE);
  wire [N-1:0] plain_grant = request & (~request + ONE);

  assign grant = (|masked_request) ? masked_grant : plain_grant;

  integer index;
  always @(*) begin
    mask_next[0] = 1'b0;
    for (index = 1; index < N; index = index + 1)
    mask_next[index] = mask_next[index-1] | grant[index-1];
  end

  always @(posedge clk) begin
    if (!rst_n) mask_reg <= {N{1'b1}};
    else if (advance && (|request)) mask_reg <= mask_next;
  end

endmodule
