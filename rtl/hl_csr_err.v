`include "hl_defs.vh"

module hl_csr_err #(
    parameter IRQ_W = 6
) (
    input wire clk,
    input wire rst_n,

    // register writes from the APB decode
    input wire [`HL_APB_DATA_W-1:0] write_data,
    input wire [3:0] write_strobe,
    input wire write_irq_status,
    input wire write_irq_enable,
    input wire write_err_status,
    input wire write_err_corrected,
    input wire write_err_uncorrectable,

    // error reports, four banks then two write-back units
    input wire [`HL_NUM_BANKS-1:0] bank_err_valid,
    input wire [`HL_NUM_BANKS*`HL_ERR_TYPE_W-1:0] bank_err_type,
    input wire [`HL_NUM_BANKS*`HL_SET_LOG_W-1:0] bank_err_set,
    input wire [`HL_NUM_BANKS*`HL_WAY_LOG_W-1:0] bank_err_way,
    input wire [`HL_NUM_BANKS*2-1:0] bank_err_macro,
    input wire [`HL_NUM_BANKS*`HL_SYNDROME_W-1:0] bank_err_syndrome,
    input wire [`HL_NUM_BANKS*`HL_ADDR_W-1:0] bank_err_addr,
    input wire [`HL_NUM_BANKS-1:0] bank_err_addr_valid,
    input wire [`HL_NUM_MASTERS-1:0] wb_err_valid,
    input wire [`HL_NUM_MASTERS*`HL_ERR_TYPE_W-1:0] wb_err_type,
    input wire [`HL_NUM_MASTERS*`HL_ADDR_W-1:0] wb_err_addr,
    output wire error_seen,

    // completion events
    input wire mnt_done,
    input wire pwr_done,

    // register fields
    output wire [IRQ_W-1:0] irq_status,
    output wire [IRQ_W-1:0] irq_enable,
    output wire err_valid,
    output wire err_overflow,
    output wire [`HL_ERR_TYPE_W-1:0] err_type,
    output wire [`HL_BANK_W-1:0] err_bank,
    output wire [`HL_WAY_LOG_W-1:0] err_way,
    output wire [1:0] err_macro,
    output wire [`HL_SYNDROME_W-1:0] err_syndrome,
    output wire [`HL_SET_LOG_W-1:0] err_set,
    output wire [`HL_ADDR_W-1:0] err_addr,
    output wire err_addr_valid,
    output wire [31:0] err_corrected,
    output wire [31:0] err_uncorrectable,

    output wire irq
);

  localparam NUM_ERR_SOURCES = `HL_NUM_BANKS + `HL_NUM_MASTERS;

  // irq status bits
  localparam IRQ_ECC_CORRECTED = 0;
  localparam IRQ_ECC_UNCORRECTABLE = 1;
  localparam IRQ_MEM_READ_ERROR = 2;
  localparam IRQ_MEM_WRITE_ERROR = 3;
  localparam IRQ_MNT_DONE = 4;
  localparam IRQ_PWR_DONE = 5;

  wire [IRQ_W-1:0] write_ones = write_data[IRQ_W-1:0] & {IRQ_W{write_strobe[0]}};

  // error report fields per source, banks first
  reg [NUM_ERR_SOURCES-1:0] source_valid;
  reg [NUM_ERR_SOURCES*`HL_ERR_TYPE_W-1:0] source_type;
  integer i;

  always @* begin
    for (i = 0; i < `HL_NUM_BANKS; i = i + 1) begin
      source_valid[i] = bank_err_valid[i];
      source_type[i*`HL_ERR_TYPE_W+:`HL_ERR_TYPE_W] = bank_err_type[i*`HL_ERR_TYPE_W+:`HL_ERR_TYPE_W];
    end
    for (i = 0; i < `HL_NUM_MASTERS; i = i + 1) begin
      source_valid[`HL_NUM_BANKS+i] = wb_err_valid[i];
      source_type[(`HL_NUM_BANKS+i)*`HL_ERR_TYPE_W+:`HL_ERR_TYPE_W] =
          wb_err_type[i*`HL_ERR_TYPE_W+:`HL_ERR_TYPE_W];
    end
  end

  // classify and count this cycle's reports
  reg [2:0] error_count;
  reg [2:0] corrected_count;
  reg [2:0] uncorrectable_count;
  reg [IRQ_W-1:0] irq_set;
  reg [`HL_ERR_TYPE_W-1:0] report_type;
  integer j;

  always @* begin
    error_count = 3'd0;
    corrected_count = 3'd0;
    uncorrectable_count = 3'd0;
    irq_set = {IRQ_W{1'b0}};
    for (j = 0; j < NUM_ERR_SOURCES; j = j + 1) begin
      report_type = source_type[j*`HL_ERR_TYPE_W+:`HL_ERR_TYPE_W];
      if (source_valid[j]) begin
        error_count = error_count + 3'd1;
        case (report_type)
          `HL_ERR_TAG_CORRECTED, `HL_ERR_DATA_CORRECTED: begin
            corrected_count = corrected_count + 3'd1;
            irq_set[IRQ_ECC_CORRECTED] = 1'b1;
          end
          `HL_ERR_TAG_UNCORRECTABLE, `HL_ERR_DATA_UNCORRECTABLE: begin
            uncorrectable_count = uncorrectable_count + 3'd1;
            irq_set[IRQ_ECC_UNCORRECTABLE] = 1'b1;
          end
          `HL_ERR_MEM_READ: begin
            uncorrectable_count = uncorrectable_count + 3'd1;
            irq_set[IRQ_MEM_READ_ERROR] = 1'b1;
          end
          `HL_ERR_MEM_WRITE: begin
            uncorrectable_count = uncorrectable_count + 3'd1;
            irq_set[IRQ_MEM_WRITE_ERROR] = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // first report by source order, bank 0 first and write-back unit 1 last
  // write-back reports carry no bank, set, way, macro or syndrome
  reg [`HL_ERR_TYPE_W-1:0] first_type;
  reg [`HL_BANK_W-1:0] first_bank;
  reg [`HL_WAY_LOG_W-1:0] first_way;
  reg [1:0] first_macro;
  reg [`HL_SYNDROME_W-1:0] first_syndrome;
  reg [`HL_SET_LOG_W-1:0] first_set;
  reg [`HL_ADDR_W-1:0] first_addr;
  reg first_addr_valid;
  integer n;

  always @* begin
    first_type = `HL_ERR_NONE;
    first_bank = {`HL_BANK_W{1'b0}};
    first_way = {`HL_WAY_LOG_W{1'b0}};
    first_macro = 2'b0;
    first_syndrome = {`HL_SYNDROME_W{1'b0}};
    first_set = {`HL_SET_LOG_W{1'b0}};
    first_addr = {`HL_ADDR_W{1'b0}};
    first_addr_valid = 1'b0;
    for (n = `HL_NUM_MASTERS - 1; n >= 0; n = n - 1) begin
      if (wb_err_valid[n]) begin
        first_type = wb_err_type[n*`HL_ERR_TYPE_W+:`HL_ERR_TYPE_W];
        first_addr = wb_err_addr[n*`HL_ADDR_W+:`HL_ADDR_W];
        first_addr_valid = 1'b1;
      end
    end
    for (n = `HL_NUM_BANKS - 1; n >= 0; n = n - 1) begin
      if (bank_err_valid[n]) begin
        first_type = bank_err_type[n*`HL_ERR_TYPE_W+:`HL_ERR_TYPE_W];
        first_bank = n[`HL_BANK_W-1:0];
        first_way = bank_err_way[n*`HL_WAY_LOG_W+:`HL_WAY_LOG_W];
        first_macro = bank_err_macro[n*2+:2];
        first_syndrome = bank_err_syndrome[n*`HL_SYNDROME_W+:`HL_SYNDROME_W];
        first_set = bank_err_set[n*`HL_SET_LOG_W+:`HL_SET_LOG_W];
        first_addr = bank_err_addr[n*`HL_ADDR_W+:`HL_ADDR_W] & {`HL_ADDR_W{bank_err_addr_valid[n]}};
        first_addr_valid = bank_err_addr_valid[n];
      end
    end
  end

  // error log
  reg err_valid_reg;
  reg err_overflow_reg;
  reg [`HL_ERR_TYPE_W-1:0] err_type_reg;
  reg [`HL_BANK_W-1:0] err_bank_reg;
  reg [`HL_WAY_LOG_W-1:0] err_way_reg;
  reg [1:0] err_macro_reg;
  reg [`HL_SYNDROME_W-1:0] err_syndrome_reg;
  reg [`HL_SET_LOG_W-1:0] err_set_reg;
  reg [`HL_ADDR_W-1:0] err_addr_reg;
  reg err_addr_valid_reg;

  // A report in the cycle that software clears VALID is logged, because the
  // clear comes first in register order.
  wire clear_err_valid = write_err_status & write_ones[0];
  wire clear_err_overflow = write_err_status & write_ones[1];
  wire log_free = ~err_valid_reg | clear_err_valid;
  wire log_capture = log_free & (error_count != 3'd0);
  wire log_overflow = (error_count > 3'd1) | (~log_free & (error_count != 3'd0));

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_overflow_reg <= 1'b0;
      err_type_reg <= `HL_ERR_NONE;
      err_bank_reg <= {`HL_BANK_W{1'b0}};
      err_way_reg <= {`HL_WAY_LOG_W{1'b0}};
      err_macro_reg <= 2'b0;
      err_syndrome_reg <= {`HL_SYNDROME_W{1'b0}};
      err_set_reg <= {`HL_SET_LOG_W{1'b0}};
      err_addr_reg <= {`HL_ADDR_W{1'b0}};
      err_addr_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= log_capture | (err_valid_reg & ~clear_err_valid);
      err_overflow_reg <= log_overflow | (err_overflow_reg & ~clear_err_overflow);
      if (log_capture) begin
        err_type_reg <= first_type;
        err_bank_reg <= first_bank;
        err_way_reg <= first_way;
        err_macro_reg <= first_macro;
        err_syndrome_reg <= first_syndrome;
        err_set_reg <= first_set;
        err_addr_reg <= first_addr;
        err_addr_valid_reg <= first_addr_valid;
      end
    end
  end

  // error counts, one cycle behind the log
  reg [2:0] corrected_inc_reg;
  reg [2:0] uncorrectable_inc_reg;
  reg [31:0] err_corrected_reg;
  reg [31:0] err_uncorrectable_reg;

  wire [32:0] corrected_sum = {1'b0, err_corrected_reg} + {30'd0, corrected_inc_reg};
  wire [32:0] uncorrectable_sum = {1'b0, err_uncorrectable_reg} + {30'd0, uncorrectable_inc_reg};
  wire [31:0] corrected_saturated = corrected_sum[32] ? 32'hFFFF_FFFF : corrected_sum[31:0];
  wire [31:0] uncorrectable_saturated =
      uncorrectable_sum[32] ? 32'hFFFF_FFFF : uncorrectable_sum[31:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      corrected_inc_reg <= 3'd0;
      uncorrectable_inc_reg <= 3'd0;
      err_corrected_reg <= 32'd0;
      err_uncorrectable_reg <= 32'd0;
    end else begin
      corrected_inc_reg <= corrected_count;
      uncorrectable_inc_reg <= uncorrectable_count;
      err_corrected_reg <= write_err_corrected ? {29'd0, corrected_inc_reg} : corrected_saturated;
      err_uncorrectable_reg <=
          write_err_uncorrectable ? {29'd0, uncorrectable_inc_reg} : uncorrectable_saturated;
    end
  end

  // interrupt
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;

  wire [IRQ_W-1:0] irq_clear = write_irq_status ? write_ones : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_events = irq_set | ({{(IRQ_W - 1) {1'b0}}, mnt_done} << IRQ_MNT_DONE) |
      ({{(IRQ_W - 1) {1'b0}}, pwr_done} << IRQ_PWR_DONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      irq_status_reg <= irq_events | (irq_status_reg & ~irq_clear);
      if (write_irq_enable) irq_enable_reg <= write_data[IRQ_W-1:0];
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = rst_n && irq_reg;

  // register fields
  assign error_seen = error_count != 3'd0;
  assign err_valid = err_valid_reg;
  assign err_overflow = err_overflow_reg;
  assign err_type = err_type_reg;
  assign err_bank = err_bank_reg;
  assign err_way = err_way_reg;
  assign err_macro = err_macro_reg;
  assign err_syndrome = err_syndrome_reg;
  assign err_set = err_set_reg;
  assign err_addr = err_addr_reg;
  assign err_addr_valid = err_addr_valid_reg;
  assign err_corrected = err_corrected_reg;
  assign err_uncorrectable = err_uncorrectable_reg;
  assign irq_status = irq_status_reg;
  assign irq_enable = irq_enable_reg;

  wire unused_write_data = ^{write_data[`HL_APB_DATA_W-1:IRQ_W], write_strobe[3:1]};

endmodule
