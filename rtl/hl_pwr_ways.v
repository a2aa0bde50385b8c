`include "hl_defs.vh"

module hl_pwr_ways #(
    parameter NUM_WAYS = 16,
    parameter NUM_BANKS = `HL_NUM_BANKS,
    parameter WAKE_CYCLES = `HL_RAM_WAKE_CYCLES
) (
    input wire clk,
    input wire rst_n,

    // power change, sampled with pwr_start
    input wire pwr_start,
    input wire [NUM_WAYS-1:0] pwr_ways_off,
    output wire pwr_busy,
    output wire pwr_done,

    // sweep through the maintenance generator
    output wire sweep_start,
    output wire sweep_clear,
    output wire [NUM_WAYS-1:0] sweep_ways,
    input wire sweep_done,

    // drain of the operations decided before way_off rose
    output wire drain,
    input wire [NUM_BANKS-1:0] bank_drained,

    // way state toward the banks and the allocation masks
    output wire [NUM_WAYS-1:0] way_off,
    output wire [NUM_WAYS-1:0] way_sleep,
    output wire [NUM_WAYS-1:0] ways_masked
);

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_DOWN_REQUEST = 4'd1;
  localparam [3:0] STATE_DOWN_SWEEP = 4'd2;
  localparam [3:0] STATE_DOWN_DRAIN = 4'd3;
  localparam [3:0] STATE_DOWN_SLEEP = 4'd4;
  localparam [3:0] STATE_UP_WAKE = 4'd5;
  localparam [3:0] STATE_UP_REQUEST = 4'd6;
  localparam [3:0] STATE_UP_CLEAR = 4'd7;
  localparam [3:0] STATE_FINISH = 4'd8;
  localparam WAKE_W = (WAKE_CYCLES > 0) ? $clog2(WAKE_CYCLES + 1) : 1;
  localparam integer WAKE_VALUE = WAKE_CYCLES;
  localparam [WAKE_W-1:0] WAKE_LAST = WAKE_VALUE[WAKE_W-1:0];

  reg [3:0] state_reg;
  reg [NUM_WAYS-1:0] target_reg;
  reg [NUM_WAYS-1:0] down_reg;
  reg [NUM_WAYS-1:0] up_reg;
  reg [NUM_WAYS-1:0] off_reg;
  reg [NUM_WAYS-1:0] sleep_reg;
  reg [NUM_WAYS-1:0] masked_reg;
  reg [WAKE_W-1:0] wake_reg;
  reg drain_reg;
  reg [NUM_BANKS-1:0] drained_reg;

  wire [NUM_WAYS-1:0] start_down = pwr_ways_off & ~off_reg;
  wire [NUM_WAYS-1:0] start_up = off_reg & ~pwr_ways_off;
  wire up_any = up_reg != {NUM_WAYS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      drained_reg <= {NUM_BANKS{1'b0}};
    end else begin
      drained_reg <= bank_drained & {NUM_BANKS{drain_reg}};
    end
  end

  // Ways going down leave the masks at the start, before their sweep, so that
  // no fill admitted behind a sweep operation can place a line in them.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= STATE_IDLE;
      target_reg <= {NUM_WAYS{1'b0}};
      down_reg   <= {NUM_WAYS{1'b0}};
      up_reg     <= {NUM_WAYS{1'b0}};
      off_reg    <= {NUM_WAYS{1'b0}};
      sleep_reg  <= {NUM_WAYS{1'b0}};
      masked_reg <= {NUM_WAYS{1'b0}};
      wake_reg   <= {WAKE_W{1'b0}};
      drain_reg  <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (pwr_start) begin
            wake_reg <= WAKE_LAST;
            target_reg <= pwr_ways_off;
            down_reg <= start_down;
            up_reg <= start_up;
            masked_reg <= off_reg | pwr_ways_off;
            if (start_down != {NUM_WAYS{1'b0}}) state_reg <= STATE_DOWN_REQUEST;
            else if (start_up != {NUM_WAYS{1'b0}}) state_reg <= STATE_UP_WAKE;
            else state_reg <= STATE_FINISH;
          end
        end
        STATE_DOWN_REQUEST: state_reg <= STATE_DOWN_SWEEP;
        STATE_DOWN_SWEEP: begin
          if (sweep_done) begin
            off_reg   <= off_reg | down_reg;
            drain_reg <= 1'b1;
            state_reg <= STATE_DOWN_DRAIN;
          end
        end
        // Data operations and tag writes decided before way_off can still be on their way to the
        // RAMs of the ways going down, and each bank reports when its own have arrived. The
        // reports are low in the first drain cycle, while the banks load their counts.
        STATE_DOWN_DRAIN: begin
          if (drained_reg == {NUM_BANKS{1'b1}}) state_reg <= STATE_DOWN_SLEEP;
        end
        STATE_DOWN_SLEEP: begin
          drain_reg <= 1'b0;
          sleep_reg <= sleep_reg | down_reg;
          wake_reg  <= WAKE_LAST;
          state_reg <= up_any ? STATE_UP_WAKE : STATE_FINISH;
        end
        // The RAMs leave sleep at the end of the first cycle here, and no clear may reach them
        // for WAKE_CYCLES cycles after that, so the request waits out the whole wake-up time.
        STATE_UP_WAKE: begin
          sleep_reg <= sleep_reg & ~up_reg;
          if (wake_reg == {WAKE_W{1'b0}}) state_reg <= STATE_UP_REQUEST;
          else wake_reg <= wake_reg - 1'b1;
        end
        STATE_UP_REQUEST: state_reg <= STATE_UP_CLEAR;
        STATE_UP_CLEAR: begin
          if (sweep_done) begin
            off_reg <= off_reg & ~up_reg;
            masked_reg <= target_reg;
            state_reg <= STATE_FINISH;
          end
        end
        STATE_FINISH: state_reg <= STATE_IDLE;
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  assign pwr_busy = state_reg != STATE_IDLE;
  assign pwr_done = state_reg == STATE_FINISH;
  assign sweep_start = state_reg == STATE_DOWN_REQUEST || state_reg == STATE_UP_REQUEST;
  assign sweep_clear = state_reg == STATE_UP_REQUEST;
  assign sweep_ways = sweep_clear ? up_reg : down_reg;
  assign drain = drain_reg;
  assign way_off = off_reg;
  assign way_sleep = sleep_reg;
  assign ways_masked = masked_reg;

endmodule
