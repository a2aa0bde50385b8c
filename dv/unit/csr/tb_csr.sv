`include "hl_defs.vh"

module tb;

  localparam NUM_BANKS = `HL_NUM_BANKS;
  localparam NUM_MASTERS = `HL_NUM_MASTERS;
  localparam NUM_COUNTERS = 7;
  localparam WATCHDOG = 100000;
  localparam NUM_SETS = 1024;
  localparam WB_SLOTS = 32;

  // register offsets
  localparam [11:0] ID = 12'h000;
  localparam [11:0] VERSION = 12'h004;
  localparam [11:0] CTRL = 12'h008;
  localparam [11:0] STATUS = 12'h00C;
  localparam [11:0] SIG_SRC = 12'h010;
  localparam [11:0] PARAMS = 12'h014;
  localparam [11:0] PART_MASK = 12'h020;
  localparam [11:0] IRQ_STATUS = 12'h040;
  localparam [11:0] IRQ_ENABLE = 12'h044;
  localparam [11:0] ERR_STATUS = 12'h050;
  localparam [11:0] ERR_INFO = 12'h054;
  localparam [11:0] ERR_SET = 12'h058;
  localparam [11:0] ERR_ADDR_LO = 12'h05C;
  localparam [11:0] ERR_ADDR_HI = 12'h060;
  localparam [11:0] ERR_CORRECTED = 12'h064;
  localparam [11:0] ERR_UNCORRECTABLE = 12'h068;
  localparam [11:0] INJ_CTRL = 12'h070;
  localparam [11:0] INJ_MASK_LO = 12'h074;
  localparam [11:0] INJ_MASK_HI = 12'h078;
  localparam [11:0] MNT_CTRL = 12'h080;
  localparam [11:0] MNT_STATUS = 12'h084;
  localparam [11:0] MNT_SETS = 12'h088;
  localparam [11:0] MNT_WAYS = 12'h08C;
  localparam [11:0] MNT_BASE_LO = 12'h090;
  localparam [11:0] MNT_BASE_HI = 12'h094;
  localparam [11:0] MNT_LIMIT_LO = 12'h098;
  localparam [11:0] MNT_LIMIT_HI = 12'h09C;
  localparam [11:0] PWR_CTRL = 12'h0A0;
  localparam [11:0] PWR_STATUS = 12'h0A4;
  localparam [11:0] CNT = 12'h100;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer cycle = 0;
  integer errors = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // APB, one select per unit under test
  reg [1:0] psel = 2'b00;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [11:0] paddr = 12'h0;
  reg [31:0] pwdata = 32'h0;
  reg [3:0] pstrb = 4'h0;
  wire [31:0] prdata[2];
  wire [1:0] pready;
  wire [1:0] pslverr;

  // stimulus toward the full-size unit
  reg init_done = 1'b0;
  reg [NUM_BANKS-1:0] inj_done = '0;
  reg [NUM_BANKS*`HL_EV_W-1:0] ev_pulse = '0;
  reg [NUM_BANKS*`HL_HIT_MACROS_W-1:0] ev_hit_macros = '0;
  reg [NUM_BANKS-1:0] bank_err_valid = '0;
  reg [NUM_BANKS*`HL_ERR_TYPE_W-1:0] bank_err_type = '0;
  reg [NUM_BANKS*`HL_SET_LOG_W-1:0] bank_err_set = '0;
  reg [NUM_BANKS*`HL_WAY_LOG_W-1:0] bank_err_way = '0;
  reg [NUM_BANKS*2-1:0] bank_err_macro = '0;
  reg [NUM_BANKS*`HL_SYNDROME_W-1:0] bank_err_syndrome = '0;
  reg [NUM_BANKS*`HL_ADDR_W-1:0] bank_err_addr = '0;
  reg [NUM_BANKS-1:0] bank_err_addr_valid = '0;
  reg [NUM_MASTERS-1:0] wb_err_valid = '0;
  reg [NUM_MASTERS*`HL_ERR_TYPE_W-1:0] wb_err_type = '0;
  reg [NUM_MASTERS*`HL_ADDR_W-1:0] wb_err_addr = '0;

  wire irq;
  wire [1:0] comp_mode;
  wire zero_en;
  wire pred_en;
  wire [3:0] sig_src;
  wire [4*16-1:0] part_mask;
  wire [NUM_BANKS-1:0] inj_arm;
  wire inj_target_data;
  wire [63:0] inj_mask;

  // maintenance channel toward the bank models
  wire [NUM_BANKS-1:0] mnt_valid;
  reg [NUM_BANKS-1:0] mnt_ready = '0;
  wire [NUM_BANKS*2-1:0] mnt_op;
  wire [NUM_BANKS-1:0] mnt_range;
  wire [NUM_BANKS-1:0] mnt_clear;
  wire [NUM_BANKS*`HL_LINE_ADDR_W-1:0] mnt_line_addr;
  wire [NUM_BANKS*10-1:0] mnt_set;
  wire [NUM_BANKS*4-1:0] mnt_way;
  reg [NUM_BANKS-1:0] mnt_passed = '0;
  reg [NUM_BANKS-1:0] mnt_error = '0;
  reg [NUM_MASTERS*WB_SLOTS-1:0] wb_busy = '0;
  reg [NUM_MASTERS*WB_SLOTS-1:0] wb_freed = '0;
  wire pwr_start;
  wire [15:0] pwr_ways_off;
  wire pwr_busy;
  wire pwr_done;
  wire sweep_start;
  wire sweep_clear;
  wire [15:0] sweep_ways;
  wire sweep_done;
  wire [15:0] way_off;
  wire [15:0] way_sleep;
  wire [15:0] ways_masked;

  hl_csr dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(psel[0]),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(prdata[0]),
      .s_apb_pready(pready[0]),
      .s_apb_pslverr(pslverr[0]),
      .irq(irq),
      .comp_mode(comp_mode),
      .zero_en(zero_en),
      .pred_en(pred_en),
      .sig_src(sig_src),
      .part_mask(part_mask),
      .init_done(init_done),
      .inj_arm(inj_arm),
      .inj_target_data(inj_target_data),
      .inj_mask(inj_mask),
      .inj_done(inj_done),
      .ev_pulse(ev_pulse),
      .ev_hit_macros(ev_hit_macros),
      .bank_err_valid(bank_err_valid),
      .bank_err_type(bank_err_type),
      .bank_err_set(bank_err_set),
      .bank_err_way(bank_err_way),
      .bank_err_macro(bank_err_macro),
      .bank_err_syndrome(bank_err_syndrome),
      .bank_err_addr(bank_err_addr),
      .bank_err_addr_valid(bank_err_addr_valid),
      .wb_err_valid(wb_err_valid),
      .wb_err_type(wb_err_type),
      .wb_err_addr(wb_err_addr),
      .mnt_valid(mnt_valid),
      .mnt_ready(mnt_ready),
      .mnt_op(mnt_op),
      .mnt_range(mnt_range),
      .mnt_clear(mnt_clear),
      .mnt_line_addr(mnt_line_addr),
      .mnt_set(mnt_set),
      .mnt_way(mnt_way),
      .mnt_passed(mnt_passed),
      .mnt_error(mnt_error),
      .wb_busy(wb_busy),
      .wb_freed(wb_freed),
      .pwr_start(pwr_start),
      .pwr_ways_off(pwr_ways_off),
      .pwr_busy(pwr_busy),
      .pwr_done(pwr_done),
      .sweep_start(sweep_start),
      .sweep_clear(sweep_clear),
      .sweep_ways(sweep_ways),
      .sweep_done(sweep_done),
      .way_off(way_off),
      .way_sleep(way_sleep),
      .ways_masked(ways_masked)
  );

  // way power sequencer, wired as at the top level
  hl_pwr_ways u_pwr_ways (
      .clk(clk),
      .rst_n(rst_n),
      .pwr_start(pwr_start),
      .pwr_ways_off(pwr_ways_off),
      .pwr_busy(pwr_busy),
      .pwr_done(pwr_done),
      .sweep_start(sweep_start),
      .sweep_clear(sweep_clear),
      .sweep_ways(sweep_ways),
      .sweep_done(sweep_done),
      .bank_drained({`HL_NUM_BANKS{1'b1}}),
      .way_off(way_off),
      .way_sleep(way_sleep),
      .ways_masked(ways_masked)
  );

  // smallest legal sizes
  wire [4*16-1:0] small_part_mask;
  wire small_pwr_start;
  wire [3:0] small_pwr_ways_off;
  wire small_pwr_busy;
  wire small_pwr_done;
  wire small_sweep_start;
  wire small_sweep_clear;
  wire [3:0] small_sweep_ways;
  wire small_sweep_done;
  wire [3:0] small_way_off;
  wire [3:0] small_way_sleep;
  wire [3:0] small_ways_masked;

  hl_csr #(
      .NUM_SETS (2),
      .NUM_WAYS (4),
      .NUM_MSHRS(2)
  ) dut_small (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(psel[1]),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(prdata[1]),
      .s_apb_pready(pready[1]),
      .s_apb_pslverr(pslverr[1]),
      .irq(),
      .comp_mode(),
      .zero_en(),
      .pred_en(),
      .sig_src(),
      .part_mask(small_part_mask),
      .init_done(1'b1),
      .inj_arm(),
      .inj_target_data(),
      .inj_mask(),
      .inj_done(4'd0),
      .ev_pulse('0),
      .ev_hit_macros('0),
      .bank_err_valid(4'd0),
      .bank_err_type('0),
      .bank_err_set('0),
      .bank_err_way('0),
      .bank_err_macro('0),
      .bank_err_syndrome('0),
      .bank_err_addr('0),
      .bank_err_addr_valid(4'd0),
      .wb_err_valid(2'd0),
      .wb_err_type('0),
      .wb_err_addr('0),
      .mnt_valid(),
      .mnt_ready(4'd0),
      .mnt_op(),
      .mnt_range(),
      .mnt_clear(),
      .mnt_line_addr(),
      .mnt_set(),
      .mnt_way(),
      .mnt_passed(4'd0),
      .mnt_error(4'd0),
      .wb_busy('0),
      .wb_freed('0),
      .pwr_start(small_pwr_start),
      .pwr_ways_off(small_pwr_ways_off),
      .pwr_busy(small_pwr_busy),
      .pwr_done(small_pwr_done),
      .sweep_start(small_sweep_start),
      .sweep_clear(small_sweep_clear),
      .sweep_ways(small_sweep_ways),
      .sweep_done(small_sweep_done),
      .way_off(small_way_off),
      .way_sleep(small_way_sleep),
      .ways_masked(small_ways_masked)
  );

  hl_pwr_ways #(
      .NUM_WAYS(4)
  ) u_small_pwr_ways (
      .clk(clk),
      .rst_n(rst_n),
      .pwr_start(small_pwr_start),
      .pwr_ways_off(small_pwr_ways_off),
      .pwr_busy(small_pwr_busy),
      .pwr_done(small_pwr_done),
      .sweep_start(small_sweep_start),
      .sweep_clear(small_sweep_clear),
      .sweep_ways(small_sweep_ways),
      .sweep_done(small_sweep_done),
      .bank_drained({`HL_NUM_BANKS{1'b1}}),
      .way_off(small_way_off),
      .way_sleep(small_way_sleep),
      .ways_masked(small_ways_masked)
  );

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // Inputs are driven at the falling edge so that a transfer can follow the
  // previous one at once without two nonblocking writes to PSEL in one step.
  task automatic apb(input int unit, input bit write, input [11:0] address, input [31:0] data,
                     input [3:0] strobe, output [31:0] read_data, output bit slave_error);
    int waited;
    if (clk) @(negedge clk);
    psel = 2'b01 << unit;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : 32'h0;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready[unit] && waited < 16);
    check(pready[unit], $sformatf("no PREADY at %03h", address));
    check(waited == 1, $sformatf("wait state at %03h", address));
    read_data   = prdata[unit];
    slave_error = pslverr[unit];
    @(negedge clk);
    psel = 2'b00;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_reg(input [11:0] address, input [31:0] data, input [3:0] strobe = 4'hF);
    logic [31:0] unused_data;
    bit slave_error;
    apb(0, 1'b1, address, data, strobe, unused_data, slave_error);
    check(!slave_error, $sformatf("PSLVERR on write to %03h", address));
  endtask

  task automatic read_reg(input [11:0] address, output [31:0] data);
    bit slave_error;
    apb(0, 1'b0, address, 32'h0, 4'h0, data, slave_error);
    check(!slave_error, $sformatf("PSLVERR on read of %03h", address));
  endtask

  task automatic expect_reg(input [11:0] address, input [31:0] expected, input string name);
    logic [31:0] data;
    read_reg(address, data);
    check(data === expected, $sformatf(
          "%s at %03h read %08h, expected %08h", name, address, data, expected));
  endtask

  task automatic expect_small(input [11:0] address, input [31:0] expected, input string name);
    logic [31:0] data;
    bit slave_error;
    apb(1, 1'b0, address, 32'h0, 4'h0, data, slave_error);
    check(!slave_error && data === expected, $sformatf(
          "small %s read %08h, expected %08h", name, data, expected));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // one report per source, held for one cycle
  task automatic bank_error(input int bank, input [3:0] err_type, input [9:0] set, input [3:0] way,
                            input [1:0] macro, input [8:0] syndrome, input [39:0] address,
                            input bit address_valid);
    bank_err_valid[bank] <= 1'b1;
    bank_err_type[bank*4+:4] <= err_type;
    bank_err_set[bank*10+:10] <= set;
    bank_err_way[bank*4+:4] <= way;
    bank_err_macro[bank*2+:2] <= macro;
    bank_err_syndrome[bank*9+:9] <= syndrome;
    bank_err_addr[bank*40+:40] <= address;
    bank_err_addr_valid[bank] <= address_valid;
  endtask

  task automatic wb_error(input int master, input [3:0] err_type, input [39:0] address);
    wb_err_valid[master] <= 1'b1;
    wb_err_type[master*4+:4] <= err_type;
    wb_err_addr[master*40+:40] <= address;
  endtask

  task automatic end_errors;
    @(posedge clk);
    bank_err_valid <= '0;
    wb_err_valid   <= '0;
    @(posedge clk);
  endtask

  function automatic [31:0] info(input [3:0] err_type, input [1:0] bank, input [3:0] way,
                                 input [1:0] macro, input [8:0] syndrome);
    info = {7'd0, syndrome, 2'd0, macro, way, 2'd0, bank, err_type};
  endfunction

  // snapshot of every writable register, for unmapped writes
  localparam [11:0] WRITABLE[14] = '{
      CTRL,
      SIG_SRC,
      PART_MASK,
      PART_MASK + 12'h4,
      PART_MASK + 12'h8,
      PART_MASK + 12'hC,
      IRQ_ENABLE,
      INJ_CTRL,
      INJ_MASK_LO,
      INJ_MASK_HI,
      CNT,
      CNT + 12'h018,
      CNT + 12'h060,
      CNT + 12'h078
  };

  task automatic snapshot(output logic [31:0] values[14]);
    for (int i = 0; i < 14; i++) read_reg(WRITABLE[i], values[i]);
  endtask

  // tests
  task automatic test_reset_values;
    expect_reg(ID, 32'h484C_4C43, "ID");
    expect_reg(VERSION, 32'h0001_0000, "VERSION");
    expect_reg(CTRL, 32'h0000_000C, "CTRL");
    expect_reg(STATUS, 32'h0, "STATUS");
    expect_reg(SIG_SRC, 32'h0, "SIG_SRC");
    expect_reg(PARAMS, {10'd0, 6'd31, 3'd0, 5'd15, 8'd10}, "PARAMS");
    for (int p = 0; p < 4; p++) expect_reg(PART_MASK + 12'(4 * p), 32'h0000_FFFF, "PART_MASK");
    expect_reg(IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_reg(IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    expect_reg(ERR_STATUS, 32'h0, "ERR_STATUS");
    expect_reg(ERR_INFO, 32'h0, "ERR_INFO");
    expect_reg(ERR_SET, 32'h0, "ERR_SET");
    expect_reg(ERR_ADDR_LO, 32'h0, "ERR_ADDR_LO");
    expect_reg(ERR_ADDR_HI, 32'h0, "ERR_ADDR_HI");
    expect_reg(ERR_CORRECTED, 32'h0, "ERR_CORRECTED");
    expect_reg(ERR_UNCORRECTABLE, 32'h0, "ERR_UNCORRECTABLE");
    expect_reg(INJ_CTRL, 32'h0, "INJ_CTRL");
    expect_reg(INJ_MASK_LO, 32'h0, "INJ_MASK_LO");
    expect_reg(INJ_MASK_HI, 32'h0, "INJ_MASK_HI");
    for (int b = 0; b < NUM_BANKS; b++)
      for (int k = 0; k < NUM_COUNTERS; k++) expect_reg(CNT + 12'(32 * b + 4 * k), 32'h0, "CNT");
    check(comp_mode == 2'd0 && zero_en && pred_en, "CTRL outputs after reset");
    check(sig_src == 4'h0 && part_mask == {4{16'hFFFF}}, "port controls after reset");
    check(inj_arm == 4'h0 && !inj_target_data && inj_mask == 64'h0, "injection after reset");
    check(!irq, "irq after reset");

    expect_small(PARAMS, {10'd0, 6'd1, 3'd0, 5'd3, 8'd1}, "PARAMS");
    expect_small(PART_MASK + 12'h8, 32'h0000_000F, "PART_MASK");
    check(small_part_mask == {4{16'h000F}}, "small part_mask after reset");
  endtask

  task automatic test_read_write;
    logic [31:0] data;
    bit slave_error;

    write_reg(CTRL, 32'hFFFF_FFF1);
    expect_reg(CTRL, 32'h1, "CTRL");
    check(comp_mode == 2'd1 && !zero_en && !pred_en, "CTRL outputs");
    write_reg(CTRL, 32'h0000_000E);
    expect_reg(CTRL, 32'hE, "CTRL");
    check(comp_mode == 2'd2 && zero_en && pred_en, "CTRL outputs");
    write_reg(CTRL, 32'hC);

    write_reg(SIG_SRC, 32'hFFFF_FFF5);
    expect_reg(SIG_SRC, 32'h5, "SIG_SRC");
    check(sig_src == 4'h5, "sig_src output");
    write_reg(SIG_SRC, 32'hA);
    @(posedge clk);
    check(sig_src == 4'hA, "sig_src output");

    for (int p = 0; p < 4; p++) write_reg(PART_MASK + 12'(4 * p), 32'hABCD_0000 | (32'h1111 << p));
    for (int p = 0; p < 4; p++) begin
      expect_reg(PART_MASK + 12'(4 * p), 32'h1111 << p, "PART_MASK");
      check(part_mask[16*p+:16] == 16'(32'h1111 << p), "part_mask output");
    end

    write_reg(IRQ_ENABLE, 32'hFFFF_FFC0);
    expect_reg(IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    write_reg(IRQ_ENABLE, 32'hFFFF_FFF0);
    expect_reg(IRQ_ENABLE, 32'h30, "IRQ_ENABLE");
    write_reg(IRQ_ENABLE, 32'h9);
    expect_reg(IRQ_ENABLE, 32'h9, "IRQ_ENABLE");
    write_reg(IRQ_ENABLE, 32'h0);

    write_reg(INJ_MASK_LO, 32'hDEAD_BEEF);
    write_reg(INJ_MASK_HI, 32'h0123_4567);
    expect_reg(INJ_MASK_LO, 32'hDEAD_BEEF, "INJ_MASK_LO");
    expect_reg(INJ_MASK_HI, 32'h0123_4567, "INJ_MASK_HI");
    check(inj_mask == 64'h0123_4567_DEAD_BEEF, "inj_mask output");
    write_reg(INJ_CTRL, 32'hFFFF_FFCE);
    expect_reg(INJ_CTRL, 32'h0000_0002, "INJ_CTRL");
    check(inj_target_data && inj_arm == 4'h0, "INJ_CTRL outputs");
    write_reg(INJ_CTRL, 32'h0);

    for (int b = 0; b < NUM_BANKS; b++)
      for (int k = 0; k < NUM_COUNTERS; k++)
        write_reg(CNT + 12'(32 * b + 4 * k), {8'hC0, 8'(b), 8'(k), 8'h5A});
    for (int b = 0; b < NUM_BANKS; b++)
      for (int k = 0; k < NUM_COUNTERS; k++)
        expect_reg(CNT + 12'(32 * b + 4 * k), {8'hC0, 8'(b), 8'(k), 8'h5A}, "CNT");

    // strobes
    write_reg(INJ_MASK_LO, 32'h1122_3344, 4'b0101);
    expect_reg(INJ_MASK_LO, 32'hDE22_BE44, "INJ_MASK_LO strobed");
    write_reg(CNT + 12'h024, 32'hFFFF_FFFF, 4'b1000);
    expect_reg(CNT + 12'h024, 32'hFF01_015A, "CNT strobed");
    write_reg(PART_MASK, 32'hFFFF_FFFF, 4'b0010);
    expect_reg(PART_MASK, 32'h0000_FF11, "PART_MASK strobed");
    write_reg(CTRL, 32'h0000_0001, 4'b1110);
    expect_reg(CTRL, 32'hC, "CTRL without byte 0");
    write_reg(INJ_MASK_HI, 32'hFFFF_FFFF, 4'b0000);
    expect_reg(INJ_MASK_HI, 32'h0123_4567, "INJ_MASK_HI with no strobe");

    // read-only registers ignore writes
    write_reg(ID, 32'h0);
    write_reg(VERSION, 32'h0);
    write_reg(STATUS, 32'h1);
    write_reg(PARAMS, 32'h0);
    write_reg(ERR_INFO, 32'hFFFF_FFFF);
    write_reg(ERR_SET, 32'hFFFF_FFFF);
    write_reg(ERR_ADDR_LO, 32'hFFFF_FFFF);
    write_reg(ERR_ADDR_HI, 32'hFFFF_FFFF);
    expect_reg(ID, 32'h484C_4C43, "ID after write");
    expect_reg(VERSION, 32'h0001_0000, "VERSION after write");
    expect_reg(STATUS, 32'h0, "STATUS after write");
    expect_reg(PARAMS, {10'd0, 6'd31, 3'd0, 5'd15, 8'd10}, "PARAMS after write");
    expect_reg(ERR_INFO, 32'h0, "ERR_INFO after write");
    expect_reg(ERR_ADDR_HI, 32'h0, "ERR_ADDR_HI after write");

    // ways above NUM_WAYS
    apb(1, 1'b1, PART_MASK + 12'h4, 32'hFFFF_FFF5, 4'hF, data, slave_error);
    check(!slave_error, "small PART_MASK write");
    expect_small(PART_MASK + 12'h4, 32'h5, "PART_MASK");
    check(small_part_mask[16+:16] == 16'h5, "small part_mask output");

    // status
    init_done <= 1'b1;
    @(posedge clk);
    expect_reg(STATUS, 32'h1, "STATUS.INIT_DONE");
    init_done <= 1'b0;
    @(posedge clk);
    expect_reg(STATUS, 32'h0, "STATUS.INIT_DONE low");
  endtask

  task automatic test_unmapped;
    localparam int COUNT = 16;
    logic [11:0] unmapped[COUNT] = '{
        12'h018,
        12'h01C,
        12'h030,
        12'h03C,
        12'h048,
        12'h04C,
        12'h06C,
        12'h07C,
        12'h0A8,
        12'h0FC,
        12'h11C,
        12'h17C,
        12'h180,
        12'h200,
        12'h800,
        12'hFFC
    };
    logic [31:0] saved[14];
    logic [31:0] current[14];
    logic [31:0] data;
    bit slave_error;

    snapshot(saved);
    for (int i = 0; i < COUNT; i++) begin
      apb(0, 1'b0, unmapped[i], 32'h0, 4'h0, data, slave_error);
      check(slave_error, $sformatf("no PSLVERR on read of %03h", unmapped[i]));
      check(data == 32'h0, $sformatf("unmapped read of %03h gave %08h", unmapped[i], data));
      apb(0, 1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, data, slave_error);
      check(slave_error, $sformatf("no PSLVERR on write to %03h", unmapped[i]));
    end
    snapshot(current);
    for (int i = 0; i < 14; i++)
      check(saved[i] == current[i], $sformatf(
            "register %03h changed by an unmapped write", WRITABLE[i]));

    // byte lanes [1:0] of the address are ignored
    expect_reg(ID + 12'h3, 32'h484C_4C43, "ID at an unaligned address");
    apb(0, 1'b0, CNT + 12'h01F, 32'h0, 4'h0, data, slave_error);
    check(slave_error, "no PSLVERR at 0x11F");
  endtask

  task automatic test_irq;
    write_reg(IRQ_STATUS, 32'hF);
    bank_error(1, `HL_ERR_TAG_CORRECTED, 10'd0, 4'd0, 2'd0, 9'd0, 40'd0, 1'b0);
    end_errors();
    expect_reg(IRQ_STATUS, 32'h1, "IRQ_STATUS tag corrected");
    bank_error(3, `HL_ERR_DATA_UNCORRECTABLE, 10'd0, 4'd0, 2'd0, 9'd0, 40'd0, 1'b0);
    wb_error(1, `HL_ERR_MEM_READ, 40'h12_3456_7800);
    end_errors();
    expect_reg(IRQ_STATUS, 32'h7, "IRQ_STATUS three types");
    wb_error(0, `HL_ERR_MEM_WRITE, 40'h00_0000_0040);
    end_errors();
    expect_reg(IRQ_STATUS, 32'hF, "IRQ_STATUS all types");
    check(!irq, "irq with nothing enabled");

    write_reg(IRQ_ENABLE, 32'h4);
    idle(2);
    check(irq, "irq with MEM_READ_ERROR enabled");
    write_reg(IRQ_STATUS, 32'hB);
    expect_reg(IRQ_STATUS, 32'h4, "IRQ_STATUS after W1C of 0xB");
    check(irq, "irq held by the bit left");
    write_reg(IRQ_STATUS, 32'h4, 4'b0000);
    expect_reg(IRQ_STATUS, 32'h4, "IRQ_STATUS after W1C with no strobe");
    write_reg(IRQ_STATUS, 32'h4);
    idle(2);
    check(!irq, "irq after W1C");
    expect_reg(IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");

    // a report in the cycle of the clear sets the bit again
    write_reg(IRQ_ENABLE, 32'h1);
    bank_error(0, `HL_ERR_DATA_CORRECTED, 10'd0, 4'd0, 2'd0, 9'd0, 40'd0, 1'b0);
    end_errors();
    fork
      write_reg(IRQ_STATUS, 32'h1);
      begin
        @(posedge clk);
        bank_error(0, `HL_ERR_DATA_CORRECTED, 10'd0, 4'd0, 2'd0, 9'd0, 40'd0, 1'b0);
        @(posedge clk);
        bank_err_valid <= '0;
      end
    join
    @(posedge clk);
    expect_reg(IRQ_STATUS, 32'h1, "IRQ_STATUS set and cleared together");
    check(irq, "irq after set and clear together");
    write_reg(IRQ_STATUS, 32'hF);
    write_reg(IRQ_ENABLE, 32'h0);
    idle(2);
    check(!irq, "irq disabled");
  endtask

  task automatic clear_log;
    write_reg(ERR_STATUS, 32'h3);
    write_reg(ERR_CORRECTED, 32'h0);
    write_reg(ERR_UNCORRECTABLE, 32'h0);
    write_reg(IRQ_STATUS, 32'hF);
  endtask

  task automatic test_error_log;
    clear_log();
    expect_reg(ERR_CORRECTED, 32'h0, "ERR_CORRECTED cleared");
    expect_reg(ERR_UNCORRECTABLE, 32'h0, "ERR_UNCORRECTABLE cleared");
    expect_reg(ERR_STATUS, 32'h0, "ERR_STATUS cleared");

    // first error in full
    bank_error(2, `HL_ERR_DATA_CORRECTED, 10'h2A5, 4'd9, 2'd3, 9'h1C3, 40'hAB_CDEF_0123, 1'b1);
    end_errors();
    expect_reg(ERR_STATUS, 32'h1, "ERR_STATUS after one error");
    expect_reg(ERR_INFO, info(4'd3, 2'd2, 4'd9, 2'd3, 9'h1C3), "ERR_INFO");
    expect_reg(ERR_SET, 32'h2A5, "ERR_SET");
    expect_reg(ERR_ADDR_LO, 32'hCDEF_0123, "ERR_ADDR_LO");
    expect_reg(ERR_ADDR_HI, 32'h8000_00AB, "ERR_ADDR_HI");
    expect_reg(ERR_CORRECTED, 32'h1, "ERR_CORRECTED");

    // a second error only counts and overflows
    bank_error(1, `HL_ERR_TAG_UNCORRECTABLE, 10'h001, 4'd1, 2'd0, 9'h003, 40'h0, 1'b0);
    end_errors();
    expect_reg(ERR_STATUS, 32'h3, "ERR_STATUS overflow");
    expect_reg(ERR_INFO, info(4'd3, 2'd2, 4'd9, 2'd3, 9'h1C3), "ERR_INFO kept");
    expect_reg(ERR_SET, 32'h2A5, "ERR_SET kept");
    expect_reg(ERR_UNCORRECTABLE, 32'h1, "ERR_UNCORRECTABLE");

    // clearing OVERFLOW alone keeps the log
    write_reg(ERR_STATUS, 32'h2);
    expect_reg(ERR_STATUS, 32'h1, "ERR_STATUS after clearing OVERFLOW");
    expect_reg(ERR_INFO, info(4'd3, 2'd2, 4'd9, 2'd3, 9'h1C3), "ERR_INFO kept");

    // freed log takes the next error, address unknown
    write_reg(ERR_STATUS, 32'h1);
    expect_reg(ERR_STATUS, 32'h0, "ERR_STATUS freed");
    bank_error(0, `HL_ERR_TAG_CORRECTED, 10'h3FF, 4'd15, 2'd0, 9'h07F, 40'hFF_FFFF_FFFF, 1'b0);
    end_errors();
    expect_reg(ERR_STATUS, 32'h1, "ERR_STATUS second log");
    expect_reg(ERR_INFO, info(4'd1, 2'd0, 4'd15, 2'd0, 9'h07F), "ERR_INFO tag");
    expect_reg(ERR_SET, 32'h3FF, "ERR_SET tag");
    expect_reg(ERR_ADDR_LO, 32'h0, "ERR_ADDR_LO unknown");
    expect_reg(ERR_ADDR_HI, 32'h0, "ERR_ADDR_HI unknown");

    // simultaneous reports: lowest bank first, write-back units last, all counted
    write_reg(ERR_STATUS, 32'h3);
    wb_error(0, `HL_ERR_MEM_WRITE, 40'h11_2233_4440);
    bank_error(3, `HL_ERR_DATA_UNCORRECTABLE, 10'h011, 4'd2, 2'd1, 9'h101, 40'h01_0000_0000, 1'b1);
    bank_error(2, `HL_ERR_TAG_CORRECTED, 10'h022, 4'd3, 2'd0, 9'h00F, 40'h02_0000_0000, 1'b1);
    end_errors();
    expect_reg(ERR_STATUS, 32'h3, "ERR_STATUS after three at once");
    expect_reg(ERR_INFO, info(4'd1, 2'd2, 4'd3, 2'd0, 9'h00F), "ERR_INFO picks bank 2");
    expect_reg(ERR_SET, 32'h022, "ERR_SET picks bank 2");
    expect_reg(ERR_ADDR_HI, 32'h8000_0002, "ERR_ADDR_HI picks bank 2");
    expect_reg(ERR_CORRECTED, 32'h3, "ERR_CORRECTED after three at once");
    expect_reg(ERR_UNCORRECTABLE, 32'h3, "ERR_UNCORRECTABLE after three at once");

    // write-back report, address known, bank fields zero
    write_reg(ERR_STATUS, 32'h3);
    wb_error(1, `HL_ERR_MEM_READ, 40'h9A_BCDE_F040);
    wb_error(0, `HL_ERR_MEM_WRITE, 40'h00_0000_0080);
    end_errors();
    expect_reg(ERR_INFO, info(4'd6, 2'd0, 4'd0, 2'd0, 9'h0), "ERR_INFO picks unit 0");
    expect_reg(ERR_ADDR_LO, 32'h0000_0080, "ERR_ADDR_LO write-back");
    expect_reg(ERR_ADDR_HI, 32'h8000_0000, "ERR_ADDR_HI write-back");
    expect_reg(ERR_SET, 32'h0, "ERR_SET write-back");
    expect_reg(ERR_UNCORRECTABLE, 32'h5, "ERR_UNCORRECTABLE write-back");

    // a report in the cycle that VALID is cleared is logged
    fork
      write_reg(ERR_STATUS, 32'h3);
      begin
        @(posedge clk);
        bank_error(1, `HL_ERR_DATA_UNCORRECTABLE, 10'h155, 4'd5, 2'd2, 9'h0AA, 40'h0, 1'b0);
        @(posedge clk);
        bank_err_valid <= '0;
      end
    join
    @(posedge clk);
    expect_reg(ERR_STATUS, 32'h1, "ERR_STATUS report at clear");
    expect_reg(ERR_INFO, info(4'd4, 2'd1, 4'd5, 2'd2, 9'h0AA), "ERR_INFO report at clear");

    // RC with any value
    write_reg(ERR_CORRECTED, 32'hFFFF_FFFF);
    expect_reg(ERR_CORRECTED, 32'h0, "ERR_CORRECTED after RC");
    write_reg(ERR_UNCORRECTABLE, 32'h1234_5678, 4'b0001);
    expect_reg(ERR_UNCORRECTABLE, 32'h0, "ERR_UNCORRECTABLE after RC");

    // saturation, starting near the top
    dut.u_err.err_corrected_reg = 32'hFFFF_FFFE;
    for (int i = 0; i < 3; i++) begin
      bank_error(i, `HL_ERR_TAG_CORRECTED, 10'd0, 4'd0, 2'd0, 9'd0, 40'd0, 1'b0);
    end
    end_errors();
    expect_reg(ERR_CORRECTED, 32'hFFFF_FFFF, "ERR_CORRECTED saturates");
    bank_error(0, `HL_ERR_DATA_CORRECTED, 10'd0, 4'd0, 2'd0, 9'd0, 40'd0, 1'b0);
    end_errors();
    expect_reg(ERR_CORRECTED, 32'hFFFF_FFFF, "ERR_CORRECTED stays saturated");
    clear_log();
  endtask

  task automatic test_injection;
    write_reg(INJ_MASK_LO, 32'h0000_0003);
    write_reg(INJ_MASK_HI, 32'h8000_0000);
    write_reg(INJ_CTRL, 32'h0000_0023);
    expect_reg(INJ_CTRL, 32'h23, "INJ_CTRL armed");
    check(inj_arm == 4'b0100 && inj_target_data, "inj_arm for bank 2");
    check(inj_mask == 64'h8000_0000_0000_0003, "inj_mask");

    // done from another bank is ignored
    inj_done <= 4'b1011;
    @(posedge clk);
    inj_done <= 4'b0000;
    @(posedge clk);
    check(inj_arm == 4'b0100, "ARM kept on done from other banks");
    expect_reg(INJ_CTRL, 32'h23, "INJ_CTRL still armed");

    inj_done <= 4'b0100;
    @(posedge clk);
    inj_done <= 4'b0000;
    @(posedge clk);
    check(inj_arm == 4'b0000, "ARM cleared by done");
    expect_reg(INJ_CTRL, 32'h22, "INJ_CTRL after done");

    // tag target, bank 0
    write_reg(INJ_CTRL, 32'h0000_0001);
    @(posedge clk);
    check(inj_arm == 4'b0001 && !inj_target_data, "inj_arm for bank 0, tag");
    inj_done <= 4'b0001;
    @(posedge clk);
    inj_done <= 4'b0000;
    @(posedge clk);
    expect_reg(INJ_CTRL, 32'h0, "INJ_CTRL after tag done");

    // software disarm
    write_reg(INJ_CTRL, 32'h0000_0031);
    @(posedge clk);
    check(inj_arm == 4'b1000, "inj_arm for bank 3");
    write_reg(INJ_CTRL, 32'h0000_0030);
    @(posedge clk);
    check(inj_arm == 4'b0000, "inj_arm after disarm");
  endtask

  task automatic test_counters;
    int expected[NUM_BANKS][NUM_COUNTERS];
    logic [31:0] data;

    for (int b = 0; b < NUM_BANKS; b++)
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        write_reg(CNT + 12'(32 * b + 4 * k), 32'h0);
        expected[b][k] = 0;
      end

    for (int t = 0; t < 200; t++) begin
      logic [31:0] random_pulse;
      logic [31:0] random_macros;
      logic [NUM_BANKS*`HL_EV_W-1:0] pulse;
      logic [NUM_BANKS*`HL_HIT_MACROS_W-1:0] macros;
      random_pulse = $urandom;
      random_macros = $urandom;
      pulse = random_pulse[NUM_BANKS*`HL_EV_W-1:0];
      macros = random_macros[NUM_BANKS*`HL_HIT_MACROS_W-1:0];
      ev_pulse <= pulse;
      ev_hit_macros <= macros;
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int k = 0; k < `HL_EV_W; k++) expected[b][k] += int'(pulse[b*`HL_EV_W+k]);
        expected[b][6] += int'(macros[b*`HL_HIT_MACROS_W+:`HL_HIT_MACROS_W]);
      end
      @(posedge clk);
    end
    ev_pulse <= '0;
    ev_hit_macros <= '0;
    idle(3);

    for (int b = 0; b < NUM_BANKS; b++)
      for (int k = 0; k < NUM_COUNTERS; k++)
        expect_reg(CNT + 12'(32 * b + 4 * k), 32'(expected[b][k]), $sformatf("CNT[%0d][%0d]", b, k
                   ));

    // wrap
    write_reg(CNT + 12'h060, 32'hFFFF_FFFF);
    write_reg(CNT + 12'h078, 32'hFFFF_FFFE);
    ev_pulse[3*`HL_EV_W+0] <= 1'b1;
    ev_hit_macros[3*`HL_HIT_MACROS_W+:`HL_HIT_MACROS_W] <= 3'd4;
    @(posedge clk);
    ev_pulse <= '0;
    ev_hit_macros <= '0;
    idle(3);
    expect_reg(CNT + 12'h060, 32'h0, "CNT[3][0] wraps");
    expect_reg(CNT + 12'h078, 32'h2, "CNT[3][6] wraps");
    read_reg(CNT + 12'h064, data);
    check(data == 32'(expected[3][1]), "CNT[3][1] untouched by the wrap");
  endtask

  task automatic test_reset_again;
    write_reg(CTRL, 32'h1);
    write_reg(IRQ_ENABLE, 32'hF);
    write_reg(INJ_CTRL, 32'h11);
    bank_error(0, `HL_ERR_TAG_CORRECTED, 10'd1, 4'd1, 2'd1, 9'd1, 40'd1, 1'b1);
    end_errors();
    idle(2);
    check(irq && inj_arm == 4'b0010, "state before reset");
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    check(!irq && !pready[0] && inj_arm == 4'h0, "outputs in the first cycle after reset");
    @(posedge clk);
    expect_reg(CTRL, 32'hC, "CTRL after second reset");
    expect_reg(ERR_STATUS, 32'h0, "ERR_STATUS after second reset");
    expect_reg(ERR_INFO, 32'h0, "ERR_INFO after second reset");
    expect_reg(IRQ_STATUS, 32'h0, "IRQ_STATUS after second reset");
    expect_reg(INJ_CTRL, 32'h0, "INJ_CTRL after second reset");
  endtask

  // behavioural banks: an accepted operation passes pass_delay cycles later
  typedef struct packed {
    logic range;
    logic clear;
    logic [1:0] op;
    logic [`HL_LINE_ADDR_W-1:0] line_addr;
    logic [9:0] set;
    logic [3:0] way;
  } mnt_record_t;

  mnt_record_t received[NUM_BANKS][$];
  int pass_due[NUM_BANKS][$];
  int passed_count[NUM_BANKS] = '{0, 0, 0, 0};
  int ready_period[NUM_BANKS] = '{1, 1, 1, 1};
  bit ready_random = 1'b0;
  int pass_delay = 5;
  int error_bank = -1;

  // write-backs allocated by the passes of one bank, freed wb_delay cycles later
  int wb_bank = -1;
  int wb_delay = 100;
  int wb_slot_next = 0;
  int wb_arm[$];
  int wb_free_cycle[$];
  int wb_free_slot[$];
  int wb_drop[$];

  int last_freed_cycle = 0;
  int mnt_done_cycle = 0;
  int model_slot;
  int pwr_done_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) pass_due[b].delete();
      wb_arm.delete();
      wb_free_cycle.delete();
      wb_free_slot.delete();
      wb_drop.delete();
      mnt_passed <= '0;
      mnt_error <= '0;
      wb_busy <= '0;
      wb_freed <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (mnt_valid[b] && mnt_ready[b]) begin
          received[b].push_back('{mnt_range[b], mnt_clear[b], mnt_op[b*2+:2],
                                mnt_line_addr[b*`HL_LINE_ADDR_W+:`HL_LINE_ADDR_W],
                                mnt_set[b*10+:10], mnt_way[b*4+:4]});
          pass_due[b].push_back(cycle + pass_delay);
          if (mnt_clear[b])
            check(!way_sleep[mnt_way[b*4+:4]] && way_off[mnt_way[b*4+:4]],
                  "clear operation sent to a way that is asleep or already on");
        end
        mnt_passed[b] <= 1'b0;
        mnt_error[b]  <= 1'b0;
        if (pass_due[b].size() != 0 && pass_due[b][0] <= cycle) begin
          void'(pass_due[b].pop_front());
          mnt_passed[b] <= 1'b1;
          mnt_error[b]  <= b == error_bank;
          passed_count[b]++;
          if (b == wb_bank) begin
            wb_arm.push_back(wb_slot_next);
            wb_slot_next = (wb_slot_next + 1) % (NUM_MASTERS * WB_SLOTS);
          end
        end
      end

      // A write-back shows in wb_busy one cycle after its pass, the latest
      // the interface allows.
      wb_freed <= '0;
      while (wb_drop.size() != 0) begin
        model_slot = wb_drop.pop_front();
        wb_busy[model_slot] <= 1'b0;
      end
      while (wb_arm.size() != 0) begin
        model_slot = wb_arm.pop_front();
        wb_busy[model_slot] <= 1'b1;
        wb_free_cycle.push_back(cycle + wb_delay);
        wb_free_slot.push_back(model_slot);
      end
      while (wb_free_cycle.size() != 0 && wb_free_cycle[0] <= cycle) begin
        model_slot = wb_free_slot.pop_front();
        void'(wb_free_cycle.pop_front());
        wb_freed[model_slot] <= 1'b1;
        wb_drop.push_back(model_slot);
      end
    end
  end

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      mnt_ready[b] <= ready_random ? ($urandom % 4 != 0) : (cycle % ready_period[b] == 0);
    end
    if (|wb_freed) last_freed_cycle <= cycle;
    if (dut.mnt_done) mnt_done_cycle <= cycle;
    if (dut.pwr_done) pwr_done_cycle <= cycle;
  end

  function automatic int bank_of(input logic [31:0] superblock);
    logic [1:0] bank = 2'b00;
    for (int field = 0; field < 16; field++) bank ^= superblock[2*field+:2];
    return int'(bank);
  endfunction

  task automatic clear_model;
    for (int b = 0; b < NUM_BANKS; b++) begin
      received[b].delete();
      ready_period[b] = 1;
    end
    ready_random = 1'b0;
    pass_delay = 5;
    error_bank = -1;
    wb_bank = -1;
    write_reg(MNT_STATUS, 32'h3);
    write_reg(IRQ_STATUS, 32'h3F);
  endtask

  task automatic set_range(input logic [31:0] base, input logic [31:0] limit);
    write_reg(MNT_BASE_LO, {base[23:0], 8'h00});
    write_reg(MNT_BASE_HI, {24'd0, base[31:24]});
    write_reg(MNT_LIMIT_LO, {limit[23:0], 8'h00});
    write_reg(MNT_LIMIT_HI, {24'd0, limit[31:24]});
  endtask

  task automatic wait_idle(input [11:0] address, input string name);
    logic [31:0] data;
    int polls = 0;
    do begin
      read_reg(address, data);
      polls++;
    end while (data[31] && polls < 20000);
    check(!data[31], $sformatf("%s did not complete", name));
  endtask

  task automatic expect_range_ops(input logic [31:0] base, input logic [31:0] limit,
                                  input logic [1:0] op);
    logic [31:0] expected[NUM_BANKS][$];
    for (logic [32:0] s = {1'b0, base}; s <= {1'b0, limit}; s++)
      expected[bank_of(s[31:0])].push_back(s[31:0]);
    for (int b = 0; b < NUM_BANKS; b++) begin
      check(received[b].size() == expected[b].size(), $sformatf(
            "bank %0d received %0d range operations, expected %0d",
            b,
            received[b].size(),
            expected[b].size()
            ));
      for (int i = 0; i < received[b].size() && i < expected[b].size(); i++) begin
        check(
            received[b][i].range && !received[b][i].clear && received[b][i].op == op &&
                  received[b][i].line_addr == {expected[b][i], 2'b00},
            $sformatf(
            "bank %0d range operation %0d: line %09h op %0d, expected superblock %08h",
            b,
            i,
            received[b][i].line_addr,
            received[b][i].op,
            expected[b][i]
            ));
      end
    end
  endtask

  task automatic expect_set_way_ops(input logic [3:0] banks, input int first, input int last,
                                    input logic [15:0] ways, input logic [1:0] op, input bit clear,
                                    input int offset = 0);
    for (int b = 0; b < NUM_BANKS; b++) begin
      int count = 0;
      if (banks[b]) begin
        for (int set = first; set <= last; set++) begin
          for (int way = 0; way < 16; way++) begin
            if (ways[way]) begin
              int i = offset + count;
              if (i < received[b].size())
                check(
                    !received[b][i].range && received[b][i].clear == clear &&
                          (clear || received[b][i].op == op) && int'(received[b][i].set) == set &&
                          int'(received[b][i].way) == way,
                    $sformatf(
                    "bank %0d operation %0d: set %0d way %0d, expected set %0d way %0d",
                    b,
                    i,
                    received[b][i].set,
                    received[b][i].way,
                    set,
                    way
                    ));
              count++;
            end
          end
        end
      end
      check(received[b].size() >= offset + count, $sformatf(
            "bank %0d received %0d operations, expected %0d", b, received[b].size() - offset, count
            ));
    end
  endtask

  task automatic start_mnt(input logic [1:0] op, input bit range);
    write_reg(MNT_CTRL, 32'h8000_0000 | (32'(range) << 2) | 32'(op));
  endtask

  task automatic test_mnt_registers;
    logic [31:0] data;
    bit slave_error;
    expect_reg(MNT_CTRL, 32'h0, "MNT_CTRL");
    expect_reg(MNT_STATUS, 32'h0, "MNT_STATUS");
    expect_reg(MNT_SETS, 32'h0, "MNT_SETS");
    expect_reg(MNT_WAYS, 32'h0, "MNT_WAYS");
    expect_reg(MNT_BASE_LO, 32'h0, "MNT_BASE_LO");
    expect_reg(MNT_BASE_HI, 32'h0, "MNT_BASE_HI");
    expect_reg(MNT_LIMIT_LO, 32'h0, "MNT_LIMIT_LO");
    expect_reg(MNT_LIMIT_HI, 32'h0, "MNT_LIMIT_HI");
    expect_reg(PWR_CTRL, 32'h0, "PWR_CTRL");
    expect_reg(PWR_STATUS, 32'h0, "PWR_STATUS");
    check(way_off == 16'h0 && way_sleep == 16'h0, "ways on and awake after reset");

    write_reg(MNT_SETS, 32'hFFFF_FFFF);
    expect_reg(MNT_SETS, 32'h03FF_03FF, "MNT_SETS");
    write_reg(MNT_SETS, 32'h0123_0456, 4'b0101);
    expect_reg(MNT_SETS, 32'h0323_0356, "MNT_SETS strobed");
    write_reg(MNT_WAYS, 32'hFFFF_FFFF);
    expect_reg(MNT_WAYS, 32'h000F_FFFF, "MNT_WAYS");
    write_reg(MNT_BASE_LO, 32'hFFFF_FFFF);
    write_reg(MNT_BASE_HI, 32'hFFFF_FFFF);
    write_reg(MNT_LIMIT_LO, 32'h1234_5678);
    write_reg(MNT_LIMIT_HI, 32'hFFFF_FF9A);
    expect_reg(MNT_BASE_LO, 32'hFFFF_FF00, "MNT_BASE_LO");
    expect_reg(MNT_BASE_HI, 32'h0000_00FF, "MNT_BASE_HI");
    expect_reg(MNT_LIMIT_LO, 32'h1234_5600, "MNT_LIMIT_LO");
    expect_reg(MNT_LIMIT_HI, 32'h0000_009A, "MNT_LIMIT_HI");
    write_reg(MNT_CTRL, 32'h7FFF_FFFF);
    expect_reg(MNT_CTRL, 32'h0000_0007, "MNT_CTRL without START");
    write_reg(MNT_STATUS, 32'h3);
    expect_reg(MNT_STATUS, 32'h0, "MNT_STATUS after W1C");
    write_reg(PWR_CTRL, 32'h7FFF_FFFF);
    expect_reg(PWR_CTRL, 32'h0000_FFFF, "PWR_CTRL without START");
    write_reg(PWR_STATUS, 32'hFFFF_FFFF);
    expect_reg(PWR_STATUS, 32'h0, "PWR_STATUS after write");
    check(way_off == 16'h0 && way_sleep == 16'h0, "ways on without START");

    apb(1, 1'b1, MNT_SETS, 32'hFFFF_FFFF, 4'hF, data, slave_error);
    expect_small(MNT_SETS, 32'h0001_0001, "MNT_SETS");
    apb(1, 1'b1, MNT_WAYS, 32'hFFFF_FFFF, 4'hF, data, slave_error);
    expect_small(MNT_WAYS, 32'h000F_000F, "MNT_WAYS");
    apb(1, 1'b1, PWR_CTRL, 32'h0000_FFFF, 4'hF, data, slave_error);
    expect_small(PWR_CTRL, 32'h0000_000F, "PWR_CTRL");

    write_reg(MNT_CTRL, 32'h0);
    write_reg(MNT_SETS, 32'h0);
    write_reg(MNT_WAYS, 32'h0);
    set_range(32'h0, 32'h0);
    write_reg(PWR_CTRL, 32'h0);
  endtask

  task automatic test_range_command;
    logic [31:0] base = 32'h00AB_CDE2;
    logic [31:0] limit = 32'h00AB_CDE2 + 32'd13;
    logic [31:0] data;
    clear_model();
    pass_delay = 20;
    set_range(base, limit);
    start_mnt(2'd1, 1'b1);
    read_reg(MNT_CTRL, data);
    check(data == 32'h8000_0005, $sformatf("MNT_CTRL while running read %08h", data));
    wait_idle(MNT_CTRL, "range command");
    expect_range_ops(base, limit, 2'd1);
    expect_reg(IRQ_STATUS, 32'h10, "IRQ_STATUS.MNT_DONE after a range command");
    expect_reg(MNT_STATUS, 32'h0, "MNT_STATUS after a clean range command");

    // the highest superblocks, crossing the top of the address space
    clear_model();
    ready_random = 1'b1;
    base = 32'hFFFF_FFF3;
    limit = 32'hFFFF_FFFF;
    set_range(base, limit);
    start_mnt(2'd3, 1'b1);
    wait_idle(MNT_CTRL, "range command at the top");
    expect_range_ops(base, limit, 2'd3);

    // a range of one superblock
    clear_model();
    base  = 32'h0012_3457;
    limit = base;
    set_range(base, limit);
    start_mnt(2'd2, 1'b1);
    wait_idle(MNT_CTRL, "range command of one superblock");
    expect_range_ops(base, limit, 2'd2);
  endtask

  task automatic test_range_slow_bank;
    logic [31:0] base = 32'h0000_4000;
    logic [31:0] limit = 32'h0000_403F;
    clear_model();
    ready_period[2] = 8;
    set_range(base, limit);
    start_mnt(2'd3, 1'b1);
    wait_idle(MNT_CTRL, "range command with a slow bank");
    expect_range_ops(base, limit, 2'd3);

    clear_model();
    ready_random = 1'b1;
    base = 32'h0765_4321;
    limit = 32'h0765_4321 + 32'd101;
    set_range(base, limit);
    start_mnt(2'd2, 1'b1);
    wait_idle(MNT_CTRL, "range command with random ready");
    expect_range_ops(base, limit, 2'd2);
  endtask

  task automatic test_empty_commands;
    clear_model();
    set_range(32'h0000_1000, 32'h0000_0FFF);
    start_mnt(2'd3, 1'b1);
    wait_idle(MNT_CTRL, "empty range");
    expect_reg(IRQ_STATUS, 32'h10, "IRQ_STATUS.MNT_DONE after an empty range");

    write_reg(MNT_SETS, {6'd0, 10'd4, 6'd0, 10'd5});
    write_reg(MNT_WAYS, 32'h000F_FFFF);
    start_mnt(2'd1, 1'b0);
    wait_idle(MNT_CTRL, "set and way command with FIRST above LAST");
    write_reg(MNT_SETS, {6'd0, 10'd5, 6'd0, 10'd4});
    write_reg(MNT_WAYS, 32'h000F_0000);
    start_mnt(2'd1, 1'b0);
    wait_idle(MNT_CTRL, "set and way command with no way");
    write_reg(MNT_WAYS, 32'h0000_FFFF);
    start_mnt(2'd1, 1'b0);
    wait_idle(MNT_CTRL, "set and way command with no bank");
    for (int b = 0; b < NUM_BANKS; b++)
      check(received[b].size() == 0, $sformatf("empty command sent an operation to bank %0d", b));
    expect_reg(IRQ_STATUS, 32'h10, "IRQ_STATUS.MNT_DONE after empty commands");
  endtask

  task automatic test_set_way_command;
    clear_model();
    ready_random = 1'b1;
    write_reg(MNT_SETS, {6'd0, 10'd5, 6'd0, 10'd3});
    write_reg(MNT_WAYS, {12'd0, 4'b1010, 16'hA005});
    start_mnt(2'd2, 1'b0);
    // the scope was sampled at the start
    write_reg(MNT_WAYS, 32'h000F_FFFF);
    wait_idle(MNT_CTRL, "set and way command");
    expect_set_way_ops(4'b1010, 3, 5, 16'hA005, 2'd2, 1'b0);
    check(received[0].size() == 0 && received[2].size() == 0, "operation to a bank outside BANKS");
    check(received[1].size() == 12 && received[3].size() == 12, "set and way operation count");

    // every set of one bank
    clear_model();
    write_reg(MNT_SETS, {6'd0, 10'd1023, 6'd0, 10'd0});
    write_reg(MNT_WAYS, {12'd0, 4'b0100, 16'h8001});
    start_mnt(2'd3, 1'b0);
    wait_idle(MNT_CTRL, "set and way command over every set");
    expect_set_way_ops(4'b0100, 0, 1023, 16'h8001, 2'd3, 1'b0);
    check(received[2].size() == 2048, "operations of the whole-bank command");
  endtask

  task automatic test_rejected;
    logic [31:0] data;
    clear_model();
    write_reg(MNT_CTRL, 32'h8000_0004);
    expect_reg(MNT_STATUS, 32'h2, "REJECTED after START with OP 0");
    expect_reg(MNT_CTRL, 32'h0000_0004, "nothing started with OP 0");
    write_reg(MNT_STATUS, 32'h2);

    pass_delay   = 40;
    ready_period = '{4, 4, 4, 4};
    set_range(32'h0000_2000, 32'h0000_21FF);
    start_mnt(2'd1, 1'b1);
    start_mnt(2'd2, 1'b0);
    expect_reg(MNT_STATUS, 32'h2, "REJECTED after a second START");
    expect_reg(MNT_CTRL, 32'h8000_0002, "fields written by a rejected START");
    write_reg(MNT_STATUS, 32'h2);
    write_reg(PWR_CTRL, 32'h8000_00F0);
    expect_reg(MNT_STATUS, 32'h2, "REJECTED after a power START during a command");
    expect_reg(PWR_CTRL, 32'h0000_00F0, "WAYS_OFF written by a rejected power START");
    wait_idle(MNT_CTRL, "command after rejected STARTs");
    expect_range_ops(32'h0000_2000, 32'h0000_21FF, 2'd1);
    expect_reg(PWR_STATUS, 32'h0, "no power change after a rejected START");
    check(way_off == 16'h0, "no way off after a rejected START");
    write_reg(MNT_STATUS, 32'h2);
    expect_reg(MNT_STATUS, 32'h0, "REJECTED cleared");
    write_reg(PWR_CTRL, 32'h0);
  endtask

  task automatic test_writeback_tracking;
    clear_model();
    wb_bank  = 0;
    wb_delay = 300;
    set_range(32'h0000_3000, 32'h0000_3007);
    start_mnt(2'd1, 1'b1);
    wait_idle(MNT_CTRL, "command with write-backs");
    check(passed_count[0] > 0 && last_freed_cycle > 0, "no write-back tracked");
    check(mnt_done_cycle > last_freed_cycle, $sformatf(
          "command completed in cycle %0d before its last write-back at %0d",
          mnt_done_cycle,
          last_freed_cycle
          ));
    expect_range_ops(32'h0000_3000, 32'h0000_3007, 2'd1);

    // a write-back still open from the command before is waited for too
    clear_model();
    wb_bank  = 1;
    wb_delay = 400;
    set_range(32'h0000_3100, 32'h0000_3103);
    start_mnt(2'd3, 1'b1);
    idle(30);
    wb_bank = -1;
    wait_idle(MNT_CTRL, "command with one long write-back");
    check(mnt_done_cycle > last_freed_cycle, "command completed before an open write-back");
  endtask

  task automatic test_mnt_errors;
    clear_model();
    error_bank = 1;
    set_range(32'h0000_5000, 32'h0000_5007);
    start_mnt(2'd1, 1'b1);
    wait_idle(MNT_CTRL, "command with mnt_error");
    expect_reg(MNT_STATUS, 32'h1, "ERROR after mnt_error");
    write_reg(MNT_STATUS, 32'h1);
    expect_reg(MNT_STATUS, 32'h0, "ERROR cleared");

    clear_model();
    bank_error(3, `HL_ERR_TAG_CORRECTED, 10'd0, 4'd0, 2'd0, 9'd0, 40'd0, 1'b0);
    end_errors();
    expect_reg(MNT_STATUS, 32'h0, "no ERROR from an error outside a command");
    pass_delay = 60;
    set_range(32'h0000_5100, 32'h0000_5103);
    start_mnt(2'd1, 1'b1);
    wb_error(1, `HL_ERR_MEM_WRITE, 40'h00_0000_0040);
    end_errors();
    wait_idle(MNT_CTRL, "command with a logged error");
    expect_reg(MNT_STATUS, 32'h1, "ERROR after an error logged during the command");
    clear_log();
    clear_model();
  endtask

  task automatic test_power;
    logic [31:0] data;
    clear_model();
    for (int p = 0; p < 4; p++) write_reg(PART_MASK + 12'(4 * p), 32'hFFFF);

    // power down ways 1 and 2
    write_reg(PWR_CTRL, 32'h8000_0006);
    check(part_mask == {4{16'hFFF9}}, "ways going down still in the masks after the START write");
    expect_reg(PART_MASK + 12'h8, 32'hFFFF, "PART_MASK reads as written");
    read_reg(PWR_CTRL, data);
    check(data == 32'h8000_0006, $sformatf("PWR_CTRL while running read %08h", data));
    read_reg(MNT_CTRL, data);
    check(!data[31], "MNT_CTRL.START set by a power change");
    check(way_off == 16'h0 && way_sleep == 16'h0, "ways off before their sweep");
    wait_idle(PWR_CTRL, "power-down");
    expect_set_way_ops(4'b1111, 0, NUM_SETS - 1, 16'h0006, 2'd3, 1'b0);
    for (int b = 0; b < NUM_BANKS; b++) check(received[b].size() == 2048, "power-down sweep count");
    expect_reg(PWR_STATUS, 32'h6, "PWR_STATUS after power-down");
    check(way_off == 16'h6 && way_sleep == 16'h6, "way state after power-down");
    check(part_mask == {4{16'hFFF9}}, "masks after power-down");
    expect_reg(IRQ_STATUS, 32'h20, "IRQ_STATUS.PWR_DONE after power-down");
    write_reg(IRQ_STATUS, 32'h20);

    // a set and way command leaves the ways that are off out
    clear_model();
    write_reg(MNT_SETS, {6'd0, 10'd9, 6'd0, 10'd8});
    write_reg(MNT_WAYS, {12'd0, 4'b0001, 16'h0007});
    start_mnt(2'd3, 1'b0);
    wait_idle(MNT_CTRL, "set and way command with ways off");
    expect_set_way_ops(4'b0001, 8, 9, 16'h0001, 2'd3, 1'b0);
    check(received[0].size() == 2, "ways off left out of a command");

    // power up way 1, the clears see it awake and still off
    clear_model();
    write_reg(PWR_CTRL, 32'h8000_0004);
    check(part_mask == {4{16'hFFF9}}, "way powering up back in the masks before its clears");
    wait_idle(PWR_CTRL, "power-up");
    expect_set_way_ops(4'b1111, 0, NUM_SETS - 1, 16'h0002, 2'd0, 1'b1);
    for (int b = 0; b < NUM_BANKS; b++) check(received[b].size() == 1024, "power-up clear count");
    expect_reg(PWR_STATUS, 32'h4, "PWR_STATUS after power-up");
    check(way_off == 16'h4 && way_sleep == 16'h4, "way state after power-up");
    check(part_mask == {4{16'hFFFB}}, "masks after power-up");
    expect_reg(IRQ_STATUS, 32'h20, "IRQ_STATUS.PWR_DONE after power-up");

    // no change
    clear_model();
    write_reg(PWR_CTRL, 32'h8000_0004);
    wait_idle(PWR_CTRL, "power change with no change");
    expect_reg(IRQ_STATUS, 32'h20, "IRQ_STATUS.PWR_DONE after no change");
    for (int b = 0; b < NUM_BANKS; b++) check(received[b].size() == 0, "no-change operations");

    // way 0 down and way 2 up in one change, the power-down first
    clear_model();
    ready_random = 1'b1;
    write_reg(PWR_CTRL, 32'h8000_0001);
    check(part_mask == {4{16'hFFFA}}, "masks at a mixed change");
    wait_idle(PWR_CTRL, "mixed power change");
    expect_set_way_ops(4'b1111, 0, NUM_SETS - 1, 16'h0001, 2'd3, 1'b0);
    expect_set_way_ops(4'b1111, 0, NUM_SETS - 1, 16'h0004, 2'd0, 1'b1, NUM_SETS);
    for (int b = 0; b < NUM_BANKS; b++) check(received[b].size() == 2048, "mixed change count");
    expect_reg(PWR_STATUS, 32'h1, "PWR_STATUS after the mixed change");
    check(part_mask == {4{16'hFFFE}}, "masks after the mixed change");

    // a mask write keeps the ways that are off out
    write_reg(PART_MASK + 12'h4, 32'h0000_0003);
    check(part_mask[16+:16] == 16'h0002, "PART_MASK write with a way off");
    write_reg(PART_MASK + 12'h4, 32'h0000_FFFF);

    clear_model();
    write_reg(PWR_CTRL, 32'h8000_0000);
    wait_idle(PWR_CTRL, "power-up of every way");
    expect_reg(PWR_STATUS, 32'h0, "PWR_STATUS after every way is up");
    check(way_off == 16'h0 && way_sleep == 16'h0 && part_mask == {4{16'hFFFF}},
          "way state after every way is up");

    // every way down, then every way up in one change
    clear_model();
    write_reg(PWR_CTRL, 32'h8000_FFFF);
    wait_idle(PWR_CTRL, "power-down of every way");
    expect_reg(PWR_STATUS, 32'hFFFF, "PWR_STATUS after every way is down");
    check(way_off == 16'hFFFF && way_sleep == 16'hFFFF && part_mask == {4{16'h0000}},
          "way state after every way is down");
    clear_model();
    write_reg(PWR_CTRL, 32'h8000_0000);
    wait_idle(PWR_CTRL, "power-up from every way off");
    expect_set_way_ops(4'b1111, 0, NUM_SETS - 1, 16'hFFFF, 2'd0, 1'b1);
    expect_reg(PWR_STATUS, 32'h0, "PWR_STATUS after power-up from every way off");
    check(way_off == 16'h0 && way_sleep == 16'h0 && part_mask == {4{16'hFFFF}},
          "way state after power-up from every way off");
    write_reg(IRQ_STATUS, 32'h3F);
  endtask

  task automatic test_reset_in_command;
    logic [31:0] data;
    clear_model();
    pass_delay = 30;
    set_range(32'h0001_0000, 32'h0001_0FFF);
    start_mnt(2'd3, 1'b1);
    idle(50);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(mnt_valid == '0, "operations offered after reset");
    expect_reg(MNT_CTRL, 32'h0, "MNT_CTRL after reset in a command");

    clear_model();
    write_reg(PWR_CTRL, 32'h8000_0030);
    idle(200);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    expect_reg(PWR_CTRL, 32'h0, "PWR_CTRL after reset in a power change");
    expect_reg(PWR_STATUS, 32'h0, "PWR_STATUS after reset in a power change");
    check(way_off == 16'h0 && way_sleep == 16'h0 && part_mask == {4{16'hFFFF}},
          "way state after reset in a power change");
    idle(40);
    check(mnt_valid == '0, "operations after reset in a power change");
  endtask


  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_reset_values();
    test_read_write();
    test_unmapped();
    test_irq();
    test_error_log();
    test_injection();
    test_counters();
    test_mnt_registers();
    test_range_command();
    test_range_slow_bank();
    test_empty_commands();
    test_set_way_command();
    test_rejected();
    test_writeback_tracking();
    test_mnt_errors();
    test_power();
    test_reset_in_command();
    test_reset_again();

    if (errors != 0) $error("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

endmodule
