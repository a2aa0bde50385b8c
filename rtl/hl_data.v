`include "hl_defs.vh"

module hl_data #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter RECORD_W = 5,
    parameter GROUP_WAYS = 4,
    parameter FLIGHT_W = 4,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS)
) (
    input wire clk,
    input wire rst_n,

    // operations in tag-pipeline order, never refused
    input wire dop_valid,
    input wire [`HL_DOP_W-1:0] dop_kind,
    input wire [SET_W-1:0] dop_set,
    input wire [WAY_W-1:0] dop_way,
    input wire [`HL_MACROS_PER_WAY-1:0] dop_macro_mask,
    input wire [`HL_LINE_W-1:0] dop_wdata,
    input wire [`HL_MASK_W-1:0] dop_wmask,
    input wire [`HL_LINE_ADDR_W-1:0] dop_line_addr,
    input wire dop_respond,
    input wire [`HL_PORT_W-1:0] dop_port,
    input wire [`HL_IDX_W-1:0] dop_index,
    input wire dop_poison,
    input wire [`HL_CLASS_W-1:0] dop_class,
    input wire [`HL_VICS_W-1:0] dop_victims,
    input wire [RECORD_W-1:0] dop_record,
    output wire dq_ready,

    // responses for reads and writes
    output wire drsp_valid,
    output wire [`HL_PORT_W-1:0] drsp_port,
    output wire [`HL_IDX_W-1:0] drsp_index,
    output wire [`HL_LINE_W-1:0] drsp_data,
    output wire drsp_error,
    output wire [`HL_CLASS_W-1:0] drsp_class,
    output wire drsp_extract,

    // victim data, in order of the victim operations
    output wire vic_valid,
    output wire [`HL_LINE_W-1:0] vic_data,
    output wire vic_poison,
    output wire [`HL_CLASS_W-1:0] vic_class,

    // errors found by the macro check
    output wire ecc_valid,
    output wire ecc_uncorrectable,
    output wire [`HL_DOP_W-1:0] ecc_kind,
    output wire [SET_W-1:0] ecc_set,
    output wire [WAY_W-1:0] ecc_way,
    output wire [1:0] ecc_macro,
    output wire [`HL_SYNDROME_W-1:0] ecc_syndrome,
    output wire [`HL_LINE_ADDR_W-1:0] ecc_line_addr,
    output wire ecc_recorded,
    output wire [RECORD_W-1:0] ecc_record,
    output wire ecc_last,

    // error records of responding operations that passed their check without an error
    output wire done_valid,
    output wire [RECORD_W-1:0] done_record,

    // error injection on the next macro write
    input wire inj_arm,
    input wire [`HL_INJ_MASK_W-1:0] inj_mask,
    output wire inj_done,

    // power
    input wire [NUM_WAYS-1:0] way_sleep,
    output wire [FLIGHT_W-1:0] flight,
    output wire leave
);

  localparam MACROS = `HL_MACROS_PER_WAY;
  localparam MACRO_DATA_W = `HL_MACRO_DATA_W;
  localparam MACRO_W = `HL_MACRO_W;
  localparam MACRO_BYTES = MACRO_DATA_W / 8;
  localparam SYN_W = `HL_SYNDROME_W;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam READY_FREE = 6;
  localparam EVQ_DEPTH = 4;
  localparam EVQ_COUNT_W = $clog2(EVQ_DEPTH + 1);
  localparam GROUP_SIZE = NUM_WAYS < GROUP_WAYS ? NUM_WAYS : GROUP_WAYS;
  localparam GROUPS = NUM_WAYS / GROUP_SIZE;
  localparam OP_W = `HL_DOP_W + SET_W + WAY_W + 4 * MACROS + `HL_LINE_W + `HL_MASK_W +
      `HL_LINE_ADDR_W + 1 + `HL_PORT_W + `HL_IDX_W + 1 + `HL_CLASS_W + `HL_VICS_W + RECORD_W;

  // macro use of a new operation, decoded before the queue to keep it off the issue path
  wire new_read = dop_kind == `HL_DOP_READ || dop_kind == `HL_DOP_EXTRACT;
  wire new_write = dop_kind == `HL_DOP_WRITE;
  wire new_victim = dop_kind == `HL_DOP_VICTIM;
  wire new_scrub = dop_kind == `HL_DOP_SCRUB;

  reg [MACROS-1:0] new_full;
  reg [MACROS-1:0] new_any;
  integer macro;
  always @(*) begin
    for (macro = 0; macro < MACROS; macro = macro + 1) begin
      new_full[macro] = &dop_wmask[macro*MACRO_BYTES+:MACRO_BYTES];
      new_any[macro]  = |dop_wmask[macro*MACRO_BYTES+:MACRO_BYTES];
    end
  end

  // macros without a byte to write are left alone
  wire [MACROS-1:0] new_partial = dop_macro_mask & new_any & ~new_full;
  wire new_rmw = new_write & (|new_partial);
  wire [MACROS-1:0] new_touch = new_write ? dop_macro_mask & new_any : dop_macro_mask;
  wire [MACROS-1:0] new_read_mask = (new_read | new_victim | new_scrub) ? dop_macro_mask :
      new_rmw ? new_partial : {MACROS{1'b0}};
  wire [MACROS-1:0] new_direct_mask = (new_write & ~new_rmw) ? dop_macro_mask & new_full :
      {MACROS{1'b0}};
  wire [MACROS-1:0] new_late_mask = new_scrub ? dop_macro_mask :
      new_rmw ? dop_macro_mask & new_any : {MACROS{1'b0}};

  // operation queue
  wire queue_push;
  wire queue_pop;
  wire queue_full;
  wire queue_empty;
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire [OP_W-1:0] queue_head;

  hl_fifo #(
      .WIDTH(OP_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(queue_push),
      .push_data({
        dop_kind,
        dop_set,
        dop_way,
        new_touch,
        new_read_mask,
        new_direct_mask,
        new_late_mask,
        dop_wdata,
        dop_wmask,
        dop_line_addr,
        dop_respond,
        dop_port,
        dop_index,
        dop_poison,
        dop_class,
        dop_victims,
        dop_record
      }),
      .pop(queue_pop),
      .pop_data(queue_head),
      .full(queue_full),
      .empty(queue_empty),
      .count(queue_count)
  );

  // issue candidate, the queue head or the new operation when the queue is empty
  wire [`HL_DOP_W-1:0] head_kind;
  wire [SET_W-1:0] head_set;
  wire [WAY_W-1:0] head_way;
  wire [MACROS-1:0] head_touch;
  wire [MACROS-1:0] head_read_mask;
  wire [MACROS-1:0] head_direct_mask;
  wire [MACROS-1:0] head_late_mask;
  wire [`HL_LINE_W-1:0] head_wdata;
  wire [`HL_MASK_W-1:0] head_wmask;
  wire [`HL_LINE_ADDR_W-1:0] head_line_addr;
  wire head_respond;
  wire [`HL_PORT_W-1:0] head_port;
  wire [`HL_IDX_W-1:0] head_index;
  wire head_poison;
  wire [`HL_CLASS_W-1:0] head_class;
  wire [`HL_VICS_W-1:0] head_victims;
  wire [RECORD_W-1:0] head_record;

  assign {head_kind, head_set, head_way, head_touch, head_read_mask, head_direct_mask,
          head_late_mask, head_wdata, head_wmask, head_line_addr, head_respond, head_port,
          head_index, head_poison, head_class, head_victims, head_record} = queue_head;

  wire cand_valid = queue_empty ? dop_valid : 1'b1;
  wire [`HL_DOP_W-1:0] cand_kind = queue_empty ? dop_kind : head_kind;
  wire [SET_W-1:0] cand_set = queue_empty ? dop_set : head_set;
  wire [WAY_W-1:0] cand_way = queue_empty ? dop_way : head_way;
  wire [MACROS-1:0] cand_touch = queue_empty ? new_touch : head_touch;
  wire [MACROS-1:0] cand_read_mask = queue_empty ? new_read_mask : head_read_mask;
  wire [MACROS-1:0] cand_direct_mask = queue_empty ? new_direct_mask : head_direct_mask;
  wire [MACROS-1:0] cand_late_mask = queue_empty ? new_late_mask : head_late_mask;
  wire [`HL_LINE_W-1:0] cand_wdata = queue_empty ? dop_wdata : head_wdata;
  wire [`HL_MASK_W-1:0] cand_wmask = queue_empty ? dop_wmask : head_wmask;
  wire [`HL_LINE_ADDR_W-1:0] cand_line_addr = queue_empty ? dop_line_addr : head_line_addr;
  wire cand_respond = queue_empty ? dop_respond : head_respond;
  wire [`HL_PORT_W-1:0] cand_port = queue_empty ? dop_port : head_port;
  wire [`HL_IDX_W-1:0] cand_index = queue_empty ? dop_index : head_index;
  wire cand_poison = queue_empty ? dop_poison : head_poison;
  wire [`HL_CLASS_W-1:0] cand_class = queue_empty ? dop_class : head_class;
  wire [`HL_VICS_W-1:0] cand_victims = queue_empty ? dop_victims : head_victims;
  wire [RECORD_W-1:0] cand_record = queue_empty ? dop_record : head_record;

  // pipeline registers
  reg s1_valid_reg;
  reg [`HL_DOP_W-1:0] s1_kind_reg;
  reg [SET_W-1:0] s1_set_reg;
  reg [WAY_W-1:0] s1_way_reg;
  reg [MACROS-1:0] s1_read_mask_reg;
  reg [MACROS-1:0] s1_late_mask_reg;
  reg [`HL_LINE_W-1:0] s1_wdata_reg;
  reg [`HL_MASK_W-1:0] s1_wmask_reg;
  reg [`HL_LINE_ADDR_W-1:0] s1_line_addr_reg;
  reg s1_respond_reg;
  reg [`HL_PORT_W-1:0] s1_port_reg;
  reg [`HL_IDX_W-1:0] s1_index_reg;
  reg s1_poison_reg;
  reg [`HL_CLASS_W-1:0] s1_class_reg;
  reg [`HL_VICS_W-1:0] s1_victims_reg;
  reg [RECORD_W-1:0] s1_record_reg;

  reg s2_valid_reg;
  reg s3_valid_reg;
  reg s4_valid_reg;
  reg [`HL_DOP_W-1:0] s2_kind_reg;
  reg [SET_W-1:0] s2_set_reg;
  reg [WAY_W-1:0] s2_way_reg;
  reg [MACROS-1:0] s2_read_mask_reg;
  reg [MACROS-1:0] s2_late_mask_reg;
  reg [`HL_LINE_W-1:0] s2_wdata_reg;
  reg [`HL_MASK_W-1:0] s2_wmask_reg;
  reg [`HL_LINE_ADDR_W-1:0] s2_line_addr_reg;
  reg s2_respond_reg;
  reg [`HL_PORT_W-1:0] s2_port_reg;
  reg [`HL_IDX_W-1:0] s2_index_reg;
  reg s2_poison_reg;
  reg [`HL_CLASS_W-1:0] s2_class_reg;
  reg [`HL_VICS_W-1:0] s2_victims_reg;
  reg [RECORD_W-1:0] s2_record_reg;

  reg [SET_W-1:0] s3_set_reg;
  reg [WAY_W-1:0] s3_way_reg;
  reg [MACROS-1:0] s3_late_mask_reg;
  reg [MACROS-1:0] s3_late_write_reg;
  reg [`HL_LINE_W-1:0] s3_data_reg;
  reg [`HL_LINE_W-1:0] s3_wdata_reg;
  reg [`HL_MASK_W-1:0] s3_merge_reg;

  // late writes on the macros, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MACROS-1:0] s4_write_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // hazards against the pending late writes
  wire s1_hazard = s1_valid_reg & (|(s1_late_mask_reg & cand_touch)) & (s1_set_reg == cand_set) &
      (s1_way_reg == cand_way);
  wire s2_hazard = s2_valid_reg & (|(s2_late_mask_reg & cand_touch)) & (s2_set_reg == cand_set) &
      (s2_way_reg == cand_way);

  // The late write of s3 owns its macro columns in every way in s4, which is when an issue made
  // now would reach the macros. The mask is taken from before the error check, so a cancelled
  // late write still blocks and leaves an armed injection to a later cycle.
  wire s3_hazard = |(s3_late_mask_reg & cand_touch);

  // every operation that can still report errors must find room in the event queue
  wire [EVQ_COUNT_W-1:0] evq_count;
  wire [EVQ_COUNT_W:0] s1_claim = {{EVQ_COUNT_W{1'b0}}, s1_valid_reg & (|s1_read_mask_reg)};
  wire [EVQ_COUNT_W:0] s2_claim = {{EVQ_COUNT_W{1'b0}}, s2_valid_reg & (|s2_read_mask_reg)};
  wire [EVQ_COUNT_W:0] evq_claim = {1'b0, evq_count} + s1_claim + s2_claim;
  wire evq_room = evq_claim < EVQ_DEPTH;

  // a victim operation waits until the victims of the one before it have left
  wire unroll_busy;
  wire victim_block = (cand_kind == `HL_DOP_VICTIM) & unroll_busy;

  wire issue = cand_valid & ~s1_hazard & ~s2_hazard & ~s3_hazard & evq_room & ~victim_block;
  wire bypass = queue_empty & issue;

  assign queue_push = dop_valid & ~bypass;
  assign queue_pop  = ~queue_empty & issue;

  // ready when at least READY_FREE entries are free in the next cycle
  wire [QUEUE_COUNT_W:0] queue_count_next = {1'b0, queue_count} +
      {{QUEUE_COUNT_W{1'b0}}, queue_push} - {{QUEUE_COUNT_W{1'b0}}, queue_pop};
  wire unused_queue_full = queue_full;
  reg dq_ready_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      dq_ready_reg <= 1'b0;
    end else begin
      dq_ready_reg <= (queue_count_next <= QUEUE_DEPTH - READY_FREE);
    end
  end
  assign dq_ready = dq_ready_reg;

  // late write of s3, loaded into the macro registers with the issue of this cycle
  // The columns, addresses and data follow the mask from before the error check, and only the
  // enables follow the check. The issue never uses a column of that mask (s3_hazard).
  wire [MACROS-1:0] late_load = s3_late_write_reg;
  wire [MACROS-1:0] late_column = s3_late_mask_reg;

  // error injection, taken by the first macro write after arming
  // A late write and an issued write can meet in one cycle, and the older late write then takes
  // the flip. A late write cancelled by an error leaves the flip to a later cycle. inj_arm can
  // stay high after inj_done, so the flip is spent until inj_arm falls.
  reg inj_spent_reg;
  reg inj_write_reg;
  reg inj_done_reg;
  wire [MACROS-1:0] issue_read = {MACROS{issue}} & cand_read_mask;
  wire [MACROS-1:0] issue_write = {MACROS{issue}} & cand_direct_mask;
  wire inj_live = inj_arm & ~inj_spent_reg;
  wire inj_late_code = inj_live & (|late_column);
  wire inj_late = inj_late_code & (|late_load);
  wire inj_early_code = inj_live & ~(|late_column);
  wire inj_early = inj_early_code & (|issue_write);
  wire [MACRO_W-1:0] inj_code = {{(MACRO_W - `HL_INJ_MASK_W) {1'b0}}, inj_mask};

  always @(posedge clk) begin
    if (!rst_n) begin
      inj_spent_reg <= 1'b0;
      inj_write_reg <= 1'b0;
      inj_done_reg  <= 1'b0;
    end else begin
      inj_spent_reg <= inj_arm & (inj_spent_reg | inj_late | inj_early);
      inj_write_reg <= inj_late | inj_early;
      inj_done_reg  <= inj_write_reg;
    end
  end
  assign inj_done = inj_done_reg;

  // next macro access per column, the late write or the issue
  wire [MACROS*MACRO_W-1:0] cand_code;
  wire [MACROS*MACRO_W-1:0] s3_code;
  reg [MACROS-1:0] next_en;
  reg [MACROS-1:0] next_we;
  reg [MACROS-1:0] plan_en;
  reg [MACROS-1:0] plan_we;
  reg [MACROS*SET_W-1:0] next_set;
  reg [MACROS*WAY_W-1:0] next_way;
  reg [MACROS*MACRO_W-1:0] next_code;

  genvar macro_index;
  genvar way_index;
  genvar group_index;
  generate
    for (macro_index = 0; macro_index < MACROS; macro_index = macro_index + 1) begin : g_enc
      hl_secded_enc #(
          .DATA_W(MACRO_DATA_W)
      ) u_enc (
          .data(cand_wdata[macro_index*MACRO_DATA_W+:MACRO_DATA_W]),
          .code(cand_code[macro_index*MACRO_W+:MACRO_W])
      );
    end
  endgenerate

  always @(*) begin
    for (macro = 0; macro < MACROS; macro = macro + 1) begin
      next_en[macro] = late_load[macro] | issue_read[macro] | issue_write[macro];
      next_we[macro] = late_load[macro] | issue_write[macro];
      plan_en[macro] = late_column[macro] | issue_read[macro] | issue_write[macro];
      plan_we[macro] = late_column[macro] | issue_write[macro];
      if (late_column[macro]) begin
        next_set[macro*SET_W+:SET_W] = s3_set_reg;
        next_way[macro*WAY_W+:WAY_W] = s3_way_reg;
        next_code[macro*MACRO_W+:MACRO_W] = s3_code[macro*MACRO_W+:MACRO_W] ^
            (inj_late_code ? inj_code : {MACRO_W{1'b0}});
      end else begin
        next_set[macro*SET_W+:SET_W] = cand_set;
        next_way[macro*WAY_W+:WAY_W] = cand_way;
        next_code[macro*MACRO_W+:MACRO_W] = cand_code[macro*MACRO_W+:MACRO_W] ^
            (inj_early_code ? inj_code : {MACRO_W{1'b0}});
      end
    end
  end

  // macro registers
  // Every way group of GROUP_SIZE ways has its own copy of the address, write enable and write
  // data of each column, loaded only for an access to that group, so that no net drives the
  // macros of all ways. The copies differ in their enables, so synthesis cannot join them.
  reg [NUM_WAYS*MACROS-1:0] ram_en_reg;
  reg [GROUPS*MACROS-1:0] ram_we_reg;
  reg [GROUPS*MACROS*SET_W-1:0] ram_addr_reg;
  reg [GROUPS*MACROS*MACRO_W-1:0] ram_wdata_reg;
  wire [NUM_WAYS*MACROS-1:0] next_ram_en;
  wire [NUM_WAYS*MACROS-1:0] plan_way;

  generate
    for (way_index = 0; way_index < NUM_WAYS; way_index = way_index + 1) begin : g_way_en
      for (macro_index = 0; macro_index < MACROS; macro_index = macro_index + 1) begin : g_macro_en
        wire way_match = next_way[macro_index*WAY_W+:WAY_W] == way_index;
        assign next_ram_en[way_index*MACROS+macro_index] = next_en[macro_index] & way_match;
        assign plan_way[way_index*MACROS+macro_index] = plan_en[macro_index] & way_match;
      end
    end

    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin : g_group
      for (macro_index = 0; macro_index < MACROS; macro_index = macro_index + 1) begin : g_column
        localparam COPY = group_index * MACROS + macro_index;
        reg load;
        integer member;
        always @(*) begin
          load = 1'b0;
          for (member = 0; member < GROUP_SIZE; member = member + 1) begin
            load = load | plan_way[(group_index*GROUP_SIZE+member)*MACROS+macro_index];
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            ram_we_reg[COPY] <= 1'b0;
          end else if (load) begin
            ram_we_reg[COPY] <= next_we[macro_index];
          end
          if (load) begin
            ram_addr_reg[COPY*SET_W+:SET_W] <= next_set[macro_index*SET_W+:SET_W];
          end
          if (load && plan_we[macro_index]) begin
            ram_wdata_reg[COPY*MACRO_W+:MACRO_W] <= next_code[macro_index*MACRO_W+:MACRO_W];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_en_reg   <= {NUM_WAYS * MACROS{1'b0}};
      s4_write_reg <= {MACROS{1'b0}};
    end else begin
      ram_en_reg   <= next_ram_en;
      s4_write_reg <= late_load;
    end
  end

  // data macros
  wire [NUM_WAYS*MACROS*MACRO_W-1:0] ram_rdata;

  generate
    for (way_index = 0; way_index < NUM_WAYS; way_index = way_index + 1) begin : g_way
      for (macro_index = 0; macro_index < MACROS; macro_index = macro_index + 1) begin : g_macro
        localparam COPY = (way_index / GROUP_SIZE) * MACROS + macro_index;

        hl_ram_sp #(
            .DEPTH(NUM_SETS),
            .WIDTH(MACRO_W)
        ) u_ram (
            .clk(clk),
            .en(ram_en_reg[way_index*MACROS+macro_index] & ~way_sleep[way_index]),
            .we(ram_we_reg[COPY]),
            .addr(ram_addr_reg[COPY*SET_W+:SET_W]),
            .wdata(ram_wdata_reg[COPY*MACRO_W+:MACRO_W]),
            .rdata(ram_rdata[(way_index*MACROS+macro_index)*MACRO_W+:MACRO_W]),
            .sleep(way_sleep[way_index])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  // operations in the array for the way power drain, each leaving after s4
  assign flight = {{(FLIGHT_W - QUEUE_COUNT_W) {1'b0}}, queue_count} +
      {{(FLIGHT_W - 1) {1'b0}}, s1_valid_reg} + {{(FLIGHT_W - 1) {1'b0}}, s2_valid_reg} +
      {{(FLIGHT_W - 1) {1'b0}}, s3_valid_reg} + {{(FLIGHT_W - 1) {1'b0}}, s4_valid_reg};
  assign leave = s4_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_kind_reg <= `HL_DOP_READ;
      s1_respond_reg <= 1'b0;
      s2_kind_reg <= `HL_DOP_READ;
      s2_respond_reg <= 1'b0;
      s1_read_mask_reg <= {MACROS{1'b0}};
      s1_late_mask_reg <= {MACROS{1'b0}};
      s2_read_mask_reg <= {MACROS{1'b0}};
      s2_late_mask_reg <= {MACROS{1'b0}};
    end else begin
      s1_kind_reg <= cand_kind;
      s1_respond_reg <= issue & cand_respond;
      s2_kind_reg <= s1_kind_reg;
      s2_respond_reg <= s1_respond_reg;
      s1_read_mask_reg <= issue ? cand_read_mask : {MACROS{1'b0}};
      s1_late_mask_reg <= issue ? cand_late_mask : {MACROS{1'b0}};
      s2_read_mask_reg <= s1_read_mask_reg;
      s2_late_mask_reg <= s1_late_mask_reg;
    end
  end

  // data registers follow the candidate, the masks above say whether it was issued
  always @(posedge clk) begin
    if (cand_valid) begin
      s1_set_reg <= cand_set;
      s1_way_reg <= cand_way;
      s1_wdata_reg <= cand_wdata;
      s1_wmask_reg <= cand_wmask;
      s1_line_addr_reg <= cand_line_addr;
      s1_port_reg <= cand_port;
      s1_index_reg <= cand_index;
      s1_poison_reg <= cand_poison;
      s1_class_reg <= cand_class;
      s1_victims_reg <= cand_victims;
      s1_record_reg <= cand_record;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_set_reg <= s1_set_reg;
      s2_way_reg <= s1_way_reg;
      s2_wdata_reg <= s1_wdata_reg;
      s2_wmask_reg <= s1_wmask_reg;
      s2_line_addr_reg <= s1_line_addr_reg;
      s2_port_reg <= s1_port_reg;
      s2_index_reg <= s1_index_reg;
      s2_poison_reg <= s1_poison_reg;
      s2_class_reg <= s1_class_reg;
      s2_victims_reg <= s1_victims_reg;
      s2_record_reg <= s1_record_reg;
    end
  end

  // stage 2: way select, check and correct
  // The macros were read in s1 from registered inputs, so their data is checked and corrected in
  // this one stage, and a hit returns in the same cycle as with an unregistered access.
  wire s2_read = s2_kind_reg == `HL_DOP_READ;
  wire s2_extract = s2_kind_reg == `HL_DOP_EXTRACT;
  wire s2_write = s2_kind_reg == `HL_DOP_WRITE;
  wire s2_victim = s2_kind_reg == `HL_DOP_VICTIM;
  wire s2_scrub = s2_kind_reg == `HL_DOP_SCRUB;

  wire [MACROS*MACRO_DATA_W-1:0] s2_data;
  wire [MACROS-1:0] s2_corrected;
  wire [MACROS-1:0] s2_uncorrectable;
  wire [MACROS*MACRO_W-1:0] s2_rdata;
  wire [MACROS*SYN_W-1:0] s2_syndrome;

  generate
    for (macro_index = 0; macro_index < MACROS; macro_index = macro_index + 1) begin : g_fix
      assign s2_rdata[macro_index*MACRO_W+:MACRO_W] =
          ram_rdata[(s2_way_reg*MACROS+macro_index)*MACRO_W+:MACRO_W];

      hl_secded_check #(
          .DATA_W(MACRO_DATA_W)
      ) u_check (
          .code(s2_rdata[macro_index*MACRO_W+:MACRO_W]),
          .syndrome(s2_syndrome[macro_index*SYN_W+:SYN_W])
      );

      hl_secded_dec #(
          .DATA_W(MACRO_DATA_W)
      ) u_dec (
          .code(s2_rdata[macro_index*MACRO_W+:MACRO_W]),
          .syndrome(s2_syndrome[macro_index*SYN_W+:SYN_W]),
          .data(s2_data[macro_index*MACRO_DATA_W+:MACRO_DATA_W]),
          .corrected(s2_corrected[macro_index]),
          .uncorrectable(s2_uncorrectable[macro_index])
      );
    end
  endgenerate

  wire [MACROS-1:0] s2_error = s2_read_mask_reg & (s2_corrected | s2_uncorrectable);
  wire [MACROS-1:0] s2_bad = s2_read_mask_reg & s2_uncorrectable;
  wire s2_bad_any = |s2_bad;

  // a bad macro cancels every write of a partial write, the scrub rewrites only fixed macros
  wire [MACROS-1:0] s2_late_write = s2_scrub ? s2_late_mask_reg & s2_corrected & ~s2_uncorrectable :
      s2_bad_any ? {MACROS{1'b0}} : s2_late_mask_reg;

  // stage 3: merge and encode the late write
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_late_mask_reg  <= {MACROS{1'b0}};
      s3_late_write_reg <= {MACROS{1'b0}};
    end else begin
      s3_late_mask_reg  <= s2_late_mask_reg;
      s3_late_write_reg <= {MACROS{s2_valid_reg}} & s2_late_write;
    end
  end

  always @(posedge clk) begin
    if (|s2_late_mask_reg) begin
      s3_set_reg   <= s2_set_reg;
      s3_way_reg   <= s2_way_reg;
      s3_data_reg  <= s2_data;
      s3_wdata_reg <= s2_wdata_reg;
      s3_merge_reg <= s2_write ? s2_wmask_reg : {`HL_MASK_W{1'b0}};
    end
  end

  wire [MACROS*MACRO_DATA_W-1:0] s3_merged;

  generate
    for (macro_index = 0; macro_index < MACROS; macro_index = macro_index + 1) begin : g_merge
      genvar byte_index;
      for (byte_index = 0; byte_index < MACRO_BYTES; byte_index = byte_index + 1) begin : g_byte
        localparam LINE_BYTE = macro_index * MACRO_BYTES + byte_index;
        assign s3_merged[LINE_BYTE*8+:8] = s3_merge_reg[LINE_BYTE] ?
            s3_wdata_reg[LINE_BYTE*8+:8] : s3_data_reg[LINE_BYTE*8+:8];
      end

      hl_secded_enc #(
          .DATA_W(MACRO_DATA_W)
      ) u_enc (
          .data(s3_merged[macro_index*MACRO_DATA_W+:MACRO_DATA_W]),
          .code(s3_code[macro_index*MACRO_W+:MACRO_W])
      );
    end
  endgenerate

  // responses and victim data
  // A partial write is answered one cycle before its late write reaches the macros. The hazards
  // hold every later operation on those macros until then, so none can see the old data.
  reg drsp_valid_reg;
  reg drsp_error_reg;
  reg [`HL_PORT_W-1:0] drsp_port_reg;
  reg [`HL_IDX_W-1:0] drsp_index_reg;
  reg [`HL_CLASS_W-1:0] drsp_class_reg;
  reg drsp_extract_reg;
  reg [`HL_LINE_W-1:0] line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drsp_valid_reg <= 1'b0;
    end else begin
      drsp_valid_reg <= s2_valid_reg & (s2_respond_reg & (s2_read | s2_write) | s2_extract);
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      drsp_error_reg <= s2_bad_any | (s2_read & s2_poison_reg);
      drsp_port_reg <= s2_port_reg;
      drsp_index_reg <= s2_index_reg;
      drsp_class_reg <= s2_write ? `HL_CLASS_64 : s2_class_reg;
      drsp_extract_reg <= s2_extract;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg & (s2_read | s2_extract)) begin
      for (macro = 0; macro < MACROS; macro = macro + 1) begin
        line_reg[macro*MACRO_DATA_W+:MACRO_DATA_W] <= s2_read_mask_reg[macro] ?
            s2_data[macro*MACRO_DATA_W+:MACRO_DATA_W] : {MACRO_DATA_W{1'b0}};
      end
    end
  end

  assign drsp_valid = drsp_valid_reg;
  assign drsp_port = drsp_port_reg;
  assign drsp_index = drsp_index_reg;
  assign drsp_data = line_reg;
  assign drsp_error = drsp_error_reg;
  assign drsp_class = drsp_class_reg;
  assign drsp_extract = drsp_extract_reg;

  // victims of one operation leave one per cycle in list order
  // A double-bit error in any macro read by the operation poisons every victim of it, because
  // the lines of a compressed way share its macros.
  reg [`HL_VICS_W-1:0] unroll_reg;
  reg [`HL_CLASS_W-1:0] unroll_class_reg;
  reg unroll_bad_reg;
  reg [`HL_LINE_W-1:0] unroll_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unroll_reg <= {`HL_VICS_W{1'b0}};
    end else if (s2_valid_reg & s2_victim) begin
      unroll_reg <= s2_victims_reg;
    end else begin
      unroll_reg <= {{`HL_VIC_W{1'b0}}, unroll_reg[`HL_VICS_W-1:`HL_VIC_W]};
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg & s2_victim) begin
      unroll_class_reg <= s2_class_reg;
      unroll_bad_reg   <= s2_bad_any;
      for (macro = 0; macro < MACROS; macro = macro + 1) begin
        unroll_line_reg[macro*MACRO_DATA_W+:MACRO_DATA_W] <= s2_read_mask_reg[macro] ?
            s2_data[macro*MACRO_DATA_W+:MACRO_DATA_W] : {MACRO_DATA_W{1'b0}};
      end
    end
  end

  wire [`HL_VIC_W-1:0] unroll_head = unroll_reg[0+:`HL_VIC_W];
  wire unroll_zero = unroll_head[`HL_VIC_ZERO];
  wire [`HL_SLOT_W-1:0] unroll_slot = unroll_head[`HL_VIC_SLOT+:`HL_SLOT_W];
  wire unused_unroll_line = ^unroll_head[`HL_VIC_LINE+:2];
  reg [`HL_LINE_W-1:0] unroll_data;
  always @(*) begin
    unroll_data = {`HL_LINE_W{1'b0}};
    if (!unroll_zero) begin
      case (unroll_class_reg)
        `HL_CLASS_32:
        unroll_data[0+:2*MACRO_DATA_W] = unroll_line_reg[unroll_slot[0]*2*MACRO_DATA_W+:2*MACRO_DATA_W];
        `HL_CLASS_16:
        unroll_data[0+:MACRO_DATA_W] = unroll_line_reg[unroll_slot*MACRO_DATA_W+:MACRO_DATA_W];
        default: unroll_data = unroll_line_reg;
      endcase
    end
  end

  assign unroll_busy = (s1_valid_reg & (s1_kind_reg == `HL_DOP_VICTIM))
      | (s2_valid_reg & s2_victim) | unroll_reg[3*`HL_VIC_W+`HL_VIC_VALID];

  assign vic_valid = unroll_head[`HL_VIC_VALID];
  assign vic_data = unroll_data;
  assign vic_poison = unroll_head[`HL_VIC_POISON] | unroll_bad_reg;
  assign vic_class = unroll_zero ? `HL_CLASS_64 : unroll_class_reg;

  // error events, scrubs report nothing new
  wire evq_store = s2_valid_reg & ~s2_scrub & (|s2_read_mask_reg);
  wire evq_push = evq_store & (|s2_error);

  // a record is returned with the last event of its operation, or here when there is none
  reg done_valid_reg;
  reg [RECORD_W-1:0] done_record_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= s2_valid_reg & s2_respond_reg & ~evq_push;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      done_record_reg <= s2_record_reg;
    end
  end

  assign done_valid  = done_valid_reg;
  assign done_record = done_record_reg;

  hl_data_evq #(
      .SET_W(SET_W),
      .WAY_W(WAY_W),
      .DEPTH(EVQ_DEPTH),
      .RECORD_W(RECORD_W)
  ) u_evq (
      .clk(clk),
      .rst_n(rst_n),
      .store(evq_store),
      .push(evq_push),
      .push_kind(s2_kind_reg),
      .push_set(s2_set_reg),
      .push_way(s2_way_reg),
      .push_line_addr(s2_line_addr_reg),
      .push_error(s2_error),
      .push_uncorrectable(s2_bad),
      .push_syndrome(s2_syndrome),
      .push_recorded(s2_respond_reg),
      .push_record(s2_record_reg),
      .count(evq_count),
      .ecc_valid(ecc_valid),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_kind(ecc_kind),
      .ecc_set(ecc_set),
      .ecc_way(ecc_way),
      .ecc_macro(ecc_macro),
      .ecc_syndrome(ecc_syndrome),
      .ecc_line_addr(ecc_line_addr),
      .ecc_recorded(ecc_recorded),
      .ecc_record(ecc_record),
      .ecc_last(ecc_last)
  );

endmodule
