`include "hl_defs.vh"

module hl_mshr_chk #(
    parameter NUM_MSHRS = 32,
    parameter FILL_ENTRIES = 8,
    parameter NUM_TARGETS = 64,
    parameter MSHR_CNT_W = 6,
    parameter TGT_CNT_W = 7,
    parameter MSHR_W = 5
) (
    input logic clk,
    input logic rst_n,

    input logic mq_valid,
    input logic mq_write,
    input logic [`HL_PORT_W-1:0] mq_port,
    input logic [`HL_IDX_W-1:0] mq_index,
    input logic [`HL_LINE_ADDR_W-1:0] mq_line_addr,
    input logic mp_rsp_valid,
    input logic [`HL_PORT_W-1:0] mp_rsp_port,
    input logic [`HL_IDX_W-1:0] mp_rsp_index,
    input logic mp_rsp_error,
    input logic sv_rsp_valid,
    input logic mem_rd_valid,
    input logic fill_valid,
    input logic wbq_valid,
    input logic [MSHR_CNT_W-1:0] mshr_free,
    input logic [TGT_CNT_W-1:0] target_free,
    input logic mem_rsp_valid,
    input logic [`HL_MSHR_ID_W-1:0] mem_rsp_mshr,
    input logic fill_take,
    input logic [$clog2(FILL_ENTRIES)-1:0] fill_id,
    input logic [`HL_LINE_ADDR_W-1:0] fill_line_addr,
    input logic fill_done_valid,
    input logic [$clog2(FILL_ENTRIES)-1:0] fill_done_id,

    input logic [NUM_MSHRS-1:0] valid,
    input logic [NUM_MSHRS-1:0] issued,
    input logic [NUM_MSHRS-1:0] arrived,
    input logic [`HL_LINE_ADDR_W-1:0] line[NUM_MSHRS],
    input logic alloc,
    input logic [2:0] fb_state[FILL_ENTRIES],
    input logic [`HL_LINE_ADDR_W-1:0] fb_line[FILL_ENTRIES],
    input logic [NUM_TARGETS-1:0] target_valid,

    input logic [`HL_LINE_ADDR_W-1:0] mnt_probe_line_addr,
    input logic [`HL_LINE_ADDR_W-1:0] mnt_probe_mask,
    input logic mnt_probe_hit,
    input logic move,
    input logic drain_valid,
    input logic drain_direct,
    input logic [MSHR_W-1:0] drain_id,
    input logic [$clog2(FILL_ENTRIES)-1:0] serve_entry,
    input logic pick_valid,
    input logic [NUM_MSHRS-1:0] pick,
    input logic [MSHR_W-1:0] pick_id,
    input logic [NUM_MSHRS-1:0] complete,
    input logic [`HL_MASK_W-1:0] wmask[NUM_MSHRS],
    input logic [NUM_MSHRS-1:0] full,
    input logic [NUM_MSHRS-1:0] read_hot,
    input logic [MSHR_W-1:0] read_id
);

  localparam logic [2:0] FB_FREE = 3'd0;
  localparam logic [2:0] FB_WAIT = 3'd1;
  localparam logic [2:0] FB_OFFER = 3'd2;
  localparam logic [2:0] FB_TAKEN = 3'd3;

  // ownership
  logic mshr_twice;
  logic mshr_and_fill;
  logic fill_twice;
  logic fb_hit_late;
  int   free_entries;

  always_comb begin
    mshr_twice = 1'b0;
    mshr_and_fill = 1'b0;
    fill_twice = 1'b0;
    fb_hit_late = 1'b0;
    free_entries = 0;
    for (int i = 0; i < NUM_MSHRS; i++) begin
      if (!valid[i]) free_entries++;
      for (int k = i + 1; k < NUM_MSHRS; k++)
      if (valid[i] && valid[k] && line[i] == line[k]) mshr_twice = 1'b1;
      for (int j = 0; j < FILL_ENTRIES; j++)
      if (valid[i] && fb_state[j] != FB_FREE && line[i] == fb_line[j]) mshr_and_fill = 1'b1;
    end
    for (int j = 0; j < FILL_ENTRIES; j++) begin
      for (int k = j + 1; k < FILL_ENTRIES; k++)
      if (fb_state[j] != FB_FREE && fb_state[k] != FB_FREE && fb_line[j] == fb_line[k])
        fill_twice = 1'b1;
      if (mq_valid && fb_state[j] != FB_FREE && fb_state[j] != FB_WAIT && fb_line[j] == mq_line_addr)
        fb_hit_late = 1'b1;
    end
  end

  a_mshr_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_twice)
  else $error("two MSHRs own one line");

  a_mshr_fill_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_and_fill)
  else $error("an MSHR and a fill-buffer entry own one line");

  a_fill_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_twice)
  else $error("two fill-buffer entries own one line");

  // a request reaching the fill buffer after the fill was offered would be lost
  a_fill_hit_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !fb_hit_late)
  else $error("request found a fill-buffer entry that was already offered");

  // write acknowledgement
  a_write_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
    mq_valid && mq_write |-> mp_rsp_valid && mp_rsp_index == mq_index && mp_rsp_port == mq_port &&
        !mp_rsp_error)
  else $error("write not acknowledged");

  a_rsp_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) mp_rsp_valid |-> mq_valid)
  else $error("same-cycle response without a request");

  a_read_ack_only_on_fill_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    mq_valid && !mq_write && mp_rsp_valid |-> mp_rsp_index == mq_index && mp_rsp_port == mq_port)
  else $error("read answered with another index");

  // counters
  // a line that entered the move stage from its memory response is counted free already
  a_mshr_free_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(mshr_free) <= NUM_MSHRS &&
        int'(mshr_free) == free_entries + int'(drain_valid && drain_direct))
  else $error("mshr_free out of range");

  a_direct_moves :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid && drain_direct |-> move)
  else $error("a line counted free before its move did not move");

  // the pick register holds one waiting MSHR with complete data, or none
  a_pick_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |-> complete[pick_id] && pick == NUM_MSHRS'(1) << pick_id)
  else $error("picked MSHR is not waiting with complete data");

  a_pick_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_valid |-> pick == '0)
  else $error("pick register holds an MSHR while empty");

  // the read register's valid, formed a cycle ahead, agrees with its MSHR's state
  logic [NUM_MSHRS-1:0] whole;
  always_comb begin
    for (int i = 0; i < NUM_MSHRS; i++) whole[i] = &wmask[i];
  end

  a_full_mask :
  assert property (@(posedge clk) disable iff (!rst_n) full == whole)
  else $error("whole-line flags differ from the byte masks");

  a_read_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_hot == '0 || read_hot == NUM_MSHRS'(1) << read_id)
  else $error("read register holds two MSHRs or differs from its number");

  a_read_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_rd_valid == |(read_hot & valid & ~issued & ~whole))
  else $error("memory read offered for an MSHR that does not wait for it");

  // targets are served only during the wait of their entry, which ends after the last one
  a_serve_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    sv_rsp_valid |-> fb_state[serve_entry] == FB_WAIT)
  else $error("target served from an entry that is not waiting");

  a_target_free_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(target_free) <= NUM_TARGETS && int'(target_free) == NUM_TARGETS - $countones(
      target_valid
  ))
  else $error("target_free out of range");

  a_alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_entries != 0)
  else $error("miss with no free MSHR");

  a_read_target_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    mq_valid && !mq_write && !mp_rsp_valid |-> target_free != 0)
  else $error("read target with no free slot");

  // memory responses
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_rsp_valid |-> int'(mem_rsp_mshr) < NUM_MSHRS && valid[mem_rsp_mshr[MSHR_W-1:0]] &&
        issued[mem_rsp_mshr[MSHR_W-1:0]] && !arrived[mem_rsp_mshr[MSHR_W-1:0]])
  else $error("memory response for no outstanding read");

  a_fill_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_done_valid |-> fb_state[fill_done_id] == FB_TAKEN)
  else $error("fill done for an entry not taken");

  a_fill_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> fill_valid)
  else $error("fill taken while none offered");

  a_fill_offer_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid |-> fb_state[fill_id] == FB_OFFER && fb_line[fill_id] == fill_line_addr)
  else $error("offered fill does not match its entry");

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !sv_rsp_valid && !mem_rd_valid && !fill_valid && !wbq_valid)
  else $error("valid output during reset");

  // the maintenance probe sees every line held by an MSHR or a fill-buffer entry
  logic probe_expected;
  always_comb begin
    probe_expected = 1'b0;
    for (int i = 0; i < NUM_MSHRS; i++) begin
      if (valid[i] && ((line[i] ^ mnt_probe_line_addr) & mnt_probe_mask) == '0)
        probe_expected = 1'b1;
    end
    for (int j = 0; j < FILL_ENTRIES; j++) begin
      if (fb_state[j] != FB_FREE && ((fb_line[j] ^ mnt_probe_line_addr) & mnt_probe_mask) == '0)
        probe_expected = 1'b1;
    end
  end

  a_mnt_probe :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_probe_hit == probe_expected)
  else $error("maintenance probe differs from the held lines");

  // a line leaves the MSHRs only by its move and is in the fill buffer at the same edge, so
  // the probe never loses it
  logic [NUM_MSHRS-1:0] valid_last;
  logic [NUM_MSHRS-1:0] moved_last;
  logic kept_last;
  logic [`HL_LINE_ADDR_W-1:0] kept_line;
  always_ff @(posedge clk) begin
    valid_last <= valid;
    moved_last <= move ? NUM_MSHRS'(1) << drain_id : '0;
    kept_last  <= rst_n && move;
    kept_line  <= line[drain_id];
  end

  logic kept_found;
  always_comb begin
    kept_found = 1'b0;
    for (int j = 0; j < FILL_ENTRIES; j++) begin
      if (fb_state[j] != FB_FREE && fb_line[j] == kept_line) kept_found = 1'b1;
    end
  end

  a_mshr_leaves_by_move :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_last & ~valid & ~moved_last) == '0)
  else $error("an MSHR was freed without a move");

  a_move_in_fill_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) kept_last |-> kept_found)
  else $error("a moved line is not in the fill buffer");

