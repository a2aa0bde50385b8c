`include "hl_defs.vh"

module hl_tag_read #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter TAG_W = 20,
    parameter ENTRY_W = 32,
    parameter SET_W = $clog2(NUM_SETS),
    parameter EN_W = NUM_WAYS * ENTRY_W,
    parameter CHECK_W = `HL_SECDED_CHECK_W(ENTRY_W),
    parameter ROW_W = NUM_WAYS * `HL_LINES_PER_SB * `HL_RRPV_W,
    parameter WAKE_CYCLES = `HL_RAM_WAKE_CYCLES
) (
    input  wire             clk,
    input  wire             rst_n,
    output wire             init_done,
    output wire [SET_W-1:0] init_set,

    // cycle-1 lookup
    input wire [SET_W-1:0] read_set,
    input wire [NUM_WAYS-1:0] way_off,
    input wire [NUM_WAYS-1:0] way_sleep,

    // write queue heads per half, bit 0 even
    input wire [1:0] half_read,
    input wire [1:0] half_write,
    input wire [2*SET_W-1:0] write_set,
    input wire [2*NUM_WAYS-1:0] write_ways,
    input wire [2*EN_W-1:0] write_entry,

    // error injection
    input wire inj_arm,
    // the mask is wider than the codeword
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HL_INJ_MASK_W-1:0] inj_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg inj_done,

    // cycle-5 writes forwarded to cycles 2 to 4
    input wire fwd2,
    input wire fwd3,
    input wire fwd4,
    input wire [SET_W-1:0] set2,
    input wire [SET_W-1:0] set5,
    input wire [NUM_WAYS-1:0] fwd_ways,
    input wire [EN_W-1:0] fwd_entry,
    input wire fwd_row_en,
    input wire [ROW_W-1:0] fwd_row,
    input wire [NUM_WAYS-1:0] merge_ways,
    input wire [EN_W-1:0] merge_entry,

    // RRPV row read in cycle 1
    input wire [ROW_W-1:0] rd_row,

    // cycle 3
    input  wire [TAG_W-1:0] tag3,
    output reg  [ EN_W-1:0] entry3,
    output reg  [ROW_W-1:0] row3,

    // hit without an MSHR, decided in cycle 3 for cycle 4
    input wire plain_valid,
    input wire plain_read,
    input wire [1:0] plain_line,
    output wire plain_hit4,

    // cycle 4
    input wire [TAG_W-1:0] tag4,
    output reg [EN_W-1:0] entry4,
    output reg [NUM_WAYS-1:0] match4,
    output reg [NUM_WAYS-1:0] corr4,
    output reg [NUM_WAYS-1:0] unc4,
    output wire [NUM_WAYS*CHECK_W-1:0] syn4,
    output reg [ROW_W-1:0] row4
);

  localparam LS_LO = TAG_W + `HL_CLASS_W;
  localparam CODE_W = ENTRY_W + CHECK_W;
  localparam integer LAST_INDEX = NUM_SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_INDEX[SET_W-1:0];
  localparam HALF_DEPTH = NUM_SETS < 4 ? 2 : NUM_SETS / 2;
  localparam HALF_W = $clog2(HALF_DEPTH);
  localparam WAKE_W = (WAKE_CYCLES > 0) ? $clog2(WAKE_CYCLES + 1) : 1;
  localparam integer WAKE_VALUE = WAKE_CYCLES;
  localparam [WAKE_W-1:0] WAKE_LAST = WAKE_VALUE[WAKE_W-1:0];

  // initialization sweep

  // Reset clears the sleep pins at its first edge, so the sweep waits out the wake-up time
  // after reset before its first write. The wait counts from the last reset cycle, which is
  // never earlier than the pins fell.
  reg init_done_reg;
  reg [SET_W-1:0] init_set_reg;
  reg [WAKE_W-1:0] init_wait_reg;

  wire init_write = !init_done_reg && init_wait_reg == {WAKE_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_set_reg  <= {SET_W{1'b0}};
      init_wait_reg <= WAKE_LAST;
    end else if (init_wait_reg != {WAKE_W{1'b0}}) begin
      init_wait_reg <= init_wait_reg - 1'b1;
    end else if (!init_done_reg) begin
      init_set_reg <= init_set_reg + 1'b1;
      if (init_set_reg == LAST_SET) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;
  assign init_set  = init_set_reg;

  // error injection into the next tag write

  reg inj_used_reg;
  wire inject = inj_arm && !inj_used_reg && |half_write;
  wire [1:0] inject_half = {inject && !half_write[0], inject && half_write[0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      inj_used_reg <= 1'b0;
      inj_done <= 1'b0;
    end else begin
      inj_done <= inject;
      if (inject) begin
        inj_used_reg <= 1'b1;
      end else if (!inj_arm) begin
        inj_used_reg <= 1'b0;
      end
    end
  end

  // tag arrays: read in cycle 1, written from the queues

  // with two sets the halves keep one set each at the address of bit 0
  function [HALF_W-1:0] half_addr;
    /* verilator lint_off UNUSEDSIGNAL */
    input [SET_W-1:0] set;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      half_addr = set[SET_W-1-:HALF_W];
    end
  endfunction

  // An off way reads as the empty codeword, because neither half is selected for it. The select
  // is kept per way so that the zeroing adds no gate after the RAM.
  reg [NUM_WAYS-1:0] rd_odd_reg;
  reg [NUM_WAYS-1:0] rd_even_reg;
  always @(posedge clk) begin
    rd_odd_reg  <= {NUM_WAYS{read_set[0]}} & ~way_off;
    rd_even_reg <= {NUM_WAYS{!read_set[0]}} & ~way_off;
  end

  wire [ NUM_WAYS*CODE_W-1:0] rd_code;
  wire [NUM_WAYS*CHECK_W-1:0] rd_syndrome;

  genvar g;
  genvar half;
  generate
    for (g = 0; g < NUM_WAYS; g = g + 1) begin : g_way
      wire [CODE_W-1:0] half_rdata[0:1];

      for (half = 0; half < 2; half = half + 1) begin : g_half
        wire [CODE_W-1:0] wr_code;
        wire [CODE_W-1:0] ram_wdata;
        wire ram_write = init_write || init_done_reg && half_write[half]
            && write_ways[half*NUM_WAYS+g];

        hl_secded_enc #(
            .DATA_W(ENTRY_W)
        ) u_enc (
            .data(write_entry[half*EN_W+g*ENTRY_W+:ENTRY_W]),
            .code(wr_code)
        );

        assign ram_wdata = !init_done_reg ? {CODE_W{1'b0}}
            : inject_half[half] ? wr_code ^ inj_mask[CODE_W-1:0] : wr_code;

        hl_ram_sp #(
            .DEPTH(HALF_DEPTH),
            .WIDTH(CODE_W)
        ) u_ram (
            .clk(clk),
            .en(ram_write || half_read[half] && !way_off[g]),
            .we(ram_write),
            .addr(!init_done_reg ? half_addr(
                init_set_reg
            ) : ram_write ? half_addr(
                write_set[half*SET_W+:SET_W]
            ) : half_addr(
                read_set
            )),
            .wdata(ram_wdata),
            .rdata(half_rdata[half]),
            .sleep(way_sleep[g])
        );
      end

      assign rd_code[g*CODE_W+:CODE_W] = {CODE_W{rd_odd_reg[g]}} & half_rdata[1]
          | {CODE_W{rd_even_reg[g]}} & half_rdata[0];

      hl_secded_check #(
          .DATA_W(ENTRY_W)
      ) u_check (
          .code(rd_code[g*CODE_W+:CODE_W]),
          .syndrome(rd_syndrome[g*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  // rrpv write of the cycle before, for the read that overlapped it
  reg old_row_en_reg;
  reg [SET_W-1:0] old_row_set_reg;
  reg [ROW_W-1:0] old_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      old_row_en_reg <= 1'b0;
    end else begin
      old_row_en_reg <= fwd_row_en;
    end
    old_row_set_reg <= set5;
    old_row_reg <= fwd_row;
  end

  // cycle 2: forward, keep codewords and syndromes

  // the syndrome is taken from the RAM output before the cycle 2 register, so the placement
  // costs of cycle 3 already see corrected entries and a single-bit error never moves a victim

  reg [NUM_WAYS*CODE_W-1:0] code3_reg;
  reg [NUM_WAYS*CHECK_W-1:0] syn3_reg;
  reg [ROW_W-1:0] row3_reg;

  integer a;
  always @(posedge clk) begin
    for (a = 0; a < NUM_WAYS; a = a + 1) begin
      if (fwd2 && fwd_ways[a]) begin
        code3_reg[a*CODE_W+:CODE_W]  <= {{CHECK_W{1'b0}}, fwd_entry[a*ENTRY_W+:ENTRY_W]};
        syn3_reg[a*CHECK_W+:CHECK_W] <= {CHECK_W{1'b0}};
      end else if (merge_ways[a]) begin
        code3_reg[a*CODE_W+:CODE_W]  <= {{CHECK_W{1'b0}}, merge_entry[a*ENTRY_W+:ENTRY_W]};
        syn3_reg[a*CHECK_W+:CHECK_W] <= {CHECK_W{1'b0}};
      end else begin
        code3_reg[a*CODE_W+:CODE_W]  <= rd_code[a*CODE_W+:CODE_W];
        syn3_reg[a*CHECK_W+:CHECK_W] <= rd_syndrome[a*CHECK_W+:CHECK_W];
      end
    end
    if (fwd2 && fwd_row_en) begin
      row3_reg <= fwd_row;
    end else if (old_row_en_reg && old_row_set_reg == set2) begin
      row3_reg <= old_row_reg;
    end else begin
      row3_reg <= rd_row;
    end
  end

  // cycle 3: correct, forward, compare

  wire [EN_W-1:0] fixed3;
  wire [NUM_WAYS-1:0] corrected3;
  wire [NUM_WAYS-1:0] uncorrectable3;

  generate
    for (g = 0; g < NUM_WAYS; g = g + 1) begin : g_dec
      hl_secded_dec #(
          .DATA_W(ENTRY_W)
      ) u_dec (
          .code(code3_reg[g*CODE_W+:CODE_W]),
          .syndrome(syn3_reg[g*CHECK_W+:CHECK_W]),
          .data(fixed3[g*ENTRY_W+:ENTRY_W]),
          .corrected(corrected3[g]),
          .uncorrectable(uncorrectable3[g])
      );
    end
  endgenerate

  reg [NUM_WAYS-1:0] match3;
  reg [NUM_WAYS-1:0] corr3;
  reg [NUM_WAYS-1:0] unc3;
  integer c;
  always @* begin
    entry3 = fixed3;
    corr3  = corrected3;
    unc3   = uncorrectable3;
    for (c = 0; c < NUM_WAYS; c = c + 1) begin
      if (fwd3 && fwd_ways[c]) begin
        entry3[c*ENTRY_W+:ENTRY_W] = fwd_entry[c*ENTRY_W+:ENTRY_W];
        corr3[c] = 1'b0;
        unc3[c] = 1'b0;
      end
      match3[c] = entry3[c*ENTRY_W+:TAG_W] == tag3;
    end
    row3 = (fwd3 && fwd_row_en) ? fwd_row : row3_reg;
  end

  // A hit in cycle 3 is decided as the same hit in cycle 4 unless the operation ahead of it, of
  // the same set, forwards its tag writes. A read hit, and a write hit on an uncompressed line,
  // take no MSHR, so admission need not hold one for them in cycle 4.
  reg [NUM_WAYS-1:0] plain3;
  integer v;
  always @* begin
    for (v = 0; v < NUM_WAYS; v = v + 1) begin
      plain3[v] = match3[v] && entry3[v*ENTRY_W+LS_LO+plain_line*`HL_LSTATE_W+`HL_LSTATE_VALID]
          && (plain_read || (!entry3[v*ENTRY_W+LS_LO+plain_line*`HL_LSTATE_W+`HL_LSTATE_ZERO]
          && entry3[v*ENTRY_W+TAG_W+:`HL_CLASS_W] == `HL_CLASS_64));
    end
  end

  reg plain_hit4_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      plain_hit4_reg <= 1'b0;
    end else begin
      plain_hit4_reg <= plain_valid && |plain3;
    end
  end
  assign plain_hit4 = plain_hit4_reg;

  // cycle 4: forward

  reg [EN_W-1:0] entry4_reg;
  reg [NUM_WAYS-1:0] match4_reg;
  reg [NUM_WAYS-1:0] corr4_reg;
  reg [NUM_WAYS-1:0] unc4_reg;
  reg [NUM_WAYS*CHECK_W-1:0] syn4_reg;
  reg [ROW_W-1:0] row4_reg;

  always @(posedge clk) begin
    entry4_reg <= entry3;
    match4_reg <= match3;
    corr4_reg  <= corr3;
    unc4_reg   <= unc3;
    syn4_reg   <= syn3_reg;
    row4_reg   <= row3;
  end

  integer d;
  always @* begin
    entry4 = entry4_reg;
    match4 = match4_reg;
    corr4  = corr4_reg;
    unc4   = unc4_reg;
    for (d = 0; d < NUM_WAYS; d = d + 1) begin
      if (fwd4 && fwd_ways[d]) begin
        entry4[d*ENTRY_W+:ENTRY_W] = fwd_entry[d*ENTRY_W+:ENTRY_W];
        match4[d] = fwd_entry[d*ENTRY_W+:TAG_W] == tag4;
        corr4[d] = 1'b0;
        unc4[d] = 1'b0;
      end
    end
    row4 = (fwd4 && fwd_row_en) ? fwd_row : row4_reg;
  end

  assign syn4 = syn4_reg;

endmodule
