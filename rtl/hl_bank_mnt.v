`include "hl_defs.vh"

module hl_bank_mnt #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS)
) (
    input wire clk,
    input wire rst_n,

    // operations from the register block
    input wire mnt_valid,
    output wire mnt_ready,
    input wire [1:0] mnt_op,
    input wire mnt_range,
    input wire mnt_clear,
    input wire [`HL_LINE_ADDR_W-1:0] mnt_line_addr,
    input wire [SET_W-1:0] mnt_set,
    input wire [WAY_W-1:0] mnt_way,

    // port queue heads held while an operation on their superblock or set waits
    input wire [`HL_NUM_PORTS*`HL_LINE_ADDR_W-1:0] req_line_addr,
    output wire [`HL_NUM_PORTS-1:0] req_hold,

    // operation that holds in the next cycle, its line and mask
    output wire next_held,
    output wire [`HL_LINE_ADDR_W-1:0] next_line_addr,
    output wire [`HL_LINE_ADDR_W-1:0] next_mask,

    // port request admitted in this cycle
    input wire port_go,
    input wire [`HL_LINE_ADDR_W-1:0] port_line_addr,

    // MSHRs and fill buffer
    output wire [`HL_LINE_ADDR_W-1:0] probe_line_addr,
    output wire [`HL_LINE_ADDR_W-1:0] probe_mask,
    input wire probe_hit,

    // admission
    input wire room,
    input wire go,
    output wire request,
    output wire urgent,
    output wire [1:0] op,
    output wire range,
    output wire clear,
    output wire [`HL_LINE_ADDR_W-1:0] line_addr,
    output wire [SET_W-1:0] set,
    output wire [WAY_W-1:0] way,

    // outcome of each pass from the tag unit, cycle 5
    input  wire done,
    input  wire repeat_pass,
    input  wire tag_error,
    output wire mnt_passed,
    output wire mnt_error
);
  localparam LINE_ADDR_W = `HL_LINE_ADDR_W;
  localparam SET_LSB = `HL_LINE_IDX_W + 2;
  localparam STAGES = `HL_TAG_WRITE_STAGE;
  localparam COUNT_W = $clog2(`HL_MAINT_WAIT_LIMIT + 1);
  localparam [COUNT_W-1:0] URGENT_WAIT = `HL_MAINT_WAIT_LIMIT;
  localparam [LINE_ADDR_W-1:0] SUPERBLOCK_MASK = {
    {(LINE_ADDR_W - `HL_LINE_IDX_W) {1'b1}}, {`HL_LINE_IDX_W{1'b0}}
  };
  localparam [LINE_ADDR_W-1:0] SET_MASK = {
    {(LINE_ADDR_W - SET_W - SET_LSB) {1'b0}}, {SET_W{1'b1}}, {SET_LSB{1'b0}}
  };

  // waiting operation, kept through its pass when it may have to repeat
  reg waiting_reg;
  reg flight_reg;
  reg error_reg;
  reg [STAGES-1:0] pass_reg;
  reg probed_reg;
  reg [1:0] op_reg;
  reg range_reg;
  reg clear_reg;
  reg [LINE_ADDR_W-1:0] line_reg;
  reg [LINE_ADDR_W-1:0] mask_reg;
  reg [WAY_W-1:0] way_reg;

  // a set and way operation keeps its set in the set field of a line address
  reg [LINE_ADDR_W-1:0] set_line;
  always @* begin
    set_line = {LINE_ADDR_W{1'b0}};
    set_line[SET_LSB+:SET_W] = mnt_set;
  end

  // A range clean or clean-and-invalidate writes back one way per pass, and the tag unit asks for
  // another pass while dirty lines of the superblock remain in other ways. Such an operation keeps
  // its register and its holds until a pass ends without a repeat.
  wire held = waiting_reg || flight_reg;
  wire take = mnt_valid && mnt_ready;
  wire may_repeat = range_reg && !clear_reg && op_reg[0];
  wire pass_end = pass_reg[STAGES-1];
  assign mnt_ready = rst_n && !held;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= 1'b0;
      flight_reg <= 1'b0;
      error_reg <= 1'b0;
      pass_reg <= {STAGES{1'b0}};
      probed_reg <= 1'b0;
    end else begin
      if (take) waiting_reg <= 1'b1;
      else if (go) waiting_reg <= 1'b0;
      else if (pass_end && repeat_pass) waiting_reg <= 1'b1;
      if (go) flight_reg <= may_repeat;
      else if (pass_end) flight_reg <= 1'b0;
      if (take) error_reg <= 1'b0;
      else if (pass_end && tag_error) error_reg <= 1'b1;
      pass_reg   <= {pass_reg[STAGES-2:0], go && may_repeat};
      probed_reg <= held;
    end
  end

  assign mnt_passed = done && !repeat_pass;
  assign mnt_error  = mnt_passed && (tag_error || pass_end && error_reg);

  always @(posedge clk) begin
    if (take) begin
      op_reg <= mnt_op;
      range_reg <= mnt_range;
      clear_reg <= mnt_clear;
      line_reg <= mnt_range ? mnt_line_addr & SUPERBLOCK_MASK : set_line;
      mask_reg <= mnt_range ? SUPERBLOCK_MASK : SET_MASK;
      way_reg <= mnt_way;
    end
  end

  // port requests in cycles 1 to 5
  reg [STAGES-1:0] stage_valid_reg;
  reg [LINE_ADDR_W-1:0] stage_line_reg[0:STAGES-1];
  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], port_go};
    end
    stage_line_reg[0] <= port_line_addr;
    for (s = 1; s < STAGES; s = s + 1) begin
      stage_line_reg[s] <= stage_line_reg[s-1];
    end
  end

  reg [STAGES-1:0] stage_hit;
  always @* begin
    for (s = 0; s < STAGES; s = s + 1) begin
      stage_hit[s] = stage_valid_reg[s]
          && ((stage_line_reg[s] ^ line_reg) & mask_reg) == {LINE_ADDR_W{1'b0}};
    end
  end

  // The compare against the MSHRs, the fill buffer and cycles 1 to 5 is a cycle old. It misses
  // nothing: the address is stable while the operation waits, a request leaving cycle 5 shows up
  // in the MSHRs in the next cycle, and a request admitted after the first compare was not held,
  // so it is of another superblock or set.
  reg block_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      block_reg <= 1'b0;
    end else begin
      block_reg <= probe_hit || |stage_hit;
    end
  end

  wire clear_of_lines = waiting_reg && probed_reg && !block_reg;
  assign request = clear_of_lines && room;

  // Count every cycle clear of the scope's lines, with or without room, because the port requests
  // and fills admitted meanwhile are what keep the room away.
  reg [COUNT_W-1:0] count_reg;
  always @(posedge clk) begin
    if (!rst_n || go) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (clear_of_lines && count_reg != URGENT_WAIT) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  assign urgent = clear_of_lines && count_reg == URGENT_WAIT;

  // holds of the port queue heads
  genvar p;
  generate
    for (p = 0; p < `HL_NUM_PORTS; p = p + 1) begin : g_hold
      assign req_hold[p] = held && ((req_line_addr[p*LINE_ADDR_W+:LINE_ADDR_W] ^ line_reg)
          & mask_reg) == {LINE_ADDR_W{1'b0}};
    end
  endgenerate

  // operation and hold of the next cycle
  assign next_held = take || (go ? may_repeat : waiting_reg || (flight_reg && !pass_end)
      || (pass_end && repeat_pass));
  assign next_line_addr = take ? (mnt_range ? mnt_line_addr & SUPERBLOCK_MASK : set_line) : line_reg;
  assign next_mask = take ? (mnt_range ? SUPERBLOCK_MASK : SET_MASK) : mask_reg;

  assign probe_line_addr = line_reg;
  assign probe_mask = mask_reg;
  assign op = op_reg;
  assign range = range_reg;
  assign clear = clear_reg;
  assign line_addr = line_reg;
  assign set = line_reg[SET_LSB+:SET_W];
  assign way = way_reg;

endmodule
