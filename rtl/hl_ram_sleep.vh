// no include guard, because each RAM wrapper includes this in its sleep model after its own
// parameters (DEPTH, WIDTH)

localparam [31:0] CHUNKS = (WIDTH + 31) / 32;
localparam [31:0] WORDS = DEPTH;

reg four_state;
reg probe;
reg [31:0] seed;
integer plus_seed;
integer word_index;
reg [31:0] sleep_count;
reg sleep_prev;
integer wake_left;
reg [31:0] written_count[0:DEPTH-1];
reg lost_reg;
reg [WIDTH-1:0] lost_word_reg;

function [31:0] scramble;
  input [31:0] value;
  reg [31:0] mixed;
  begin
    mixed = value ^ (value >> 16);
    mixed = mixed * 32'h7FEB352D;
    mixed = mixed ^ (mixed >> 15);
    mixed = mixed * 32'h846CA68B;
    scramble = mixed ^ (mixed >> 16);
  end
endfunction

function [WIDTH-1:0] pattern;
  input [31:0] word_addr;
  input [31:0] count;
  reg [31:0] chunk_value;
  integer bit_index;
  begin
    chunk_value = 32'd0;
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (bit_index[4:0] == 5'd0)
        chunk_value = scramble(seed ^ scramble(word_addr * CHUNKS + (bit_index >> 5)) ^ count);
      pattern[bit_index] = chunk_value[bit_index[4:0]];
    end
  end
endfunction

initial begin
  probe = 1'bx;
  four_state = (probe !== 1'b0) && (probe !== 1'b1);
  seed = $urandom;
  if ($value$plusargs("ram_seed=%d", plus_seed)) seed = seed ^ plus_seed;
  sleep_count = 0;
  sleep_prev = 1'b0;
  wake_left = 0;
  lost_reg = 1'b0;
  lost_word_reg = {WIDTH{1'b0}};
  for (word_index = 0; word_index < DEPTH; word_index = word_index + 1) begin
    written_count[word_index] = 0;
  end
end