endmodule

bind hl_mshr hl_mshr_chk #(
    .NUM_MSHRS(NUM_MSHRS),
    .FILL_ENTRIES(FILL_ENTRIES),
    .NUM_TARGETS(NUM_TARGETS),
    .MSHR_CNT_W(MSHR_CNT_W),
    .TGT_CNT_W(TGT_CNT_W),
    .MSHR_W(MSHR_W)
) u_hl_mshr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mq_valid(mq_valid),
    .mq_write(mq_write),
    .mq_port(mq_port),
    .mq_index(mq_index),
    .mq_line_addr(mq_line_addr),
    .mp_rsp_valid(mp_rsp_valid),
    .mp_rsp_port(mp_rsp_port),
    .mp_rsp_index(mp_rsp_index),
    .mp_rsp_error(mp_rsp_error),
    .sv_rsp_valid(sv_rsp_valid),
    .mem_rd_valid(mem_rd_valid),
    .fill_valid(fill_valid),
    .wbq_valid(wbq_valid),
    .mshr_free(mshr_free),
    .target_free(target_free),
    .mem_rsp_valid(mem_rsp_valid),
    .mem_rsp_mshr(mem_rsp_mshr),
    .fill_take(fill_take),
    .fill_id(fill_id),
    .fill_line_addr(fill_line_addr),
    .fill_done_valid(fill_done_valid),
    .fill_done_id(fill_done_id),
    .valid(valid_reg),
    .issued(issued_reg),
    .arrived(arrived_reg),
    .line(line_reg),
    .alloc(alloc),
    .fb_state(u_fill.state_reg),
    .fb_line(u_fill.line_reg),
    .target_valid(u_targets.valid_reg),
    .mnt_probe_line_addr(mnt_probe_line_addr),
    .mnt_probe_mask(mnt_probe_mask),
    .mnt_probe_hit(mnt_probe_hit),
    .move(move),
    .drain_valid(drain_valid_reg),
    .drain_direct(drain_direct_reg),
    .drain_id(drain_id_reg),
    .serve_entry(serve_entry),
    .pick_valid(pick_valid_reg),
    .pick(pick_reg),
    .pick_id(pick_id_reg),
    .complete(complete),
    .wmask(wmask_reg),
    .full(full_reg),
    .read_hot(read_hot_reg),
    .read_id(read_id_reg)
);
