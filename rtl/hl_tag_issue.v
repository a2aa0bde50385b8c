`include "hl_defs.vh"

module hl_tag_issue #(
    parameter WIDTH = 64,
    parameter INDEX_LO = 32,
    parameter DEPTH = 4,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    // cycle-5 operations, a ahead of b
    input wire a_valid,
    input wire [WIDTH-1:0] a_data,
    input wire b_valid,
    input wire [WIDTH-1:0] b_data,
    input wire [`HL_MSHR_ID_W-1:0] alloc_id,

    output wire issue_valid,
    output wire [WIDTH-1:0] issue_data,
    output wire [3:0] backlog,
    output wire overflow
);

  // an extraction read names the MSHR its miss takes in this cycle, so its data finds it
  wire extract_issue = b_data[`HL_DOP_W-1:0] == `HL_DOP_EXTRACT;
  wire [WIDTH-1:0] b_issue = b_data | (extract_issue ?
      {{(WIDTH - INDEX_LO - `HL_MSHR_ID_W) {1'b0}}, alloc_id, {INDEX_LO{1'b0}}} :
      {WIDTH{1'b0}});

  // a fill with a dirty victim decides two data operations in one cycle, so a short queue
  // spreads them, and the admission count of owed operations bounds it

  wire [WIDTH-1:0] queue_head;
  wire queue_empty;
  wire [COUNT_W-1:0] queue_count;
  wire bypass = queue_empty;

  hl_bank_mpq #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .PUSHES(2)
  ) u_dop_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push({b_valid && !(bypass && !a_valid), a_valid && !bypass}),
      .push_data({b_issue, a_data}),
      .pop(!queue_empty),
      .head(queue_head),
      .empty(queue_empty),
      .count(queue_count),
      .overflow(overflow)
  );

  assign issue_valid = !queue_empty || a_valid || b_valid;
  assign issue_data  = !queue_empty ? queue_head : a_valid ? a_data : b_issue;

  // operations decided but not yet taken by the data array
  reg [3:0] total;
  always @* begin
    total = 4'd0;
    total[COUNT_W-1:0] = queue_count;
    total = total + {3'd0, a_valid} + {3'd0, b_valid};
  end
  assign backlog = total;

endmodule
