module fifo_case #(
    parameter DEPTH  = 4,
    parameter WIDTH  = 12,
    parameter CYCLES = 4000
) (
    input wire clk,
    output reg done,
    output integer errors
);

  localparam COUNT_W = $clog2(DEPTH + 1);

  reg rst_n;
  reg push;
  reg [WIDTH-1:0] push_data;
  reg pop;
  wire [WIDTH-1:0] pop_data;
  wire full;
  wire empty;
  wire [COUNT_W-1:0] count;

  hl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  reg [WIDTH-1:0] model[$];
  integer cycle;
  integer seen_full;

  task automatic check_outputs;
    begin
      if (count !== model.size() || empty !== (model.size() == 0) ||
          full !== (model.size() == DEPTH) || (model.size() != 0 && pop_data !== model[0])) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "fifo %0d: count %0d empty %b full %b head %h, model holds %0d",
              DEPTH,
              count,
              empty,
              full,
              pop_data,
              model.size()
          );
      end
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    seen_full = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = {WIDTH{1'b0}};
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      check_outputs();
      if (full) seen_full = seen_full + 1;

      // phases that lean to filling and to draining
      if ((cycle / 200) % 2 == 0) begin
        push = ($urandom_range(3, 0) != 0);
        pop  = ($urandom_range(3, 0) == 0);
      end else begin
        push = ($urandom_range(3, 0) == 0);
        pop  = ($urandom_range(3, 0) != 0);
      end
      push_data = $urandom;

      // a push while full is taken only with a pop
      @(posedge clk);
      if (pop && model.size() != 0) begin
        if (push) model.push_back(push_data);
        void'(model.pop_front());
      end else if (push && model.size() < DEPTH) model.push_back(push_data);
      @(negedge clk);
    end

    // reset empties it
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    model.delete();
    check_outputs();

    if (seen_full == 0) begin
      errors = errors + 1;
      $display("fifo %0d: never full", DEPTH);
    end
    $display("fifo %0d: %0d errors", DEPTH, errors);
    done = 1'b1;
  end

endmodule
