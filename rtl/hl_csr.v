`include "hl_defs.vh"

module hl_csr #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter NUM_MSHRS = 32,
    parameter WB_SLOTS = 32,
    parameter SET_W = (NUM_SETS > 1) ? $clog2(NUM_SETS) : 1,
    parameter WAY_W = (NUM_WAYS > 1) ? $clog2(NUM_WAYS) : 1
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`HL_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`HL_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire [`HL_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,

    output wire irq,

    // control
    output wire [1:0] comp_mode,
    output wire zero_en,
    output wire pred_en,
    output wire [`HL_NUM_PORTS-1:0] sig_src,
    output wire [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_mask,
    input wire init_done,

    // error injection, one arm per bank
    output wire [`HL_NUM_BANKS-1:0] inj_arm,
    output wire inj_target_data,
    output wire [`HL_INJ_MASK_W-1:0] inj_mask,
    input wire [`HL_NUM_BANKS-1:0] inj_done,

    // counter events per bank
    input wire [`HL_NUM_BANKS*`HL_EV_W-1:0] ev_pulse,
    input wire [`HL_NUM_BANKS*`HL_HIT_MACROS_W-1:0] ev_hit_macros,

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

    // maintenance channel, one per bank
    output wire [`HL_NUM_BANKS-1:0] mnt_valid,
    input wire [`HL_NUM_BANKS-1:0] mnt_ready,
    output wire [`HL_NUM_BANKS*2-1:0] mnt_op,
    output wire [`HL_NUM_BANKS-1:0] mnt_range,
    output wire [`HL_NUM_BANKS-1:0] mnt_clear,
    output wire [`HL_NUM_BANKS*`HL_LINE_ADDR_W-1:0] mnt_line_addr,
    output wire [`HL_NUM_BANKS*SET_W-1:0] mnt_set,
    output wire [`HL_NUM_BANKS*WAY_W-1:0] mnt_way,
    input wire [`HL_NUM_BANKS-1:0] mnt_passed,
    input wire [`HL_NUM_BANKS-1:0] mnt_error,

    // write-back slots of both write-back units
    input wire [`HL_NUM_MASTERS*WB_SLOTS-1:0] wb_busy,
    input wire [`HL_NUM_MASTERS*WB_SLOTS-1:0] wb_freed,

    // power unit, PWR_CTRL and the sweeps it runs through the generator
    output wire pwr_start,
    output wire [NUM_WAYS-1:0] pwr_ways_off,
    input wire pwr_busy,
    input wire pwr_done,
    input wire sweep_start,
    input wire sweep_clear,
    input wire [NUM_WAYS-1:0] sweep_ways,
    output wire sweep_done,
    input wire [NUM_WAYS-1:0] way_off,
    input wire [NUM_WAYS-1:0] way_sleep,
    input wire [NUM_WAYS-1:0] ways_masked
);

  // register map
  localparam [9:0] WORD_ID = 10'h000;
  localparam [9:0] WORD_VERSION = 10'h001;
  localparam [9:0] WORD_CTRL = 10'h002;
  localparam [9:0] WORD_STATUS = 10'h003;
  localparam [9:0] WORD_SIG_SRC = 10'h004;
  localparam [9:0] WORD_PARAMS = 10'h005;
  localparam [9:0] WORD_PART_MASK = 10'h008;
  localparam [9:0] WORD_IRQ_STATUS = 10'h010;
  localparam [9:0] WORD_IRQ_ENABLE = 10'h011;
  localparam [9:0] WORD_ERR_STATUS = 10'h014;
  localparam [9:0] WORD_ERR_INFO = 10'h015;
  localparam [9:0] WORD_ERR_SET = 10'h016;
  localparam [9:0] WORD_ERR_ADDR_LO = 10'h017;
  localparam [9:0] WORD_ERR_ADDR_HI = 10'h018;
  localparam [9:0] WORD_ERR_CORRECTED = 10'h019;
  localparam [9:0] WORD_ERR_UNCORRECTABLE = 10'h01A;
  localparam [9:0] WORD_INJ_CTRL = 10'h01C;
  localparam [9:0] WORD_INJ_MASK_LO = 10'h01D;
  localparam [9:0] WORD_INJ_MASK_HI = 10'h01E;
  localparam [9:0] WORD_MNT_CTRL = 10'h020;
  localparam [9:0] WORD_MNT_STATUS = 10'h021;
  localparam [9:0] WORD_MNT_SETS = 10'h022;
  localparam [9:0] WORD_MNT_WAYS = 10'h023;
  localparam [9:0] WORD_MNT_BASE_LO = 10'h024;
  localparam [9:0] WORD_MNT_BASE_HI = 10'h025;
  localparam [9:0] WORD_MNT_LIMIT_LO = 10'h026;
  localparam [9:0] WORD_MNT_LIMIT_HI = 10'h027;
  localparam [9:0] WORD_PWR_CTRL = 10'h028;
  localparam [9:0] WORD_PWR_STATUS = 10'h029;
  localparam [4:0] COUNTER_REGION = 5'b00010;

  localparam [31:0] ID_VALUE = 32'h484C_4C43;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam [3:0] CTRL_RESET = 4'hC;
  localparam NUM_COUNTERS = 7;
  localparam COUNTER_SLOTS = 8;
  localparam integer SET_LOG_VALUE = $clog2(NUM_SETS);
  localparam [7:0] SET_LOG = SET_LOG_VALUE[7:0];
  localparam integer WAYS_VALUE = NUM_WAYS - 1;
  localparam integer MSHRS_VALUE = NUM_MSHRS - 1;
  localparam [4:0] WAYS_MINUS_ONE = WAYS_VALUE[4:0];
  localparam [5:0] MSHRS_MINUS_ONE = MSHRS_VALUE[5:0];
  localparam [`HL_WAY_MASK_W-1:0] WAY_MASK_VALID =
      (NUM_WAYS >= `HL_WAY_MASK_W) ? {`HL_WAY_MASK_W{1'b1}} : ((1 << NUM_WAYS) - 1);
  localparam [`HL_SET_LOG_W-1:0] SET_MASK_VALID = (1 << SET_W) - 1;
  localparam integer LAST_SET_VALUE = NUM_SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_VALUE[SET_W-1:0];
  localparam SB_W = `HL_LINE_ADDR_W - 2;
  localparam [1:0] MNT_OP_NONE = 2'd0;
  localparam [1:0] MNT_OP_CLEAN_INVALIDATE = 2'd3;
  localparam IRQ_W = 6;

  function [31:0] apply_strobes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] byte_mask;
    begin
      apply_strobes = (old_value & ~byte_mask) | (new_value & byte_mask);
    end
  endfunction

  // apb phases
  reg ready_reg;
  reg [`HL_APB_DATA_W-1:0] rdata_reg;
  reg slverr_reg;

  wire [9:0] word = s_apb_paddr[`HL_APB_ADDR_W-1:2];
  wire apb_setup = s_apb_psel & ~s_apb_penable;
  wire apb_access = s_apb_psel & s_apb_penable & ready_reg;
  wire strobes_any = s_apb_pstrb != 4'b0;
  wire [31:0] write_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  wire counter_hit = (word[9:5] == COUNTER_REGION) && (word[2:0] != NUM_COUNTERS);
  wire [`HL_BANK_W-1:0] counter_bank = word[4:3];
  wire [2:0] counter_index = word[2:0];
  wire [`HL_BANK_W+2:0] counter_slot = {counter_bank, counter_index};

  // write decode, registered in the setup phase
  localparam SELECT_CTRL = 0;
  localparam SELECT_SIG_SRC = 1;
  localparam SELECT_IRQ_STATUS = 2;
  localparam SELECT_IRQ_ENABLE = 3;
  localparam SELECT_ERR_STATUS = 4;
  localparam SELECT_ERR_CORRECTED = 5;
  localparam SELECT_ERR_UNCORRECTABLE = 6;
  localparam SELECT_INJ_CTRL = 7;
  localparam SELECT_INJ_MASK_LO = 8;
  localparam SELECT_INJ_MASK_HI = 9;
  localparam SELECT_MNT_CTRL = 10;
  localparam SELECT_MNT_STATUS = 11;
  localparam SELECT_MNT_SETS = 12;
  localparam SELECT_MNT_WAYS = 13;
  localparam SELECT_MNT_BASE_LO = 14;
  localparam SELECT_MNT_BASE_HI = 15;
  localparam SELECT_MNT_LIMIT_LO = 16;
  localparam SELECT_MNT_LIMIT_HI = 17;
  localparam SELECT_PWR_CTRL = 18;
  localparam SELECT_W = 19;

  reg  [                   SELECT_W-1:0] select_reg;
  reg  [              `HL_NUM_PORTS-1:0] part_select_reg;
  reg  [`HL_NUM_BANKS*COUNTER_SLOTS-1:0] counter_select_reg;
  wire [                   SELECT_W-1:0] select_next;
  wire [              `HL_NUM_PORTS-1:0] part_select_next;
  wire [`HL_NUM_BANKS*COUNTER_SLOTS-1:0] counter_select_next;

  assign select_next[SELECT_CTRL] = (word == WORD_CTRL) & s_apb_pstrb[0];
  assign select_next[SELECT_SIG_SRC] = (word == WORD_SIG_SRC) & s_apb_pstrb[0];
  assign select_next[SELECT_IRQ_STATUS] = word == WORD_IRQ_STATUS;
  assign select_next[SELECT_IRQ_ENABLE] = (word == WORD_IRQ_ENABLE) & s_apb_pstrb[0];
  assign select_next[SELECT_ERR_STATUS] = word == WORD_ERR_STATUS;
  assign select_next[SELECT_ERR_CORRECTED] = (word == WORD_ERR_CORRECTED) & strobes_any;
  assign select_next[SELECT_ERR_UNCORRECTABLE] = (word == WORD_ERR_UNCORRECTABLE) & strobes_any;
  assign select_next[SELECT_INJ_CTRL] = (word == WORD_INJ_CTRL) & s_apb_pstrb[0];
  assign select_next[SELECT_INJ_MASK_LO] = word == WORD_INJ_MASK_LO;
  assign select_next[SELECT_INJ_MASK_HI] = word == WORD_INJ_MASK_HI;
  assign select_next[SELECT_MNT_CTRL] = word == WORD_MNT_CTRL;
  assign select_next[SELECT_MNT_STATUS] = (word == WORD_MNT_STATUS) & s_apb_pstrb[0];
  assign select_next[SELECT_MNT_SETS] = word == WORD_MNT_SETS;
  assign select_next[SELECT_MNT_WAYS] = word == WORD_MNT_WAYS;
  assign select_next[SELECT_MNT_BASE_LO] = word == WORD_MNT_BASE_LO;
  assign select_next[SELECT_MNT_BASE_HI] = (word == WORD_MNT_BASE_HI) & s_apb_pstrb[0];
  assign select_next[SELECT_MNT_LIMIT_LO] = word == WORD_MNT_LIMIT_LO;
  assign select_next[SELECT_MNT_LIMIT_HI] = (word == WORD_MNT_LIMIT_HI) & s_apb_pstrb[0];
  assign select_next[SELECT_PWR_CTRL] = word == WORD_PWR_CTRL;

  genvar p;
  generate
    for (p = 0; p < `HL_NUM_PORTS; p = p + 1) begin : g_part_select
      assign part_select_next[p] = word == WORD_PART_MASK + p;
    end
  endgenerate

  genvar s;
  generate
    for (s = 0; s < `HL_NUM_BANKS * COUNTER_SLOTS; s = s + 1) begin : g_counter_select
      assign counter_select_next[s] = counter_hit && (counter_slot == s);
    end
  endgenerate

  // PADDR, PWRITE and PSTRB are stable from the setup phase to the end of the
  // access phase, so the selects taken in the setup phase hold for the access.
  always @(posedge clk) begin
    if (!rst_n) begin
      select_reg <= {SELECT_W{1'b0}};
      part_select_reg <= {`HL_NUM_PORTS{1'b0}};
      counter_select_reg <= {`HL_NUM_BANKS * COUNTER_SLOTS{1'b0}};
    end else if (apb_setup) begin
      select_reg <= select_next & {SELECT_W{s_apb_pwrite}};
      part_select_reg <= part_select_next & {`HL_NUM_PORTS{s_apb_pwrite}};
      counter_select_reg <= counter_select_next & {`HL_NUM_BANKS * COUNTER_SLOTS{s_apb_pwrite}};
    end
  end

  wire write_ctrl = apb_access & select_reg[SELECT_CTRL];
  wire write_sig_src = apb_access & select_reg[SELECT_SIG_SRC];
  wire write_irq_status = apb_access & select_reg[SELECT_IRQ_STATUS];
  wire write_irq_enable = apb_access & select_reg[SELECT_IRQ_ENABLE];
  wire write_err_status = apb_access & select_reg[SELECT_ERR_STATUS];
  wire write_err_corrected = apb_access & select_reg[SELECT_ERR_CORRECTED];
  wire write_err_uncorrectable = apb_access & select_reg[SELECT_ERR_UNCORRECTABLE];
  wire write_inj_ctrl = apb_access & select_reg[SELECT_INJ_CTRL];
  wire write_inj_mask_lo = apb_access & select_reg[SELECT_INJ_MASK_LO];
  wire write_inj_mask_hi = apb_access & select_reg[SELECT_INJ_MASK_HI];
  wire write_mnt_ctrl = apb_access & select_reg[SELECT_MNT_CTRL];
  wire write_mnt_status = apb_access & select_reg[SELECT_MNT_STATUS];
  wire write_mnt_sets = apb_access & select_reg[SELECT_MNT_SETS];
  wire write_mnt_ways = apb_access & select_reg[SELECT_MNT_WAYS];
  wire write_mnt_base_lo = apb_access & select_reg[SELECT_MNT_BASE_LO];
  wire write_mnt_base_hi = apb_access & select_reg[SELECT_MNT_BASE_HI];
  wire write_mnt_limit_lo = apb_access & select_reg[SELECT_MNT_LIMIT_LO];
  wire write_mnt_limit_hi = apb_access & select_reg[SELECT_MNT_LIMIT_HI];
  wire write_pwr_ctrl = apb_access & select_reg[SELECT_PWR_CTRL];
  wire [`HL_NUM_PORTS-1:0] write_part = {`HL_NUM_PORTS{apb_access}} & part_select_reg;
  wire [`HL_NUM_BANKS*COUNTER_SLOTS-1:0] write_counter =
      {`HL_NUM_BANKS * COUNTER_SLOTS{apb_access}} & counter_select_reg;

  // control registers
  reg [3:0] ctrl_reg;
  reg [`HL_NUM_PORTS-1:0] sig_src_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg <= CTRL_RESET;
      sig_src_reg <= {`HL_NUM_PORTS{1'b0}};
    end else begin
      if (write_ctrl) ctrl_reg <= s_apb_pwdata[3:0];
      if (write_sig_src) sig_src_reg <= s_apb_pwdata[`HL_NUM_PORTS-1:0];
    end
  end

  assign comp_mode = ctrl_reg[1:0];
  assign zero_en   = ctrl_reg[2];
  assign pred_en   = ctrl_reg[3];
  assign sig_src   = sig_src_reg;

  // partition masks, without the ways powered down or going down
  wire [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_register;
  wire [`HL_WAY_MASK_W-1:0] ways_masked_wide;

  generate
    for (p = 0; p < `HL_NUM_PORTS; p = p + 1) begin : g_part
      reg [`HL_WAY_MASK_W-1:0] mask_reg;
      always @(posedge clk) begin
        if (!rst_n) mask_reg <= WAY_MASK_VALID;
        else if (write_part[p]) begin
          if (s_apb_pstrb[0]) mask_reg[7:0] <= s_apb_pwdata[7:0] & WAY_MASK_VALID[7:0];
          if (s_apb_pstrb[1]) mask_reg[15:8] <= s_apb_pwdata[15:8] & WAY_MASK_VALID[15:8];
        end
      end

      assign part_register[p*`HL_WAY_MASK_W+:`HL_WAY_MASK_W] = mask_reg;
      assign part_mask[p*`HL_WAY_MASK_W+:`HL_WAY_MASK_W] = mask_reg & ~ways_masked_wide;
    end
  endgenerate

  // maintenance and power registers
  reg [1:0] mnt_op_reg;
  reg mnt_range_reg;
  reg [`HL_SET_LOG_W-1:0] mnt_first_reg;
  reg [`HL_SET_LOG_W-1:0] mnt_last_reg;
  reg [`HL_WAY_MASK_W-1:0] mnt_ways_reg;
  reg [`HL_NUM_BANKS-1:0] mnt_banks_reg;
  reg [SB_W-1:0] mnt_base_reg;
  reg [SB_W-1:0] mnt_limit_reg;
  reg [`HL_WAY_MASK_W-1:0] pwr_ways_off_reg;

  wire [1:0] mnt_op_written = s_apb_pstrb[0] ? s_apb_pwdata[1:0] : mnt_op_reg;
  wire mnt_range_written = s_apb_pstrb[0] ? s_apb_pwdata[2] : mnt_range_reg;
  wire [`HL_WAY_MASK_W-1:0] pwr_ways_off_written = WAY_MASK_VALID & {
    s_apb_pstrb[1] ? s_apb_pwdata[15:8] : pwr_ways_off_reg[15:8],
    s_apb_pstrb[0] ? s_apb_pwdata[7:0] : pwr_ways_off_reg[7:0]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      mnt_op_reg <= 2'd0;
      mnt_range_reg <= 1'b0;
      mnt_first_reg <= {`HL_SET_LOG_W{1'b0}};
      mnt_last_reg <= {`HL_SET_LOG_W{1'b0}};
      mnt_ways_reg <= {`HL_WAY_MASK_W{1'b0}};
      mnt_banks_reg <= {`HL_NUM_BANKS{1'b0}};
      mnt_base_reg <= {SB_W{1'b0}};
      mnt_limit_reg <= {SB_W{1'b0}};
      pwr_ways_off_reg <= {`HL_WAY_MASK_W{1'b0}};
    end else begin
      if (write_mnt_ctrl) begin
        mnt_op_reg <= mnt_op_written;
        mnt_range_reg <= mnt_range_written;
      end
      if (write_mnt_sets) begin
        if (s_apb_pstrb[0]) mnt_first_reg[7:0] <= s_apb_pwdata[7:0] & SET_MASK_VALID[7:0];
        if (s_apb_pstrb[1]) mnt_first_reg[9:8] <= s_apb_pwdata[9:8] & SET_MASK_VALID[9:8];
        if (s_apb_pstrb[2]) mnt_last_reg[7:0] <= s_apb_pwdata[23:16] & SET_MASK_VALID[7:0];
        if (s_apb_pstrb[3]) mnt_last_reg[9:8] <= s_apb_pwdata[25:24] & SET_MASK_VALID[9:8];
      end
      if (write_mnt_ways) begin
        if (s_apb_pstrb[0]) mnt_ways_reg[7:0] <= s_apb_pwdata[7:0] & WAY_MASK_VALID[7:0];
        if (s_apb_pstrb[1]) mnt_ways_reg[15:8] <= s_apb_pwdata[15:8] & WAY_MASK_VALID[15:8];
        if (s_apb_pstrb[2]) mnt_banks_reg <= s_apb_pwdata[19:16];
      end
      if (write_mnt_base_lo) begin
        if (s_apb_pstrb[1]) mnt_base_reg[7:0] <= s_apb_pwdata[15:8];
        if (s_apb_pstrb[2]) mnt_base_reg[15:8] <= s_apb_pwdata[23:16];
        if (s_apb_pstrb[3]) mnt_base_reg[23:16] <= s_apb_pwdata[31:24];
      end
      if (write_mnt_base_hi) mnt_base_reg[31:24] <= s_apb_pwdata[7:0];
      if (write_mnt_limit_lo) begin
        if (s_apb_pstrb[1]) mnt_limit_reg[7:0] <= s_apb_pwdata[15:8];
        if (s_apb_pstrb[2]) mnt_limit_reg[15:8] <= s_apb_pwdata[23:16];
        if (s_apb_pstrb[3]) mnt_limit_reg[23:16] <= s_apb_pwdata[31:24];
      end
      if (write_mnt_limit_hi) mnt_limit_reg[31:24] <= s_apb_pwdata[7:0];
      if (write_pwr_ctrl) pwr_ways_off_reg <= pwr_ways_off_written;
    end
  end

  // starts, one command or power change at a time
  wire generator_busy;
  wire generator_done;

  wire engine_busy = generator_busy | pwr_busy;
  wire mnt_start_write = write_mnt_ctrl & s_apb_pstrb[3] & s_apb_pwdata[31];
  wire mnt_start = mnt_start_write & ~engine_busy & (mnt_op_written != MNT_OP_NONE);
  wire pwr_start_write = write_pwr_ctrl & s_apb_pstrb[3] & s_apb_pwdata[31];
  assign pwr_start = pwr_start_write & ~engine_busy;
  assign pwr_ways_off = pwr_ways_off_written[NUM_WAYS-1:0];
  wire start_rejected = (mnt_start_write & ~mnt_start) | (pwr_start_write & ~pwr_start);

  // generator input, a software command or a power sweep of every set
  wire generator_start = mnt_start | sweep_start;
  wire [1:0] generator_op =
      sweep_start ? (sweep_clear ? MNT_OP_NONE : MNT_OP_CLEAN_INVALIDATE) : mnt_op_written;
  wire [SET_W-1:0] generator_first = sweep_start ? {SET_W{1'b0}} : mnt_first_reg[SET_W-1:0];
  wire [SET_W-1:0] generator_last = sweep_start ? LAST_SET : mnt_last_reg[SET_W-1:0];
  wire [NUM_WAYS-1:0] generator_ways =
      sweep_start ? sweep_ways : (mnt_ways_reg[NUM_WAYS-1:0] & ~way_off);
  wire [`HL_NUM_BANKS-1:0] generator_banks = sweep_start ? {`HL_NUM_BANKS{1'b1}} : mnt_banks_reg;

  hl_csr_mnt #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .WB_SLOTS(WB_SLOTS),
      .SET_W(SET_W),
      .WAY_W(WAY_W)
  ) u_mnt (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_start(generator_start),
      .cmd_range(mnt_range_written & ~sweep_start),
      .cmd_clear(sweep_clear),
      .cmd_op(generator_op),
      .cmd_base(mnt_base_reg),
      .cmd_limit(mnt_limit_reg),
      .cmd_first(generator_first),
      .cmd_last(generator_last),
      .cmd_ways(generator_ways),
      .cmd_banks(generator_banks),
      .cmd_busy(generator_busy),
      .cmd_done(generator_done),
      .mnt_valid(mnt_valid),
      .mnt_ready(mnt_ready),
      .mnt_op(mnt_op),
      .mnt_range(mnt_range),
      .mnt_clear(mnt_clear),
      .mnt_line_addr(mnt_line_addr),
      .mnt_set(mnt_set),
      .mnt_way(mnt_way),
      .mnt_passed(mnt_passed),
      .wb_busy(wb_busy),
      .wb_freed(wb_freed)
  );

  // the power unit watches the generator only while it runs a sweep
  assign sweep_done = generator_done & pwr_busy;

  wire mnt_running = generator_busy & ~pwr_busy;
  wire mnt_done = generator_done & ~pwr_busy;

  // way vectors at register width
  wire [`HL_WAY_MASK_W-1:0] way_sleep_wide;

  generate
    if (NUM_WAYS < `HL_WAY_MASK_W) begin : g_narrow
      assign ways_masked_wide = {{(`HL_WAY_MASK_W - NUM_WAYS) {1'b0}}, ways_masked};
      assign way_sleep_wide   = {{(`HL_WAY_MASK_W - NUM_WAYS) {1'b0}}, way_sleep};
    end else begin : g_full
      assign ways_masked_wide = ways_masked;
      assign way_sleep_wide   = way_sleep;
    end
  endgenerate

  // error log and interrupt
  wire error_seen;
  wire [IRQ_W-1:0] irq_status;
  wire [IRQ_W-1:0] irq_enable;
  wire err_valid;
  wire err_overflow;
  wire [`HL_ERR_TYPE_W-1:0] err_type;
  wire [`HL_BANK_W-1:0] err_bank;
  wire [`HL_WAY_LOG_W-1:0] err_way;
  wire [1:0] err_macro;
  wire [`HL_SYNDROME_W-1:0] err_syndrome;
  wire [`HL_SET_LOG_W-1:0] err_set;
  wire [`HL_ADDR_W-1:0] err_addr;
  wire err_addr_valid;
  wire [31:0] err_corrected;
  wire [31:0] err_uncorrectable;

  hl_csr_err #(
      .IRQ_W(IRQ_W)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .write_data(s_apb_pwdata),
      .write_strobe(s_apb_pstrb),
      .write_irq_status(write_irq_status),
      .write_irq_enable(write_irq_enable),
      .write_err_status(write_err_status),
      .write_err_corrected(write_err_corrected),
      .write_err_uncorrectable(write_err_uncorrectable),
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
      .error_seen(error_seen),
      .mnt_done(mnt_done),
      .pwr_done(pwr_done),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .err_valid(err_valid),
      .err_overflow(err_overflow),
      .err_type(err_type),
      .err_bank(err_bank),
      .err_way(err_way),
      .err_macro(err_macro),
      .err_syndrome(err_syndrome),
      .err_set(err_set),
      .err_addr(err_addr),
      .err_addr_valid(err_addr_valid),
      .err_corrected(err_corrected),
      .err_uncorrectable(err_uncorrectable),
      .irq(irq)
  );

  // maintenance status
  reg mnt_error_reg;
  reg mnt_rejected_reg;

  wire [1:0] mnt_status_clear = write_mnt_status ? s_apb_pwdata[1:0] : 2'b00;
  wire mnt_error_seen = engine_busy & (error_seen | (|mnt_error));

  always @(posedge clk) begin
    if (!rst_n) begin
      mnt_error_reg <= 1'b0;
      mnt_rejected_reg <= 1'b0;
    end else begin
      mnt_error_reg <= mnt_error_seen | (mnt_error_reg & ~mnt_status_clear[0]);
      mnt_rejected_reg <= start_rejected | (mnt_rejected_reg & ~mnt_status_clear[1]);
    end
  end


  // error injection
  reg inj_armed_reg;
  reg inj_target_reg;
  reg [`HL_BANK_W-1:0] inj_bank_reg;
  reg [`HL_INJ_MASK_W-1:0] inj_mask_reg;

  wire [`HL_NUM_BANKS-1:0] inj_bank_select = {{(`HL_NUM_BANKS - 1) {1'b0}}, 1'b1} << inj_bank_reg;
  wire inj_done_selected = |(inj_done & inj_bank_select);
  wire [31:0] inj_mask_lo_written = apply_strobes(inj_mask_reg[31:0], s_apb_pwdata, write_mask);
  wire [31:0] inj_mask_hi_written = apply_strobes(inj_mask_reg[63:32], s_apb_pwdata, write_mask);

  // A write to INJ_CTRL in the cycle the bank reports the flip wins, so that
  // software can arm again at once.
  always @(posedge clk) begin
    if (!rst_n) begin
      inj_armed_reg  <= 1'b0;
      inj_target_reg <= 1'b0;
      inj_bank_reg   <= {`HL_BANK_W{1'b0}};
      inj_mask_reg   <= {`HL_INJ_MASK_W{1'b0}};
    end else begin
      if (write_inj_ctrl) begin
        inj_armed_reg  <= s_apb_pwdata[0];
        inj_target_reg <= s_apb_pwdata[1];
        inj_bank_reg   <= s_apb_pwdata[5:4];
      end else if (inj_done_selected) begin
        inj_armed_reg <= 1'b0;
      end
      if (write_inj_mask_lo) inj_mask_reg[31:0] <= inj_mask_lo_written;
      if (write_inj_mask_hi) inj_mask_reg[63:32] <= inj_mask_hi_written;
    end
  end

  assign inj_arm = inj_bank_select & {`HL_NUM_BANKS{inj_armed_reg}};
  assign inj_target_data = inj_target_reg;
  assign inj_mask = inj_mask_reg;


  // event counters
  wire [`HL_APB_DATA_W-1:0] counter_value;

  hl_csr_cnt #(
      .NUM_COUNTERS (NUM_COUNTERS),
      .COUNTER_SLOTS(COUNTER_SLOTS)
  ) u_cnt (
      .clk(clk),
      .rst_n(rst_n),
      .ev_pulse(ev_pulse),
      .ev_hit_macros(ev_hit_macros),
      .write_counter(write_counter),
      .write_data(s_apb_pwdata),
      .write_mask(write_mask),
      .counter_slot(counter_slot),
      .counter_value(counter_value)
  );

  // read mux, sampled in the setup phase
  reg [`HL_APB_DATA_W-1:0] read_value;
  reg read_mapped;

  always @* begin
    read_value  = 32'd0;
    read_mapped = 1'b1;
    case (word)
      WORD_ID: read_value = ID_VALUE;
      WORD_VERSION: read_value = VERSION_VALUE;
      WORD_CTRL: read_value = {28'd0, ctrl_reg};
      WORD_STATUS: read_value = {31'd0, init_done};
      WORD_SIG_SRC: read_value = {28'd0, sig_src_reg};
      WORD_PARAMS: read_value = {10'd0, MSHRS_MINUS_ONE, 3'd0, WAYS_MINUS_ONE, SET_LOG};
      WORD_PART_MASK, WORD_PART_MASK + 10'd1, WORD_PART_MASK + 10'd2, WORD_PART_MASK + 10'd3:
      read_value = {16'd0, part_register[word[1:0]*`HL_WAY_MASK_W+:`HL_WAY_MASK_W]};
      WORD_IRQ_STATUS: read_value = {{(32 - IRQ_W) {1'b0}}, irq_status};
      WORD_IRQ_ENABLE: read_value = {{(32 - IRQ_W) {1'b0}}, irq_enable};
      WORD_ERR_STATUS: read_value = {30'd0, err_overflow, err_valid};
      WORD_ERR_INFO:
      read_value = {7'd0, err_syndrome, 2'd0, err_macro, err_way, 2'd0, err_bank, err_type};
      WORD_ERR_SET: read_value = {22'd0, err_set};
      WORD_ERR_ADDR_LO: read_value = err_addr[31:0];
      WORD_ERR_ADDR_HI: read_value = {err_addr_valid, 23'd0, err_addr[39:32]};
      WORD_ERR_CORRECTED: read_value = err_corrected;
      WORD_ERR_UNCORRECTABLE: read_value = err_uncorrectable;
      WORD_INJ_CTRL: read_value = {26'd0, inj_bank_reg, 2'd0, inj_target_reg, inj_armed_reg};
      WORD_INJ_MASK_LO: read_value = inj_mask_reg[31:0];
      WORD_INJ_MASK_HI: read_value = inj_mask_reg[63:32];
      WORD_MNT_CTRL: read_value = {mnt_running, 28'd0, mnt_range_reg, mnt_op_reg};
      WORD_MNT_STATUS: read_value = {30'd0, mnt_rejected_reg, mnt_error_reg};
      WORD_MNT_SETS: read_value = {6'd0, mnt_last_reg, 6'd0, mnt_first_reg};
      WORD_MNT_WAYS: read_value = {12'd0, mnt_banks_reg, mnt_ways_reg};
      WORD_MNT_BASE_LO: read_value = {mnt_base_reg[23:0], 8'd0};
      WORD_MNT_BASE_HI: read_value = {24'd0, mnt_base_reg[31:24]};
      WORD_MNT_LIMIT_LO: read_value = {mnt_limit_reg[23:0], 8'd0};
      WORD_MNT_LIMIT_HI: read_value = {24'd0, mnt_limit_reg[31:24]};
      WORD_PWR_CTRL: read_value = {pwr_busy, 15'd0, pwr_ways_off_reg};
      WORD_PWR_STATUS: read_value = {16'd0, way_sleep_wide};
      default: begin
        if (counter_hit) read_value = counter_value;
        else read_mapped = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg  <= 1'b0;
      rdata_reg  <= {`HL_APB_DATA_W{1'b0}};
      slverr_reg <= 1'b0;
    end else begin
      ready_reg  <= 1'b1;
      rdata_reg  <= (apb_setup & ~s_apb_pwrite) ? read_value : {`HL_APB_DATA_W{1'b0}};
      slverr_reg <= apb_setup & ~read_mapped;
    end
  end

  assign s_apb_prdata  = rdata_reg;
  assign s_apb_pready  = rst_n && ready_reg;
  assign s_apb_pslverr = slverr_reg;

  wire unused_apb = ^{s_apb_pprot, s_apb_paddr[1:0]};

endmodule
