`include "hl_defs.vh"

module hl_port_order_chk #(
    parameter BANK_LIMIT = 6,
    parameter RESPONSE_LIMIT = 24
) (
    input logic clk,
    input logic rst_n,

    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic [`HL_S_ID_W-1:0] s_axi_arid,
    input logic [7:0] s_axi_arlen,
    input logic [`HL_QOS_W-1:0] s_axi_arqos,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic [`HL_S_ID_W-1:0] s_axi_rid,
    input logic s_axi_rlast,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic [`HL_S_ID_W-1:0] s_axi_awid,
    input logic [7:0] s_axi_awlen,
    input logic [`HL_QOS_W-1:0] s_axi_awqos,
    input logic s_axi_wvalid,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [`HL_S_ID_W-1:0] s_axi_bid,

    input logic [`HL_NUM_BANKS-1:0] req_valid,
    input logic [`HL_NUM_BANKS-1:0] req_ready,
    input logic [`HL_NUM_BANKS*`HL_IDX_W-1:0] req_index,
    input logic rsp_valid,
    input logic [`HL_IDX_W-1:0] rsp_index
);

  localparam IDS = 1 << `HL_S_ID_W;
  localparam INDEXES = 1 << `HL_IDX_W;

  typedef struct {
    int beats;
    longint start;
    bit timed;
  } burst_t;

  burst_t reads[IDS][$];
  burst_t writes[IDS][$];
  int read_beat[IDS];
  longint cycle;

  // line requests open at the banks, with their age
  bit open_line[INDEXES];
  int line_age[INDEXES];

  // The response bound holds for bursts of one or two beats of AxQOS 0, taken while
  // the port was idle or already timed, as long as R and B are never stalled, W never pauses,
  // and the banks take every request and answer it within BANK_LIMIT cycles.
  bit timing;
  int outstanding;
  bit calm;

  always_comb begin
    calm = s_axi_rready && s_axi_bready && s_axi_wvalid && &req_ready;
    for (int i = 0; i < INDEXES; i++) if (open_line[i] && line_age[i] >= BANK_LIMIT) calm = 1'b0;
  end

  wire  ar_fire = s_axi_arvalid && s_axi_arready;
  wire  aw_fire = s_axi_awvalid && s_axi_awready;
  wire  r_fire = s_axi_rvalid && s_axi_rready;
  wire  b_fire = s_axi_bvalid && s_axi_bready;
  wire  short_ar = s_axi_arlen < 2;
  wire  short_aw = s_axi_awlen < 2;

  logic r_spare;
  logic r_order;
  logic b_spare;
  logic r_late;
  logic b_late;

  always_comb begin
    r_spare = r_fire && reads[s_axi_rid].size() == 0;
    b_spare = b_fire && writes[s_axi_bid].size() == 0;
    r_order = 1'b1;
    r_late  = 1'b0;
    b_late  = 1'b0;
    if (r_fire && !r_spare) begin
      r_order = s_axi_rlast == (read_beat[s_axi_rid] + 1 == reads[s_axi_rid][0].beats);
      r_late = s_axi_rlast && reads[s_axi_rid][0].timed && timing &&
          cycle - reads[s_axi_rid][0].start >= RESPONSE_LIMIT;
    end
    if (b_fire && !b_spare)
      b_late = writes[s_axi_bid][0].timed && timing &&
          cycle - writes[s_axi_bid][0].start >= RESPONSE_LIMIT;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        reads[i].delete();
        writes[i].delete();
        read_beat[i] = 0;
      end
      for (int i = 0; i < INDEXES; i++) open_line[i] = 1'b0;
      outstanding = 0;
      timing = 1'b0;
    end else begin
      for (int i = 0; i < INDEXES; i++) if (open_line[i]) line_age[i]++;
      if (rsp_valid) open_line[rsp_index] = 1'b0;
      for (int b = 0; b < `HL_NUM_BANKS; b++) begin
        if (req_valid[b] && req_ready[b]) begin
          open_line[req_index[b*`HL_IDX_W+:`HL_IDX_W]] = 1'b1;
          line_age[req_index[b*`HL_IDX_W+:`HL_IDX_W]]  = 0;
        end
      end

      if (outstanding == 0 && calm) timing = 1'b1;
      if (!calm || ar_fire && (!short_ar || s_axi_arqos != 0) ||
          aw_fire && (!short_aw || s_axi_awqos != 0))
        timing = 1'b0;

      if (r_fire && !r_spare) begin
        if (s_axi_rlast) begin
          void'(reads[s_axi_rid].pop_front());
          read_beat[s_axi_rid] = 0;
          outstanding--;
        end else begin
          read_beat[s_axi_rid]++;
        end
      end
      if (b_fire && !b_spare) begin
        void'(writes[s_axi_bid].pop_front());
        outstanding--;
      end
      if (ar_fire) begin
        reads[s_axi_arid].push_back('{int'(s_axi_arlen) + 1, cycle, timing});
        outstanding++;
      end
      if (aw_fire) begin
        writes[s_axi_awid].push_back('{int'(s_axi_awlen) + 1, cycle, timing});
        outstanding++;
      end
    end
    cycle <= cycle + 1;
  end

  initial cycle = 0;

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) !r_spare)
  else $error("R beat with no read burst of its ID outstanding");

  a_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) r_order)
  else $error("RLAST does not end the oldest read burst of its ID");

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) !b_spare)
  else $error("B with no write burst of its ID outstanding");

  a_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !r_late && !b_late)
  else $error("burst answered later than the response bound");

endmodule

bind hl_port hl_port_order_chk u_port_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_arid(s_axi_arid),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arqos(s_axi_arqos),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awid(s_axi_awid),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awqos(s_axi_awqos),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_bid(s_axi_bid),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_index(req_index),
    .rsp_valid(rsp_valid),
    .rsp_index(rsp_index)
);
