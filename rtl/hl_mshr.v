`include "hl_defs.vh"

module hl_mshr #(
    parameter NUM_MSHRS = 32,
    parameter FILL_ENTRIES = 8,
    parameter NUM_TARGETS = 64,
    parameter FB_W = $clog2(FILL_ENTRIES),
    parameter MSHR_CNT_W = $clog2(NUM_MSHRS + 1),
    parameter TGT_CNT_W = $clog2(NUM_TARGETS + 1)
) (
    input wire clk,
    input wire rst_n,

    // tag misses at the MSHR stage, one per cycle, in tag-pipeline order
    input wire mq_valid,
    input wire mq_write,
    input wire [`HL_LINE_ADDR_W-1:0] mq_line_addr,
    input wire [`HL_PORT_W-1:0] mq_port,
    input wire [`HL_IDX_W-1:0] mq_index,
    input wire [`HL_SIG_W-1:0] mq_signature,
    input wire [`HL_LINE_W-1:0] mq_wdata,
    input wire [`HL_MASK_W-1:0] mq_wmask,
    input wire mq_no_alloc,
    input wire mq_comp,
    input wire mq_zdet,

    // a write that extracts a resident line, with the old data read (or zeros) and its poison
    input wire mq_extract,
    input wire mq_extract_read,
    input wire mq_poison,
    output wire [`HL_MSHR_ID_W-1:0] mq_alloc_id,

    // old data of an extraction, decompressed
    input wire ext_valid,
    input wire [`HL_MSHR_ID_W-1:0] ext_mshr,
    input wire [`HL_LINE_W-1:0] ext_data,
    input wire ext_error,

    // response in the same cycle as mq_valid, into a reserved place
    output wire mp_rsp_valid,
    output wire [`HL_PORT_W-1:0] mp_rsp_port,
    output wire [`HL_IDX_W-1:0] mp_rsp_index,
    output wire [`HL_LINE_W-1:0] mp_rsp_data,
    output wire mp_rsp_error,

    // read targets, served from the fill buffer
    output wire sv_rsp_valid,
    input wire sv_rsp_ready,
    output wire [`HL_PORT_W-1:0] sv_rsp_port,
    output wire [`HL_IDX_W-1:0] sv_rsp_index,
    output wire [`HL_LINE_W-1:0] sv_rsp_data,
    output wire sv_rsp_error,

    // free resources for admission, registered
    output wire [MSHR_CNT_W-1:0] mshr_free,
    output wire [ TGT_CNT_W-1:0] target_free,

    // fill-buffer probe of the port queue heads at admission
    input wire [`HL_NUM_PORTS*`HL_LINE_ADDR_W-1:0] probe_line_addr,
    output wire [`HL_NUM_PORTS-1:0] probe_hit,

    // the same probe against the fill buffer of the next cycle, three lines per port
    input wire [3*`HL_NUM_PORTS*`HL_LINE_ADDR_W-1:0] next_probe_line_addr,
    output wire [3*`HL_NUM_PORTS-1:0] next_probe_hit,

    // some MSHR or fill-buffer entry holds a line equal to the probe under its mask
    input wire [`HL_LINE_ADDR_W-1:0] mnt_probe_line_addr,
    input wire [`HL_LINE_ADDR_W-1:0] mnt_probe_mask,
    output wire mnt_probe_hit,

    // fills offered to admission
    output wire fill_valid,
    input wire fill_take,
    output wire [FB_W-1:0] fill_id,
    output wire [`HL_LINE_ADDR_W-1:0] fill_line_addr,
    output wire [`HL_LINE_W-1:0] fill_data,
    output wire fill_dirty,
    output wire fill_poison,
    output wire fill_comp,
    output wire [`HL_CLASS_W-1:0] fill_class,
    output wire fill_zdet,
    output wire [`HL_PORT_W-1:0] fill_port,
    output wire [`HL_SIG_W-1:0] fill_signature,

    // fill passed its tag write, or found no way to place it
    input wire fill_done_valid,
    input wire [FB_W-1:0] fill_done_id,
    input wire fill_done_placed,

    // memory reads
    output wire mem_rd_valid,
    input wire mem_rd_ready,
    output wire [`HL_LINE_ADDR_W-1:0] mem_rd_line_addr,
    output wire [`HL_MSHR_ID_W-1:0] mem_rd_mshr,
    input wire mem_rsp_valid,
    input wire [`HL_MSHR_ID_W-1:0] mem_rsp_mshr,
    input wire [`HL_LINE_W-1:0] mem_rsp_data,
    input wire mem_rsp_error,

    // whole-line write-backs of lines that are not placed
    output wire wbq_valid,
    input wire wbq_ready,
    output wire [`HL_LINE_ADDR_W-1:0] wbq_line_addr,
    output wire [`HL_LINE_W-1:0] wbq_data,
    output wire wbq_poison
);

  localparam MSHR_W = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1;
  localparam [MSHR_CNT_W-1:0] MSHR_COUNT = NUM_MSHRS[MSHR_CNT_W-1:0];
  localparam [`HL_MSHR_ID_W:0] MSHR_LIMIT = NUM_MSHRS[`HL_MSHR_ID_W:0];

  integer i;
  integer b;

  // entry state
  reg [NUM_MSHRS-1:0] valid_reg;
  reg [NUM_MSHRS-1:0] issued_reg;
  reg [NUM_MSHRS-1:0] arrived_reg;
  reg [NUM_MSHRS-1:0] error_reg;
  reg [NUM_MSHRS-1:0] written_reg;
  reg [NUM_MSHRS-1:0] draining_reg;
  reg [NUM_MSHRS-1:0] no_alloc_reg;
  reg [NUM_MSHRS-1:0] comp_reg;
  reg [NUM_MSHRS-1:0] zdet_reg;
  reg [NUM_MSHRS-1:0] extract_reg;
  reg drain_extract_reg;
  reg [`HL_MASK_W-1:0] wmask_reg[0:NUM_MSHRS-1];
  reg [NUM_MSHRS-1:0] full_reg;
  reg [`HL_LINE_ADDR_W-1:0] line_reg[0:NUM_MSHRS-1];
  reg [`HL_PORT_W-1:0] port_reg[0:NUM_MSHRS-1];
  reg [`HL_SIG_W-1:0] signature_reg[0:NUM_MSHRS-1];
  reg [MSHR_CNT_W-1:0] free_reg;

  // move stage
  reg drain_valid_reg;
  reg drain_first_reg;
  reg drain_direct_reg;
  reg [MSHR_W-1:0] drain_id_reg;
  reg [`HL_MASK_W-1:0] drain_mask_reg;
  reg [`HL_MASK_W-1:0] pending_mask_reg;
  reg [`HL_LINE_W-1:0] pending_data_reg;
  reg [`HL_LINE_W-1:0] drain_data_reg;
  reg pick_valid_reg;
  reg [NUM_MSHRS-1:0] pick_reg;
  reg [MSHR_W-1:0] pick_id_reg;

  // memory read request
  reg read_valid_reg;
  reg [NUM_MSHRS-1:0] read_hot_reg;
  reg [MSHR_W-1:0] read_id_reg;
  reg [`HL_LINE_ADDR_W-1:0] read_line_reg;

  // lookup
  reg [NUM_MSHRS-1:0] match;
  reg [MSHR_W-1:0] match_id;
  reg [MSHR_W-1:0] free_id;

  always @* begin
    match = {NUM_MSHRS{1'b0}};
    match_id = {MSHR_W{1'b0}};
    free_id = {MSHR_W{1'b0}};
    for (i = NUM_MSHRS - 1; i >= 0; i = i - 1) begin
      match[i] = valid_reg[i] && (line_reg[i] == mq_line_addr);
      if (match[i]) match_id = i[MSHR_W-1:0];
      if (!valid_reg[i]) free_id = i[MSHR_W-1:0];
    end
  end

  // maintenance probe
  reg mshr_probe;
  always @* begin
    mshr_probe = 1'b0;
    for (i = 0; i < NUM_MSHRS; i = i + 1) begin
      if (valid_reg[i] && !(|((line_reg[i] ^ mnt_probe_line_addr) & mnt_probe_mask)))
        mshr_probe = 1'b1;
    end
  end

  wire fb_hit;
  wire [`HL_LINE_W-1:0] fb_data;
  wire fb_poison;
  wire fb_free;
  wire fb_free_two;
  wire [FB_W-1:0] fb_move_id;
  wire fb_probe;

  assign mnt_probe_hit = mshr_probe || fb_probe;

  // a request that finds the entry in the move stage is answered from its line, as if it had
  // found the fill buffer, so no target is added there
  wire drain_hit = mq_valid && drain_valid_reg && match[drain_id_reg];
  wire mshr_hit = mq_valid && |match && !drain_hit;
  wire miss = mq_valid && (mq_extract || !(|match) && !fb_hit);
  wire alloc = miss;
  wire add_target = (mshr_hit || miss) && !mq_write;
  wire merge = mshr_hit && mq_write;
  wire [MSHR_W-1:0] owner_id = miss ? free_id : match_id;
  wire write_buffer = mq_write && (mshr_hit || drain_hit || miss);

  // a zero line or a full-line write needs no old data, and the line is written whole
  wire whole = mq_extract && !mq_extract_read;

  // drain line
  reg [`HL_LINE_W-1:0] first_line;
  reg [`HL_LINE_W-1:0] drain_next;
  wire [`HL_LINE_W-1:0] fetch_rdata;
  wire [`HL_LINE_W-1:0] extract_rdata;
  wire [`HL_LINE_W-1:0] write_rdata;
  wire [`HL_LINE_W-1:0] drain_line = drain_first_reg ? first_line : drain_data_reg;
  wire [`HL_LINE_W-1:0] memory_line = drain_direct_reg ? drain_data_reg : fetch_rdata;

  always @* begin
    for (b = 0; b < `HL_MASK_W; b = b + 1) begin
      if (pending_mask_reg[b]) first_line[8*b+:8] = pending_data_reg[8*b+:8];
      else if (drain_mask_reg[b]) first_line[8*b+:8] = write_rdata[8*b+:8];
      else if (drain_extract_reg) first_line[8*b+:8] = extract_rdata[8*b+:8];
      else first_line[8*b+:8] = memory_line[8*b+:8];
      if (drain_hit && mq_write && mq_wmask[b]) drain_next[8*b+:8] = mq_wdata[8*b+:8];
      else drain_next[8*b+:8] = drain_line[8*b+:8];
    end
  end

  // move
  wire drain_dirty = written_reg[drain_id_reg] || (drain_hit && mq_write);
  wire drain_error = error_reg[drain_id_reg];
  wire move = drain_valid_reg && fb_free;

  // read targets, served from the fill buffer
  wire [FILL_ENTRIES-1:0] entry_targets;
  wire [FB_W-1:0] serve_entry;

  hl_mshr_tgt #(
      .FILL_ENTRIES(FILL_ENTRIES),
      .NUM_TARGETS(NUM_TARGETS),
      .MSHR_W(MSHR_W),
      .FB_W(FB_W),
      .TGT_CNT_W(TGT_CNT_W)
  ) u_targets (
      .clk(clk),
      .rst_n(rst_n),
      .add_valid(add_target),
      .add_owner(owner_id),
      .add_port(mq_port),
      .add_index(mq_index),
      .move_valid(move),
      .move_mshr(drain_id_reg),
      .move_entry(fb_move_id),
      .serve_ready(sv_rsp_ready),
      .serve_valid(sv_rsp_valid),
      .serve_port(sv_rsp_port),
      .serve_index(sv_rsp_index),
      .serve_entry(serve_entry),
      .entry_targets(entry_targets),
      .free_count(target_free)
  );

  // drain selection
  wire read_fire = mem_rd_valid && mem_rd_ready;
  reg [NUM_MSHRS-1:0] filled;
  reg [NUM_MSHRS-1:0] complete;
  reg [NUM_MSHRS-1:0] read_request;

  // A line written whole before its read was sent needs no memory data. Whole lines are
  // registered in full_reg beside the byte masks, to keep a 64-input AND off the choices.
  always @* begin
    for (i = 0; i < NUM_MSHRS; i = i + 1) begin
      filled[i] = &(wmask_reg[i] | mq_wmask);
      complete[i] = valid_reg[i] && !draining_reg[i] &&
          (arrived_reg[i] || (!issued_reg[i] && full_reg[i]));
      read_request[i] = valid_reg[i] && !issued_reg[i] && !full_reg[i];
    end
  end

  // A memory response goes straight into the move stage only when its move in the next cycle
  // is certain, because the MSHR is counted free from then. No MSHR may be picked, and the
  // fill buffer must keep an entry for it after the move now in progress.
  wire response = mem_rsp_valid && ({1'b0, mem_rsp_mshr} < MSHR_LIMIT);
  wire [MSHR_W-1:0] response_id = mem_rsp_mshr[MSHR_W-1:0];
  wire [NUM_MSHRS-1:0] response_hot = {{(NUM_MSHRS - 1) {1'b0}}, 1'b1} << response_id;
  wire direct = response && !pick_valid_reg && (drain_valid_reg ? fb_free_two : fb_free);

  // Waiting MSHRs enter the move stage from the pick register, which is loaded one cycle
  // ahead, so that no arbitration sits in front of the mask select and the buffer reads.
  wire select = (!drain_valid_reg || move) && pick_valid_reg;
  wire load = select || direct;
  wire pick_load = !pick_valid_reg || select;

  // the entry of a load is known from registers, or is the memory response, and the written
  // bytes are read for it whether or not it loads
  wire load_any = pick_valid_reg || response;
  wire [MSHR_W-1:0] load_id = pick_valid_reg ? pick_id_reg : response_id;
  wire [NUM_MSHRS-1:0] load_hot = pick_valid_reg ? pick_reg : response_hot;

  // next pick
  wire [NUM_MSHRS-1:0] pick_request = complete & ~pick_reg;
  wire [NUM_MSHRS-1:0] pick_grant;
  wire pick_waiting = |pick_request;
  wire pick_response = response && !direct;
  reg [MSHR_W-1:0] pick_grant_id;

  hl_arb_rr #(
      .N(NUM_MSHRS)
  ) u_drain_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(pick_request),
      .advance(pick_load),
      .grant(pick_grant)
  );

  // memory read selection, rotating every cycle so that a read held by a write-back does not
  // block the others. The choice ignores the read accepted in this cycle to keep mem_rd_ready
  // off the arbiter path, which costs a bubble only when that entry was the sole candidate.
  wire [NUM_MSHRS-1:0] read_grant;
  reg [MSHR_W-1:0] read_id;

  hl_arb_rr #(
      .N(NUM_MSHRS)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(read_request),
      .advance(|read_request),
      .grant(read_grant)
  );

  always @* begin
    pick_grant_id = {MSHR_W{1'b0}};
    read_id = {MSHR_W{1'b0}};
    for (i = 0; i < NUM_MSHRS; i = i + 1) begin
      if (pick_grant[i]) pick_grant_id = i[MSHR_W-1:0];
      if (read_grant[i]) read_id = i[MSHR_W-1:0];
    end
  end

  // byte mask of the loaded MSHR and line of the next read, from one-hot selects
  reg [`HL_MASK_W-1:0] load_mask;
  reg [`HL_LINE_ADDR_W-1:0] read_line;
  always @* begin
    load_mask = {`HL_MASK_W{1'b0}};
    read_line = {`HL_LINE_ADDR_W{1'b0}};
    for (i = 0; i < NUM_MSHRS; i = i + 1) begin
      if (load_hot[i]) load_mask = load_mask | wmask_reg[i];
      if (read_grant[i]) read_line = read_line | line_reg[i];
    end
  end

  wire load_extract = pick_valid_reg && |(pick_reg & extract_reg);
  wire load_merge = merge && match_id == load_id;

  assign mem_rd_valid = read_valid_reg;
  assign mem_rd_line_addr = read_line_reg;
  assign mem_rd_mshr = {{(`HL_MSHR_ID_W - MSHR_W) {1'b0}}, read_id_reg};

  wire extract_response = ext_valid && ({1'b0, ext_mshr} < MSHR_LIMIT);
  wire [MSHR_W-1:0] extract_id = ext_mshr[MSHR_W-1:0];

  // data buffer: memory data and written bytes are kept apart, so that a write merge and
  // a memory response in the same cycle each take one write port
  hl_ram_1r1w #(
      .DEPTH(NUM_MSHRS),
      .WIDTH(`HL_LINE_W)
  ) u_fetch_ram (
      .clk(clk),
      .rd_en(pick_valid_reg),
      .rd_addr(pick_id_reg),
      .rd_data(fetch_rdata),
      .wr_en(response),
      .wr_addr(response_id),
      .wr_data(mem_rsp_data),
      .sleep(1'b0)
  );

  // old data of extractions, apart from memory data so both can arrive in one cycle
  hl_ram_1r1w #(
      .DEPTH(NUM_MSHRS),
      .WIDTH(`HL_LINE_W)
  ) u_extract_ram (
      .clk(clk),
      .rd_en(pick_valid_reg),
      .rd_addr(pick_id_reg),
      .rd_data(extract_rdata),
      .wr_en(extract_response),
      .wr_addr(extract_id),
      .wr_data(ext_data),
      .sleep(1'b0)
  );

  genvar lane;
  generate
    for (lane = 0; lane < `HL_MASK_W; lane = lane + 1) begin : g_write_lane
      hl_ram_1r1w #(
          .DEPTH(NUM_MSHRS),
          .WIDTH(8)
      ) u_write_ram (
          .clk(clk),
          .rd_en(load_any),
          .rd_addr(load_id),
          .rd_data(write_rdata[8*lane+:8]),
          .wr_en(write_buffer && (mq_wmask[lane] || whole)),
          .wr_addr(owner_id),
          .wr_data(mq_wmask[lane] ? mq_wdata[8*lane+:8] : 8'h00),
          .sleep(1'b0)
      );
    end
  endgenerate

  // entry updates
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NUM_MSHRS{1'b0}};
      extract_reg <= {NUM_MSHRS{1'b0}};
      issued_reg <= {NUM_MSHRS{1'b0}};
      arrived_reg <= {NUM_MSHRS{1'b0}};
      error_reg <= {NUM_MSHRS{1'b0}};
      written_reg <= {NUM_MSHRS{1'b0}};
      draining_reg <= {NUM_MSHRS{1'b0}};
      no_alloc_reg <= {NUM_MSHRS{1'b0}};
      free_reg <= MSHR_COUNT;
      full_reg <= {NUM_MSHRS{1'b0}};
      for (i = 0; i < NUM_MSHRS; i = i + 1) wmask_reg[i] <= {`HL_MASK_W{1'b0}};
    end else begin
      if (alloc) begin
        valid_reg[free_id] <= 1'b1;
        issued_reg[free_id] <= mq_extract_read;
        arrived_reg[free_id] <= 1'b0;
        error_reg[free_id] <= mq_poison;
        written_reg[free_id] <= mq_write;
        draining_reg[free_id] <= 1'b0;
        no_alloc_reg[free_id] <= mq_no_alloc;
        extract_reg[free_id] <= mq_extract_read;
        wmask_reg[free_id] <= whole ? {`HL_MASK_W{1'b1}} : mq_write ? mq_wmask : {`HL_MASK_W{1'b0}};
        full_reg[free_id] <= whole || (mq_write && &mq_wmask);
      end

      for (i = 0; i < NUM_MSHRS; i = i + 1)
      if (merge && match[i]) begin
        written_reg[i] <= 1'b1;
        wmask_reg[i]   <= wmask_reg[i] | mq_wmask;
        full_reg[i]    <= filled[i];
      end
      if (drain_hit && mq_write) written_reg[drain_id_reg] <= 1'b1;

      for (i = 0; i < NUM_MSHRS; i = i + 1) if (read_fire && read_hot_reg[i]) issued_reg[i] <= 1'b1;

      if (response) begin
        arrived_reg[response_id] <= 1'b1;
        error_reg[response_id]   <= mem_rsp_error;
      end
      if (load) draining_reg[load_id] <= 1'b1;
      if (extract_response) begin
        arrived_reg[extract_id] <= 1'b1;
        if (ext_error) error_reg[extract_id] <= 1'b1;
      end

      if (move) begin
        valid_reg[drain_id_reg] <= 1'b0;
        draining_reg[drain_id_reg] <= 1'b0;
      end

      free_reg <= free_reg - {{(MSHR_CNT_W - 1) {1'b0}}, alloc}
          + {{(MSHR_CNT_W - 1) {1'b0}}, direct}
          + {{(MSHR_CNT_W - 1) {1'b0}}, move && !drain_direct_reg};
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      line_reg[free_id] <= mq_line_addr;
      comp_reg[free_id] <= mq_comp;
      zdet_reg[free_id] <= mq_zdet;
      port_reg[free_id] <= mq_port;
      signature_reg[free_id] <= mq_signature;
    end
  end

  // a new miss goes straight to the read register unless older reads wait
  wire reads_waiting = |(read_request & ~read_hot_reg);
  wire alloc_read = alloc && !mq_extract && !(mq_write && &mq_wmask);
  wire read_direct = alloc_read && !reads_waiting;
  wire [NUM_MSHRS-1:0] free_hot = {{(NUM_MSHRS - 1) {1'b0}}, 1'b1} << free_id;

  // The read's valid is registered from the chosen MSHR's state after this edge, so that
  // mem_rd_valid needs no select in its own cycle. A chosen MSHR stops waiting for its read
  // when that read is accepted now or when a merge writes its line whole.
  wire read_accepted = read_fire && |(read_grant & read_hot_reg);
  wire read_filled = merge && |(read_grant & match & filled);
  wire read_live = |read_grant && !read_accepted && !read_filled;

  // move and read stages
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_valid_reg <= 1'b0;
      drain_first_reg <= 1'b0;
      drain_direct_reg <= 1'b0;
      drain_id_reg <= {MSHR_W{1'b0}};
      pick_valid_reg <= 1'b0;
      pick_reg <= {NUM_MSHRS{1'b0}};
      pick_id_reg <= {MSHR_W{1'b0}};
      read_valid_reg <= 1'b0;
      read_hot_reg <= {NUM_MSHRS{1'b0}};
      read_id_reg <= {MSHR_W{1'b0}};
    end else begin
      if (load) begin
        drain_valid_reg <= 1'b1;
        drain_first_reg <= 1'b1;
        drain_direct_reg <= direct;
        drain_id_reg <= load_id;
      end else begin
        if (move) drain_valid_reg <= 1'b0;
        drain_first_reg <= 1'b0;
      end

      // A response that cannot go straight is picked in its own cycle when no other MSHR
      // waits, to avoid a cycle between its data and the move stage.
      if (pick_load) begin
        pick_valid_reg <= pick_waiting || pick_response;
        pick_reg <= pick_waiting ? pick_grant : pick_response ? response_hot : {NUM_MSHRS{1'b0}};
        pick_id_reg <= pick_waiting ? pick_grant_id : response_id;
      end

      if (read_direct) begin
        read_valid_reg <= !mq_extract_read;
        read_hot_reg <= free_hot;
        read_id_reg <= free_id;
      end else begin
        read_valid_reg <= read_live;
        read_hot_reg <= read_grant;
        read_id_reg <= read_id;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      drain_mask_reg <= load_mask;
      drain_extract_reg <= load_extract;
      pending_mask_reg <= load_merge ? mq_wmask : {`HL_MASK_W{1'b0}};
      pending_data_reg <= mq_wdata;
    end
    if (direct) drain_data_reg <= mem_rsp_data;
    else if (drain_valid_reg) drain_data_reg <= drain_next;
    read_line_reg <= read_direct ? mq_line_addr : read_line;
  end

  assign mshr_free   = free_reg;
  assign mq_alloc_id = {{(`HL_MSHR_ID_W - MSHR_W) {1'b0}}, free_id};

  // fill buffer
  hl_mshr_fb #(
      .FILL_ENTRIES(FILL_ENTRIES),
      .FB_W(FB_W)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(mq_valid),
      .lookup_write(mq_write),
      .lookup_line_addr(mq_line_addr),
      .lookup_wdata(mq_wdata),
      .lookup_wmask(mq_wmask),
      .lookup_hit(fb_hit),
      .lookup_data(fb_data),
      .lookup_poison(fb_poison),
      .free_any(fb_free),
      .free_two(fb_free_two),
      .move_id(fb_move_id),
      .move_valid(move),
      .move_line_addr(line_reg[drain_id_reg]),
      .move_data(drain_next),
      .move_dirty(drain_dirty),
      .move_poison(drain_error),
      .move_comp(comp_reg[drain_id_reg]),
      .move_zdet(zdet_reg[drain_id_reg]),
      .move_port(port_reg[drain_id_reg]),
      .move_signature(signature_reg[drain_id_reg]),
      .move_no_alloc(no_alloc_reg[drain_id_reg]),
      .entry_targets(entry_targets),
      .serve_entry(serve_entry),
      .serve_data(sv_rsp_data),
      .serve_poison(sv_rsp_error),
      .probe_line_addr(probe_line_addr),
      .probe_hit(probe_hit),
      .next_probe_line_addr(next_probe_line_addr),
      .next_probe_hit(next_probe_hit),
      .mnt_probe_line_addr(mnt_probe_line_addr),
      .mnt_probe_mask(mnt_probe_mask),
      .mnt_probe_hit(fb_probe),
      .fill_valid(fill_valid),
      .fill_take(fill_take),
      .fill_id(fill_id),
      .fill_line_addr(fill_line_addr),
      .fill_data(fill_data),
      .fill_dirty(fill_dirty),
      .fill_poison(fill_poison),
      .fill_comp(fill_comp),
      .fill_class(fill_class),
      .fill_zdet(fill_zdet),
      .fill_port(fill_port),
      .fill_signature(fill_signature),
      .fill_done_valid(fill_done_valid),
      .fill_done_id(fill_done_id),
      .fill_done_placed(fill_done_placed),
      .wbq_valid(wbq_valid),
      .wbq_ready(wbq_ready),
      .wbq_line_addr(wbq_line_addr),
      .wbq_data(wbq_data),
      .wbq_poison(wbq_poison)
  );

  // same-cycle response
  wire fb_answer = mq_valid && !drain_hit && fb_hit;

  assign mp_rsp_valid = rst_n && mq_valid && (mq_write || drain_hit || fb_hit);
  assign mp_rsp_port  = mq_port;
  assign mp_rsp_index = mq_index;
  assign mp_rsp_data  = drain_hit ? drain_line : fb_data;
  assign mp_rsp_error = !mq_write && (drain_hit ? drain_error : fb_answer && fb_poison);

endmodule
