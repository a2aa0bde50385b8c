`include "hl_defs.vh"

module hl_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter WAKE_CYCLES = `HL_RAM_WAKE_CYCLES
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata,
    input wire sleep
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;
  localparam NUM_MACROS = 9;

  // macro table: depth, width, area in 0.001 um2
  function integer macro_depth;
    input integer kind;
    case (kind)
      0: macro_depth = 256;
      1: macro_depth = 256;
      2: macro_depth = 256;
      3: macro_depth = 256;
      4: macro_depth = 256;
      5: macro_depth = 2048;
      6: macro_depth = 128;
      7: macro_depth = 64;
      default: macro_depth = 512;
    endcase
  endfunction

  function integer macro_width;
    input integer kind;
    case (kind)
      0: macro_width = 32;
      1: macro_width = 34;
      2: macro_width = 64;
      3: macro_width = 128;
      4: macro_width = 256;
      5: macro_width = 39;
      6: macro_width = 64;
      7: macro_width = 256;
      default: macro_width = 8;
    endcase
  endfunction

  function integer macro_area;
    input integer kind;
    case (kind)
      0: macro_area = 343985;
      1: macro_area = 365484;
      2: macro_area = 687971;
      3: macro_area = 1375941;
      4: macro_area = 2751883;
      5: macro_area = 3353857;
      6: macro_area = 343985;
      7: macro_area = 1517411;
      default: macro_area = 171993;
    endcase
  endfunction

  `include "hl_ram_tiling.vh"

  wire [WIDTH-1:0] array_rdata;

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we && !sleep) mem[addr] <= wdata;
      end

      // read by compare when the depth is no power of two, so no read passes the last word
      if (DEPTH == (1 << ADDR_W)) begin : g_index
        always @(posedge clk) begin
          if (en && !we && !sleep) rdata_reg <= mem[addr];
        end
      end else begin : g_compare
        integer index;
        always @(posedge clk) begin
          if (en && !we && !sleep) begin
            for (index = 0; index < DEPTH; index = index + 1) begin
              if (addr == index[ADDR_W-1:0]) rdata_reg <= mem[index];
            end
          end
        end
      end

      assign array_rdata = rdata_reg;
    end else begin : g_macros
      localparam MACRO = best_macro(0);
      localparam MACRO_DEPTH = macro_depth(MACRO);
      localparam MACRO_WIDTH = macro_width(MACRO);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
      localparam PAD_W = COLUMNS * MACRO_WIDTH - WIDTH;

      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [ROW_W-1:0] row;
      wire [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
      wire [COLUMNS*MACRO_WIDTH-1:0] row_rdata[0:ROWS-1];

      // address split into macro row and word
      if (ROWS > 1) begin : g_rows
        reg [ROW_W-1:0] row_reg;

        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];

        // row of the last read picks the output
        always @(posedge clk) begin
          if (en && !we && !sleep) row_reg <= row;
        end

        assign array_rdata = row_rdata[row_reg][WIDTH-1:0];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_short
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row = 1'b0;
        assign array_rdata = row_rdata[0][WIDTH-1:0];
      end else begin : g_single
        assign macro_addr = addr;
        assign row = 1'b0;
        assign array_rdata = row_rdata[0][WIDTH-1:0];
      end

      // unused macro bits written as zero
      if (PAD_W > 0) begin : g_pad
        assign wide_wdata = {{PAD_W{1'b0}}, wdata};
      end else begin : g_no_pad
        assign wide_wdata = wdata;
      end

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row_index;
        wire select = en && !sleep && (row == ROW_ID);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] macro_wdata = wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] macro_rdata;
          assign row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;
          case (MACRO)
            0: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            1: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            2: begin : g_256x64
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            3: begin : g_256x128
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            4: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            5: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            6: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            7: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            default:
            begin : g_512x8
              fakeram_512x8 u_macro (
                  .clk    (clk),
                  .ce_in  (select),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
          endcase
        end
      end
    end
  endgenerate

`ifdef SYNTHESIS
  assign rdata = array_rdata;
`else
  // simulation model of sleep
  // A word not written since the latest sleep, or read during the wake-up time, reads as X, or as
  // a seeded pattern where the simulator has two states (+ram_seed=N is mixed into the seed).
  // A write during the wake-up time is dropped.
  `include "hl_ram_sleep.vh"

  wire [31:0] word = {{(32 - ADDR_W) {1'b0}}, addr};

  wire read_lost = wake_left > 0 || written_count[addr] != sleep_count;

  always @(posedge clk) begin
    sleep_prev <= sleep;
    if (sleep && !sleep_prev) sleep_count <= sleep_count + 1;
    if (sleep) wake_left <= WAKE_CYCLES;
    else if (wake_left > 0) wake_left <= wake_left - 1;

    if (en && we && !sleep && wake_left == 0 && word < WORDS) written_count[addr] <= sleep_count;
    if (en && !we && !sleep && word < WORDS) begin
      lost_reg <= read_lost;
      if (read_lost) lost_word_reg <= four_state ? {WIDTH{1'bx}} : pattern(word, sleep_count);
    end
  end

  assign rdata = lost_reg ? lost_word_reg : array_rdata;
`endif

endmodule
