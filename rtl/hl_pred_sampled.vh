// no include guard, because hl_tag and hl_bank include this in their bodies, where SET_W is known

// set s is sampled when s mod 16 equals floor(s / 16) mod 16
function sampled_set;
  input [SET_W-1:0] set;
  reg [7:0] low;
  integer i;
  begin
    low = 8'd0;
    for (i = 0; i < 8; i = i + 1) begin
      if (i < SET_W) low[i] = set[i];
    end
    sampled_set = low[3:0] == low[7:4];
  end
endfunction
