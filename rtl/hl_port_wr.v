`include "hl_defs.vh"

module hl_port_wr #(
    parameter WR_LINES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire port_open,

    // AW queue head
    input wire aw_valid,
    input wire [`HL_S_ID_W-1:0] aw_id,
    input wire [`HL_ADDR_W-1:0] aw_addr,
    input wire [7:0] aw_len,
    input wire [2:0] aw_size,
    input wire [1:0] aw_burst,
    input wire [`HL_QOS_W-1:0] aw_qos,
    input wire [`HL_SIG_W-1:0] aw_signature,
    output wire aw_pop,

    // W channel
    input wire [`HL_S_DATA_W-1:0] s_axi_wdata,
    input wire [`HL_S_STRB_W-1:0] s_axi_wstrb,
    input wire s_axi_wvalid,
    output wire s_axi_wready,

    // assembled lines ready to issue
    output wire line_valid,
    output wire [`HL_LINE_ADDR_W-1:0] line_addr,
    output wire [`HL_SIG_W-1:0] line_signature,
    output wire [`HL_QOS_W-1:0] line_qos,
    output wire [`HL_IDX_W-2:0] line_entry,
    input wire line_pop,

    // line data at each bank queue head
    input wire [`HL_NUM_BANKS*(`HL_IDX_W-1)-1:0] bank_entry,
    output wire [`HL_NUM_BANKS*`HL_LINE_W-1:0] bank_wdata,
    output wire [`HL_NUM_BANKS*`HL_MASK_W-1:0] bank_wmask,

    // write acknowledgements
    input wire rsp_valid,
    input wire [`HL_IDX_W-1:0] rsp_index,
    input wire rsp_error,

    // B channel
    output wire [`HL_S_ID_W-1:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,

    // state seen by the checker
    output wire [WR_LINES-1:0] entry_free,
    output wire [WR_LINES-1:0] bursts_busy
);

  localparam ENTRY_W = (WR_LINES > 1) ? $clog2(WR_LINES) : 1;
  localparam BURSTS = WR_LINES;
  localparam BURST_W = ENTRY_W;
  localparam COUNT_W = `HL_IDX_W;
  localparam LEFT_W = 9;
  localparam WRAP_LEN_W = 4;
  localparam QUEUE_W = `HL_LINE_ADDR_W + `HL_SIG_W + `HL_QOS_W + `HL_IDX_W - 1;
  localparam QUEUE_COUNT_W = $clog2(WR_LINES + 1);

  // line entries
  reg [WR_LINES-1:0] free_reg;
  // four bank heads read the line data and beats write it by byte, so it is kept in flops
  reg [WR_LINES*`HL_LINE_W-1:0] data_reg;
  reg [`HL_MASK_W-1:0] mask_reg[0:WR_LINES-1];
  reg [BURST_W-1:0] owner_reg[0:WR_LINES-1];

  // burst being assembled
  reg started_reg;
  reg [`HL_ADDR_W-1:0] beat_addr_reg;
  reg [LEFT_W-1:0] left_reg;
  reg [BURST_W-1:0] burst_reg;
  reg open_reg;
  reg [`HL_IDX_W-2:0] open_entry_reg;

  // write tracker, one entry per burst, ordered by id through a dependency vector
  reg [BURSTS-1:0] track_busy_reg;
  reg [BURSTS-1:0] track_depend_reg[0:BURSTS-1];
  reg [`HL_S_ID_W-1:0] track_id_reg[0:BURSTS-1];
  reg [COUNT_W-1:0] track_count_reg[0:BURSTS-1];
  reg [BURSTS-1:0] track_closed_reg;
  reg [BURSTS-1:0] track_error_reg;

  // B register
  reg b_valid_reg;
  reg [`HL_S_ID_W-1:0] b_id_reg;
  reg [1:0] b_resp_reg;

  integer i;

  assign entry_free  = free_reg;
  assign bursts_busy = track_busy_reg;

  // free entry pick
  reg [`HL_IDX_W-2:0] free_pick;
  always @(*) begin
    free_pick = {(`HL_IDX_W - 1) {1'b0}};
    for (i = WR_LINES - 1; i >= 0; i = i - 1) begin
      if (free_reg[i]) free_pick = i[`HL_IDX_W-2:0];
    end
  end

  // free tracker pick
  reg [BURST_W-1:0] track_pick;
  always @(*) begin
    track_pick = {BURST_W{1'b0}};
    for (i = BURSTS - 1; i >= 0; i = i - 1) begin
      if (!track_busy_reg[i]) track_pick = i[BURST_W-1:0];
    end
  end

  wire track_room = ~&track_busy_reg;

  assign s_axi_wready = rst_n && port_open && aw_valid && (started_reg || track_room) &&
      (open_reg || |free_reg);

  wire beat = s_axi_wvalid && s_axi_wready;

  // beat address
  wire [`HL_ADDR_W-1:0] addr = started_reg ? beat_addr_reg : aw_addr;
  wire [LEFT_W-1:0] left = started_reg ? left_reg : {1'b0, aw_len} + 1'b1;
  wire [BURST_W-1:0] burst = started_reg ? burst_reg : track_pick;
  wire [`HL_IDX_W-2:0] entry = open_reg ? open_entry_reg : free_pick;
  wire [ENTRY_W-1:0] entry_index = entry[ENTRY_W-1:0];

  wire [`HL_ADDR_W-1:0] size_mask = ~({`HL_ADDR_W{1'b1}} << aw_size);
  wire [`HL_ADDR_W-1:0] wrap_mask = ({{(`HL_ADDR_W - WRAP_LEN_W) {1'b0}}, aw_len[WRAP_LEN_W-1:0]} << aw_size) | size_mask;
  wire [`HL_ADDR_W-1:0] step_sum = (addr & ~size_mask) + size_mask + 1'b1;
  reg [`HL_ADDR_W-1:0] next_addr;
  always @(*) begin
    case (aw_burst)
      `HL_BURST_FIXED: next_addr = addr;
      `HL_BURST_WRAP: next_addr = (addr & ~wrap_mask) | (step_sum & wrap_mask);
      default: next_addr = step_sum;
    endcase
  end

  wire last_beat = left == {{(LEFT_W - 1) {1'b0}}, 1'b1};
  wire line_done = last_beat ||
      next_addr[`HL_ADDR_W-1:`HL_OFFSET_W] != addr[`HL_ADDR_W-1:`HL_OFFSET_W];

  // byte lanes of this beat
  wire [`HL_S_STRB_W-1:0] lane_ones = ~({`HL_S_STRB_W{1'b1}} << (6'd1 << aw_size));
  wire [`HL_S_STRB_W-1:0] lanes = (lane_ones << (addr[4:0] & ~size_mask[4:0])) &
      ({`HL_S_STRB_W{1'b1}} << addr[4:0]);
  wire [`HL_S_STRB_W-1:0] beat_strobe = s_axi_wstrb & lanes;
  wire [`HL_MASK_W-1:0] beat_mask = addr[5] ? {beat_strobe, {`HL_S_STRB_W{1'b0}}} :
      {{`HL_S_STRB_W{1'b0}}, beat_strobe};

  assign aw_pop = beat && last_beat;

  // acknowledgement
  wire ack = rsp_valid && rsp_index[`HL_IDX_W-1];
  wire unused_index = &{1'b0, rsp_index};
  wire [ENTRY_W-1:0] ack_entry = rsp_index[ENTRY_W-1:0];
  wire [BURST_W-1:0] ack_burst = owner_reg[ack_entry];

  // B retire, any burst whose lines are all acknowledged and whose id has no older burst
  reg [BURSTS-1:0] track_done;
  always @(*) begin
    for (i = 0; i < BURSTS; i = i + 1) begin
      track_done[i] = track_busy_reg[i] && track_closed_reg[i] && ~|track_depend_reg[i] &&
          track_count_reg[i] == {COUNT_W{1'b0}};
    end
  end

  wire retire = |track_done && (!b_valid_reg || s_axi_bready);
  wire [BURSTS-1:0] retire_grant;

  hl_arb_rr #(
      .N(BURSTS)
  ) u_b_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(track_done),
      .advance(retire),
      .grant(retire_grant)
  );

  reg [BURST_W-1:0] retire_burst;
  always @(*) begin
    retire_burst = {BURST_W{1'b0}};
    for (i = 0; i < BURSTS; i = i + 1) begin
      if (retire_grant[i]) retire_burst = retire_burst | i[BURST_W-1:0];
    end
  end

  wire [BURSTS-1:0] release_burst = retire ? retire_grant : {BURSTS{1'b0}};
  wire allocate = beat && !started_reg;

  // assembly state
  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
      beat_addr_reg <= {`HL_ADDR_W{1'b0}};
      left_reg <= {LEFT_W{1'b0}};
      burst_reg <= {BURST_W{1'b0}};
      open_reg <= 1'b0;
      open_entry_reg <= {(`HL_IDX_W - 1) {1'b0}};
    end else if (beat) begin
      started_reg <= !last_beat;
      beat_addr_reg <= next_addr;
      left_reg <= left - 1'b1;
      burst_reg <= burst;
      open_reg <= !line_done;
      open_entry_reg <= entry;
    end
  end

  // line entries
  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {WR_LINES{1'b1}};
    end else begin
      if (ack) begin
        free_reg[ack_entry] <= 1'b1;
      end
      if (beat && !open_reg) begin
        free_reg[entry_index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      owner_reg[entry_index] <= burst;
      mask_reg[entry_index]  <= open_reg ? (mask_reg[entry_index] | beat_mask) : beat_mask;
      for (i = 0; i < `HL_MASK_W; i = i + 1) begin
        if (beat_mask[i]) begin
          data_reg[entry_index*`HL_LINE_W+8*i+:8] <= s_axi_wdata[8*(i%`HL_S_STRB_W)+:8];
        end
      end
    end
  end

  // tracker
  reg [BURSTS-1:0] same_id;
  always @(*) begin
    for (i = 0; i < BURSTS; i = i + 1) begin
      same_id[i] = track_id_reg[i] == aw_id;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      track_busy_reg   <= {BURSTS{1'b0}};
      track_closed_reg <= {BURSTS{1'b0}};
      track_error_reg  <= {BURSTS{1'b0}};
      for (i = 0; i < BURSTS; i = i + 1) begin
        track_count_reg[i]  <= {COUNT_W{1'b0}};
        track_depend_reg[i] <= {BURSTS{1'b0}};
      end
    end else begin
      track_busy_reg <= (track_busy_reg & ~release_burst) |
          (allocate ? ({{(BURSTS - 1) {1'b0}}, 1'b1} << burst) : {BURSTS{1'b0}});

      for (i = 0; i < BURSTS; i = i + 1) begin
        if (allocate && burst == i[BURST_W-1:0]) begin
          track_count_reg[i]  <= {{(COUNT_W - 1) {1'b0}}, line_done};
          track_closed_reg[i] <= last_beat;
          track_error_reg[i]  <= 1'b0;
          track_depend_reg[i] <= track_busy_reg & ~release_burst & same_id;
        end else begin
          track_depend_reg[i] <= track_depend_reg[i] & ~release_burst;
          track_count_reg[i] <= track_count_reg[i] +
              {{(COUNT_W - 1) {1'b0}}, beat && line_done && burst == i[BURST_W-1:0]} -
              {{(COUNT_W - 1) {1'b0}}, ack && ack_burst == i[BURST_W-1:0]};
          if (beat && last_beat && burst == i[BURST_W-1:0]) begin
            track_closed_reg[i] <= 1'b1;
          end
          if (ack && rsp_error && ack_burst == i[BURST_W-1:0]) begin
            track_error_reg[i] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (allocate) begin
      track_id_reg[burst] <= aw_id;
    end
  end

  // B output
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      b_id_reg <= {`HL_S_ID_W{1'b0}};
      b_resp_reg <= `HL_RESP_OKAY;
    end else if (retire) begin
      b_valid_reg <= 1'b1;
      b_id_reg <= track_id_reg[retire_burst];
      b_resp_reg <= track_error_reg[retire_burst] ? `HL_RESP_SLVERR : `HL_RESP_OKAY;
    end else if (s_axi_bready) begin
      b_valid_reg <= 1'b0;
    end
  end

  assign s_axi_bvalid = rst_n && b_valid_reg;
  assign s_axi_bid = b_id_reg;
  assign s_axi_bresp = b_resp_reg;

  // completed lines
  wire unused_queue_full;
  wire queue_empty;
  wire [QUEUE_COUNT_W-1:0] unused_queue_count;
  wire [QUEUE_W-1:0] queue_head;

  hl_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(WR_LINES)
  ) u_line_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(beat && line_done),
      .push_data({addr[`HL_ADDR_W-1:`HL_OFFSET_W], aw_signature, aw_qos, entry}),
      .pop(line_pop),
      .pop_data(queue_head),
      .full(unused_queue_full),
      .empty(queue_empty),
      .count(unused_queue_count)
  );

  assign line_valid = !queue_empty;
  assign line_addr = queue_head[QUEUE_W-1-:`HL_LINE_ADDR_W];
  assign line_signature = queue_head[`HL_QOS_W+`HL_IDX_W-1+:`HL_SIG_W];
  assign line_qos = queue_head[`HL_IDX_W-1+:`HL_QOS_W];
  assign line_entry = queue_head[`HL_IDX_W-2:0];

  // line data for each bank queue head
  genvar bank;
  generate
    for (bank = 0; bank < `HL_NUM_BANKS; bank = bank + 1) begin : g_bank
      wire [`HL_IDX_W-2:0] head_field = bank_entry[bank*(`HL_IDX_W-1)+:`HL_IDX_W-1];
      wire [ENTRY_W-1:0] head_entry = head_field[ENTRY_W-1:0];
      wire unused_field = &{1'b0, head_field};
      assign bank_wdata[bank*`HL_LINE_W+:`HL_LINE_W] = data_reg[head_entry*`HL_LINE_W+:`HL_LINE_W];
      assign bank_wmask[bank*`HL_MASK_W+:`HL_MASK_W] = mask_reg[head_entry];
    end
  endgenerate

endmodule
