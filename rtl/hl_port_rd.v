`include "hl_defs.vh"

module hl_port_rd #(
    parameter ROB_LINES = 64
) (
    input wire clk,
    input wire rst_n,

    // line allocation from the splitter
    output wire free_valid,
    output wire [`HL_IDX_W-2:0] free_line,
    input wire alloc_valid,
    input wire [`HL_S_ID_W-1:0] alloc_id,
    input wire [`HL_OFFSET_W-1:0] alloc_offset,
    input wire [2:0] alloc_size,
    input wire [`HL_OFFSET_W:0] alloc_beats,
    input wire [`HL_OFFSET_W-1:0] alloc_wrap_mask,
    input wire alloc_fixed,
    input wire alloc_last,

    // line responses
    input wire rsp_valid,
    input wire [`HL_IDX_W-1:0] rsp_index,
    input wire [ROB_LINES-1:0] rsp_fill,
    input wire [`HL_LINE_W-1:0] rsp_data,
    input wire rsp_error,

    // R channel
    output wire [`HL_S_ID_W-1:0] s_axi_rid,
    output wire [`HL_S_DATA_W-1:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready,

    // state seen by the checker
    output wire [ROB_LINES-1:0] line_busy,
    output wire [ROB_LINES-1:0] line_filled
);

  localparam ROB_W = (ROB_LINES > 1) ? $clog2(ROB_LINES) : 1;
  localparam BEAT_W = `HL_OFFSET_W + 1;
  localparam WORD_W = `HL_LINE_W + 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam OUT_W = `HL_S_ID_W + `HL_S_DATA_W + 2 + 1;

  // line state
  reg [ROB_LINES-1:0] busy_reg;
  reg [ROB_LINES-1:0] filled_reg;
  reg [ROB_LINES-1:0] depend_reg[0:ROB_LINES-1];
  reg [`HL_S_ID_W-1:0] id_reg[0:ROB_LINES-1];
  reg [`HL_OFFSET_W-1:0] offset_reg[0:ROB_LINES-1];
  reg [2:0] size_reg[0:ROB_LINES-1];
  reg [BEAT_W-1:0] beats_reg[0:ROB_LINES-1];
  reg [`HL_OFFSET_W-1:0] wrap_mask_reg[0:ROB_LINES-1];
  reg [ROB_LINES-1:0] fixed_reg;
  reg [ROB_LINES-1:0] last_reg;

  // streaming line
  reg current_valid_reg;
  reg [ROB_W-1:0] current_line_reg;
  reg [`HL_OFFSET_W-1:0] current_offset_reg;
  reg [BEAT_W-1:0] current_left_reg;
  reg [2:0] current_size_reg;
  reg [`HL_OFFSET_W-1:0] current_wrap_mask_reg;
  reg current_fixed_reg;
  reg current_last_reg;
  reg [`HL_S_ID_W-1:0] current_id_reg;
  reg current_bypass_reg;

  // beat read stage
  reg beat_valid_reg;
  reg beat_bypass_reg;
  reg beat_half_reg;
  reg beat_last_reg;
  reg [`HL_S_ID_W-1:0] beat_id_reg;
  reg [WORD_W-1:0] bypass_word_reg;

  wire [WORD_W-1:0] ram_word;
  wire unused_out_full;
  wire out_empty;
  wire [OUT_COUNT_W-1:0] out_count;
  wire [OUT_W-1:0] out_head;

  integer i;

  assign line_busy   = busy_reg;
  assign line_filled = filled_reg;

  // free line pick
  reg [ROB_W-1:0] free_pick;
  reg [`HL_IDX_W-2:0] free_field;
  always @(*) begin
    free_pick = {ROB_W{1'b0}};
    for (i = ROB_LINES - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) free_pick = i[ROB_W-1:0];
    end
    free_field = {(`HL_IDX_W - 1) {1'b0}};
    free_field[ROB_W-1:0] = free_pick;
  end

  assign free_valid = ~&busy_reg;
  assign free_line  = free_field;

  // arriving read response
  wire rsp_read = rsp_valid && !rsp_index[`HL_IDX_W-1];
  wire [ROB_W-1:0] rsp_line = rsp_index[ROB_W-1:0];
  wire unused_index = &{1'b0, rsp_index};

  // lines at the head of their id with data present or arriving
  // The arriving line comes decoded from the crossbar register (rsp_fill), so no index compare
  // sits in front of the line arbiter.
  reg [ROB_LINES-1:0] line_ready;
  always @(*) begin
    for (i = 0; i < ROB_LINES; i = i + 1) begin
      line_ready[i] = busy_reg[i] && ~|depend_reg[i] && (filled_reg[i] || rsp_fill[i]);
    end
  end

  // output credit covers the beat in the read stage and the one issued now
  wire credit = ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, beat_valid_reg}) < OUT_DEPTH;

  wire [ROB_LINES-1:0] grant;
  wire start_line = !current_valid_reg && credit && |line_ready;

  hl_arb_rr #(
      .N(ROB_LINES)
  ) u_line_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(line_ready),
      .advance(start_line),
      .grant(grant)
  );

  // fields of the granted line, selected by the one-hot grant
  reg [ROB_W-1:0] grant_line;
  reg [`HL_OFFSET_W-1:0] grant_offset;
  reg [BEAT_W-1:0] grant_beats;
  reg [2:0] grant_size;
  reg [`HL_OFFSET_W-1:0] grant_wrap_mask;
  reg [`HL_S_ID_W-1:0] grant_id;
  always @(*) begin
    grant_line = {ROB_W{1'b0}};
    grant_offset = {`HL_OFFSET_W{1'b0}};
    grant_beats = {BEAT_W{1'b0}};
    grant_size = 3'd0;
    grant_wrap_mask = {`HL_OFFSET_W{1'b0}};
    grant_id = {`HL_S_ID_W{1'b0}};
    for (i = 0; i < ROB_LINES; i = i + 1) begin
      if (grant[i]) grant_line = grant_line | i[ROB_W-1:0];
      grant_offset = grant_offset | (offset_reg[i] & {`HL_OFFSET_W{grant[i]}});
      grant_beats = grant_beats | (beats_reg[i] & {BEAT_W{grant[i]}});
      grant_size = grant_size | (size_reg[i] & {3{grant[i]}});
      grant_wrap_mask = grant_wrap_mask | (wrap_mask_reg[i] & {`HL_OFFSET_W{grant[i]}});
      grant_id = grant_id | (id_reg[i] & {`HL_S_ID_W{grant[i]}});
    end
  end

  // beat issued this cycle
  wire issue = current_valid_reg ? credit : start_line;
  wire [ROB_W-1:0] issue_line = current_valid_reg ? current_line_reg : grant_line;
  wire [`HL_OFFSET_W-1:0] issue_offset = current_valid_reg ? current_offset_reg : grant_offset;
  wire [BEAT_W-1:0] issue_left = current_valid_reg ? current_left_reg : grant_beats;
  wire [2:0] issue_size = current_valid_reg ? current_size_reg : grant_size;
  wire [`HL_OFFSET_W-1:0] issue_wrap_mask =
      current_valid_reg ? current_wrap_mask_reg : grant_wrap_mask;
  wire issue_fixed = current_valid_reg ? current_fixed_reg : |(grant & fixed_reg);
  wire issue_last = current_valid_reg ? current_last_reg : |(grant & last_reg);
  wire [`HL_S_ID_W-1:0] issue_id = current_valid_reg ? current_id_reg : grant_id;
  wire issue_bypass = current_valid_reg ? current_bypass_reg : !(|(grant & filled_reg));
  // A line that starts frees itself by its one-hot grant and a per-line last-beat flag, so no
  // encoded line number sits between the line arbiter and the order registers.
  localparam [BEAT_W-1:0] ONE_BEAT = 1;
  reg [ROB_LINES-1:0] line_one_beat;
  always @(*) begin
    for (i = 0; i < ROB_LINES; i = i + 1) line_one_beat[i] = beats_reg[i] == ONE_BEAT;
  end

  wire [ROB_LINES-1:0] current_line = {{(ROB_LINES - 1) {1'b0}}, 1'b1} << current_line_reg;
  wire issue_line_done = current_valid_reg ? current_left_reg == ONE_BEAT : |(grant & line_one_beat);
  wire [ROB_LINES-1:0] issue_onehot = current_valid_reg ? current_line : grant;

  // next beat offset within the line
  wire [`HL_OFFSET_W-1:0] size_mask = ~({`HL_OFFSET_W{1'b1}} << issue_size);
  wire [`HL_OFFSET_W-1:0] step_sum = (issue_offset & ~size_mask) + size_mask + 1'b1;
  wire [`HL_OFFSET_W-1:0] next_offset =
      issue_fixed ? issue_offset : (issue_offset & ~issue_wrap_mask) | (step_sum & issue_wrap_mask);

  wire [ROB_LINES-1:0] release_line = (issue && issue_line_done) ? issue_onehot : {ROB_LINES{1'b0}};

  // line state update
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= {ROB_LINES{1'b0}};
      filled_reg <= {ROB_LINES{1'b0}};
      for (i = 0; i < ROB_LINES; i = i + 1) begin
        depend_reg[i] <= {ROB_LINES{1'b0}};
      end
    end else begin
      for (i = 0; i < ROB_LINES; i = i + 1) begin
        depend_reg[i] <= depend_reg[i] & ~release_line;
      end
      busy_reg   <= busy_reg & ~release_line;
      filled_reg <= (filled_reg & ~release_line) | rsp_fill;

      if (alloc_valid) begin
        busy_reg[free_pick]   <= 1'b1;
        filled_reg[free_pick] <= 1'b0;
        for (i = 0; i < ROB_LINES; i = i + 1) begin
          depend_reg[free_pick][i] <= busy_reg[i] && !release_line[i] && id_reg[i] == alloc_id;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      id_reg[free_pick] <= alloc_id;
      offset_reg[free_pick] <= alloc_offset;
      size_reg[free_pick] <= alloc_size;
      beats_reg[free_pick] <= alloc_beats;
      wrap_mask_reg[free_pick] <= alloc_wrap_mask;
      fixed_reg[free_pick] <= alloc_fixed;
      last_reg[free_pick] <= alloc_last;
    end
  end

  // streaming state
  always @(posedge clk) begin
    if (!rst_n) begin
      current_valid_reg <= 1'b0;
      current_line_reg <= {ROB_W{1'b0}};
      current_offset_reg <= {`HL_OFFSET_W{1'b0}};
      current_left_reg <= {BEAT_W{1'b0}};
      current_size_reg <= 3'd0;
      current_wrap_mask_reg <= {`HL_OFFSET_W{1'b0}};
      current_fixed_reg <= 1'b0;
      current_last_reg <= 1'b0;
      current_id_reg <= {`HL_S_ID_W{1'b0}};
      current_bypass_reg <= 1'b0;
    end else if (issue) begin
      current_valid_reg <= !issue_line_done;
      current_line_reg <= issue_line;
      current_offset_reg <= next_offset;
      current_left_reg <= issue_left - 1'b1;
      current_size_reg <= issue_size;
      current_wrap_mask_reg <= issue_wrap_mask;
      current_fixed_reg <= issue_fixed;
      current_last_reg <= issue_last;
      current_id_reg <= issue_id;
      current_bypass_reg <= issue_bypass;
    end
  end

  // bypass word is captured when a line starts from its response
  always @(posedge clk) begin
    if (start_line && issue_bypass) begin
      bypass_word_reg <= {rsp_error, rsp_data};
    end
  end

  // reorder-buffer storage
  hl_ram_1r1w #(
      .DEPTH(ROB_LINES),
      .WIDTH(WORD_W)
  ) u_rob_ram (
      .clk(clk),
      .rd_en(issue && !issue_bypass),
      .rd_addr(issue_line),
      .rd_data(ram_word),
      .wr_en(rsp_read),
      .wr_addr(rsp_line),
      .wr_data({rsp_error, rsp_data}),
      .sleep(1'b0)
  );

  // beat read stage
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_bypass_reg <= 1'b0;
      beat_half_reg <= 1'b0;
      beat_last_reg <= 1'b0;
      beat_id_reg <= {`HL_S_ID_W{1'b0}};
    end else begin
      beat_valid_reg <= issue;
      beat_bypass_reg <= issue_bypass;
      beat_half_reg <= issue_offset[`HL_OFFSET_W-1];
      beat_last_reg <= issue_line_done && issue_last;
      beat_id_reg <= issue_id;
    end
  end

  wire [WORD_W-1:0] beat_word = beat_bypass_reg ? bypass_word_reg : ram_word;
  wire [`HL_S_DATA_W-1:0] beat_data =
      beat_half_reg ? beat_word[`HL_LINE_W-1:`HL_S_DATA_W] : beat_word[`HL_S_DATA_W-1:0];
  wire [1:0] beat_resp = beat_word[`HL_LINE_W] ? `HL_RESP_SLVERR : `HL_RESP_OKAY;

  // R output queue
  hl_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_r_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(beat_valid_reg),
      .push_data({beat_id_reg, beat_resp, beat_last_reg, beat_data}),
      .pop(s_axi_rvalid && s_axi_rready),
      .pop_data(out_head),
      .full(unused_out_full),
      .empty(out_empty),
      .count(out_count)
  );

  assign s_axi_rvalid = rst_n && !out_empty;
  assign s_axi_rid = out_head[OUT_W-1-:`HL_S_ID_W];
  // response and last are forced while the queue is empty, because its storage is not reset
  assign s_axi_rresp = out_empty ? `HL_RESP_OKAY : out_head[`HL_S_DATA_W+1+:2];
  assign s_axi_rlast = !out_empty && out_head[`HL_S_DATA_W];
  assign s_axi_rdata = out_head[`HL_S_DATA_W-1:0];

endmodule
