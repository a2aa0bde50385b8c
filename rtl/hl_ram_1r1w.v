`include "hl_defs.vh"

module hl_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter WAKE_CYCLES = `HL_RAM_WAKE_CYCLES
) (
    input wire clk,
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire sleep
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;
  localparam NUM_MACROS = 3;

  // macro table: depth, width, area in 0.001 um2
  function integer macro_depth;
    input integer kind;
    case (kind)
      0: macro_depth = 128;
      1: macro_depth = 64;
      default: macro_depth = 32;
    endcase
  endfunction

  function integer macro_width;
    input integer kind;
    case (kind)
      0: macro_width = 64;
      1: macro_width = 64;
      default: macro_width = 46;
    endcase
  endfunction

  function integer macro_area;
    input integer kind;
    case (kind)
      0: macro_area = 275188;
      1: macro_area = 229324;
      default: macro_area = 82413;
    endcase
  endfunction

  `include "hl_ram_tiling.vh"

  wire [WIDTH-1:0] array_rdata;

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en && !sleep) mem[wr_addr] <= wr_data;
      end

      // read by compare when the depth is no power of two, so no read passes the last word
      if (DEPTH == (1 << ADDR_W)) begin : g_index
        always @(posedge clk) begin
          if (rd_en && !sleep) rd_data_reg <= mem[rd_addr];
        end
      end else begin : g_compare
        integer index;
        always @(posedge clk) begin
          if (rd_en && !sleep) begin
            for (index = 0; index < DEPTH; index = index + 1) begin
              if (rd_addr == index[ADDR_W-1:0]) rd_data_reg <= mem[index];
            end
          end
        end
      end

      assign array_rdata = rd_data_reg;
    end else begin : g_macros
      localparam MACRO = best_macro(0);
      localparam MACRO_DEPTH = macro_depth(MACRO);
      localparam MACRO_WIDTH = macro_width(MACRO);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
      localparam PAD_W = COLUMNS * MACRO_WIDTH - WIDTH;

      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [ROW_W-1:0] rd_row;
      wire [ROW_W-1:0] wr_row;
      wire [COLUMNS*MACRO_WIDTH-1:0] wide_wr_data;
      wire [COLUMNS*MACRO_WIDTH-1:0] wide_wr_mask;
      wire [COLUMNS*MACRO_WIDTH-1:0] row_rd_data[0:ROWS-1];

      // address split into macro row and word
      if (ROWS > 1) begin : g_rows
        reg [ROW_W-1:0] rd_row_reg;

        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
        assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];

        // row of the last read picks the output
        always @(posedge clk) begin
          if (rd_en && !sleep) rd_row_reg <= rd_row;
        end

        assign array_rdata = row_rd_data[rd_row_reg][WIDTH-1:0];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_short
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_row = 1'b0;
        assign wr_row = 1'b0;
        assign array_rdata = row_rd_data[0][WIDTH-1:0];
      end else begin : g_single
        assign macro_rd_addr = rd_addr;
        assign macro_wr_addr = wr_addr;
        assign rd_row = 1'b0;
        assign wr_row = 1'b0;
        assign array_rdata = row_rd_data[0][WIDTH-1:0];
      end

      // unused macro bits written as zero
      if (PAD_W > 0) begin : g_pad
        assign wide_wr_data = {{PAD_W{1'b0}}, wr_data};
        assign wide_wr_mask = {{PAD_W{1'b0}}, {WIDTH{1'b1}}};
      end else begin : g_no_pad
        assign wide_wr_data = wr_data;
        assign wide_wr_mask = {WIDTH{1'b1}};
      end

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row_index;
        wire read_select = rd_en && !sleep && (rd_row == ROW_ID);
        wire write_select = wr_en && !sleep && (wr_row == ROW_ID);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] macro_wr_data = wide_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] macro_wr_mask = wide_wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] macro_rd_data;
          assign row_rd_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd_data;
          case (MACRO)
            0: begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (read_select),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(macro_rd_data),
                  .wclk     (clk),
                  .wen_in   (write_select),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (macro_wr_data),
                  .wmask_in (macro_wr_mask)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (read_select),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(macro_rd_data),
                  .wclk     (clk),
                  .wen_in   (write_select),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (macro_wr_data),
                  .wmask_in (macro_wr_mask)
              );
            end
            default:
            begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .ren_in   (read_select),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(macro_rd_data),
                  .wclk     (clk),
                  .wen_in   (write_select),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (macro_wr_data),
                  .wmask_in (macro_wr_mask)
              );
            end
          endcase
        end
      end
    end
  endgenerate

`ifdef SYNTHESIS
  assign rd_data = array_rdata;
`else
  // simulation model of sleep
  // A word not written since the latest sleep, or read during the wake-up time, reads as X, or as
  // a seeded pattern where the simulator has two states (+ram_seed=N is mixed into the seed).
  // A write during the wake-up time is dropped.
  `include "hl_ram_sleep.vh"

  wire [31:0] read_word = {{(32 - ADDR_W) {1'b0}}, rd_addr};
  wire [31:0] write_word = {{(32 - ADDR_W) {1'b0}}, wr_addr};

  wire read_lost = wake_left > 0 || written_count[rd_addr] != sleep_count;

  always @(posedge clk) begin
    sleep_prev <= sleep;
    if (sleep && !sleep_prev) sleep_count <= sleep_count + 1;
    if (sleep) wake_left <= WAKE_CYCLES;
    else if (wake_left > 0) wake_left <= wake_left - 1;

    if (wr_en && !sleep && wake_left == 0 && write_word < WORDS)
      written_count[wr_addr] <= sleep_count;
    if (rd_en && !sleep && read_word < WORDS) begin
      lost_reg <= read_lost;
      if (read_lost) lost_word_reg <= four_state ? {WIDTH{1'bx}} : pattern(read_word, sleep_count);
    end
  end

  assign rd_data = lost_reg ? lost_word_reg : array_rdata;
`endif

endmodule
