`include "hl_defs.vh"

module ram_case #(
    parameter DEPTH = 16,
    parameter WIDTH = 16,
    parameter CYCLES = 3000,
    parameter SP_MACRO = -1,
    parameter DUAL_MACRO = -1
) (
    input wire clk,
    output reg done,
    output integer errors
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam WAKE_CYCLES = `HL_RAM_WAKE_CYCLES;

  reg sp_en;
  reg sp_we;
  reg [ADDR_W-1:0] sp_addr;
  reg [WIDTH-1:0] sp_wdata;
  wire [WIDTH-1:0] sp_rdata;
  reg rd_en;
  reg [ADDR_W-1:0] rd_addr;
  wire [WIDTH-1:0] rd_data;
  reg wr_en;
  reg [ADDR_W-1:0] wr_addr;
  reg [WIDTH-1:0] wr_data;
  reg sleep;

  hl_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata),
      .sleep(sleep)
  );

  hl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_1r1w (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .sleep  (sleep)
  );

  // macro kind chosen by each wrapper, -1 for flops
  integer sp_kind;
  integer dual_kind;

  generate
    if (SP_MACRO >= 0) begin : g_sp_kind
      initial sp_kind = u_sp.g_macros.MACRO;
    end else begin : g_sp_flops
      initial sp_kind = -1;
    end
    if (DUAL_MACRO >= 0) begin : g_dual_kind
      initial dual_kind = u_1r1w.g_macros.MACRO;
    end else begin : g_dual_flops
      initial dual_kind = -1;
    end
  endgenerate

  // reference models, where sleep loses every word until it is written again
  reg [WIDTH-1:0] sp_model[0:DEPTH-1];
  reg sp_lost[0:DEPTH-1];
  reg [WIDTH-1:0] sp_expect;
  reg sp_expect_lost;
  reg sp_expect_valid;
  reg [WIDTH-1:0] dual_model[0:DEPTH-1];
  reg dual_lost[0:DEPTH-1];
  reg [WIDTH-1:0] dual_expect;
  reg dual_expect_lost;
  reg dual_expect_valid;
  integer word;

  always @(posedge clk) begin
    if (sleep) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        sp_lost[word]   <= 1'b1;
        dual_lost[word] <= 1'b1;
      end
    end
    if (sp_en && !sleep) begin
      if (sp_we) begin
        sp_model[sp_addr] <= sp_wdata;
        sp_lost[sp_addr]  <= 1'b0;
      end else begin
        sp_expect <= sp_model[sp_addr];
        sp_expect_lost <= sp_lost[sp_addr];
        sp_expect_valid <= 1'b1;
      end
    end
    if (wr_en && !sleep) begin
      dual_model[wr_addr] <= wr_data;
      dual_lost[wr_addr]  <= 1'b0;
    end
    if (rd_en && !sleep) begin
      dual_expect <= dual_model[rd_addr];
      dual_expect_lost <= dual_lost[rd_addr];
      dual_expect_valid <= 1'b1;
    end
  end

  // a lost word reads as X where the simulator has four states, and is not checked otherwise
  reg four_state;
  reg probe;
  integer lost_reads;

  function automatic [WIDTH-1:0] random_word;
    input integer unused;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1)
      random_word[bit_index] = ($urandom_range(1, 0) != 0);
    end
  endfunction

  function automatic [ADDR_W-1:0] random_addr;
    input integer unused;
    begin
      random_addr = $urandom_range(DEPTH - 1, 0);
    end
  endfunction

  integer cycle;

  // outputs checked every cycle, so held data is checked too
  always @(negedge clk) begin
    if (sp_expect_valid && sp_expect_lost) begin
      lost_reads = lost_reads + 1;
      if (four_state && sp_rdata !== {WIDTH{1'bx}}) begin
        errors = errors + 1;
        if (errors < 10) $display("ram %0dx%0d sp: lost word read as %h", DEPTH, WIDTH, sp_rdata);
      end
    end else if (sp_expect_valid && sp_rdata !== sp_expect) begin
      errors = errors + 1;
      if (errors < 10)
        $display("ram %0dx%0d sp: got %h expected %h", DEPTH, WIDTH, sp_rdata, sp_expect);
    end
    if (dual_expect_valid && dual_expect_lost) begin
      lost_reads = lost_reads + 1;
      if (four_state && rd_data !== {WIDTH{1'bx}}) begin
        errors = errors + 1;
        if (errors < 10) $display("ram %0dx%0d 1r1w: lost word read as %h", DEPTH, WIDTH, rd_data);
      end
    end else if (dual_expect_valid && rd_data !== dual_expect) begin
      errors = errors + 1;
      if (errors < 10)
        $display("ram %0dx%0d 1r1w: got %h expected %h", DEPTH, WIDTH, rd_data, dual_expect);
    end
  end

  initial begin
    done = 1'b0;
    errors = 0;
    lost_reads = 0;
    probe = 1'bx;
    four_state = (probe !== 1'b0) && (probe !== 1'b1);
    sp_expect_lost = 1'b0;
    dual_expect_lost = 1'b0;
    sp_expect_valid = 1'b0;
    dual_expect_valid = 1'b0;
    sp_en = 1'b0;
    sp_we = 1'b0;
    sp_addr = {ADDR_W{1'b0}};
    sp_wdata = {WIDTH{1'b0}};
    rd_en = 1'b0;
    rd_addr = {ADDR_W{1'b0}};
    wr_en = 1'b0;
    wr_addr = {ADDR_W{1'b0}};
    wr_data = {WIDTH{1'b0}};
    sleep = 1'b0;

    // fill every word
    for (cycle = 0; cycle < DEPTH; cycle = cycle + 1) begin
      @(negedge clk);
      sp_en = 1'b1;
      sp_we = 1'b1;
      sp_addr = cycle[ADDR_W-1:0];
      sp_wdata = random_word(0);
      wr_en = 1'b1;
      wr_addr = cycle[ADDR_W-1:0];
      wr_data = random_word(0);
    end

    // random traffic, now and then a sleep of one to four cycles and the wake-up time without access
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if ($urandom_range(39, 0) == 0) begin
        sp_en = 1'b0;
        rd_en = 1'b0;
        wr_en = 1'b0;
        sleep = 1'b1;
        repeat ($urandom_range(4, 1)) @(negedge clk);
        sleep = 1'b0;
        repeat (WAKE_CYCLES) @(negedge clk);
      end
      sp_en = ($urandom_range(3, 0) != 0);
      sp_we = ($urandom_range(2, 0) == 0);
      sp_addr = random_addr(0);
      sp_wdata = random_word(0);
      rd_en = ($urandom_range(2, 0) != 0);
      rd_addr = random_addr(0);
      wr_en = ($urandom_range(2, 0) != 0);
      wr_addr = ($urandom_range(3, 0) == 0) ? rd_addr : random_addr(0);
      wr_data = random_word(0);
    end

    @(negedge clk);
    sp_en = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (sp_kind != SP_MACRO || dual_kind != DUAL_MACRO) begin
      errors = errors + 1;
      $display("ram %0dx%0d: macro kinds %0d and %0d, expected %0d and %0d", DEPTH, WIDTH, sp_kind,
               dual_kind, SP_MACRO, DUAL_MACRO);
    end
    if (!sp_expect_valid || !dual_expect_valid || lost_reads == 0) begin
      errors = errors + 1;
      $display("ram %0dx%0d: no read or no lost word was checked", DEPTH, WIDTH);
    end
    $display("ram %0dx%0d: %0d errors, %0d reads of lost words", DEPTH, WIDTH, errors, lost_reads);
    done = 1'b1;
  end

endmodule
