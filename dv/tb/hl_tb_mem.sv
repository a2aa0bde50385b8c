module hl_tb_mem #(
    parameter int MASTER = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  7:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wuser,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  7:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  7:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  7:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);
  import hl_tb_pkg::*;

  typedef struct {
    bit [7:0] id;
    line_addr_t line;
    longint due;
  } request_t;

  typedef struct {
    line_t data;
    bit poison;
  } beat_t;

  request_t read_pending[$];
  request_t aw_pending[$];
  beat_t w_pending[$];
  request_t b_pending[$];
  int line_writes_open[line_addr_t];
  bit read_id_open[256];
  bit write_id_open[256];
  bit r_busy;
  request_t r_current;
  bit b_busy;
  request_t b_current;

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic longint due_time(int channel);
    return cycle + mem_cfg[MASTER].latency +
        mem_draw(MASTER, channel, mem_cfg[MASTER].jitter + 1, 1);
  endfunction

  function automatic void check_address(string channel, bit [7:0] id, bit [39:0] address,
                                        bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                        bit [3:0] cache, bit [2:0] prot, bit is_write);
    int bank;
    bank = bank_of(address);
    if (len != 0) fail($sformatf("master %0d %s: len %0d", MASTER, channel, len));
    if (size != 6) fail($sformatf("master %0d %s: size %0d", MASTER, channel, size));
    if (burst != 2'd1) fail($sformatf("master %0d %s: burst %0d", MASTER, channel, burst));
    if (cache != 4'b0011) fail($sformatf("master %0d %s: cache %0h", MASTER, channel, cache));
    if (prot != 0) fail($sformatf("master %0d %s: prot %0h", MASTER, channel, prot));
    if (address[5:0] != 0)
      fail($sformatf("master %0d %s: address %010h not aligned", MASTER, channel, address));
    if (bank / 2 != MASTER)
      fail($sformatf(
           "master %0d %s: address %010h belongs to bank %0d", MASTER, channel, address, bank));
    if (id[7] != is_write || id[6] != bank[0])
      fail($sformatf("master %0d %s: id %02h for bank %0d", MASTER, channel, id, bank));
    if (!is_write && id[5:0] >= num_mshrs)
      fail($sformatf("master %0d %s: id %02h names MSHR beyond %0d", MASTER, channel, id, num_mshrs
           ));
    if (is_write && id[5:0] >= vb_entries)
      fail($sformatf(
           "master %0d %s: id %02h names entry beyond %0d", MASTER, channel, id, vb_entries));
  endfunction

  // pick any response that is due, so responses leave out of order
  function automatic int pick_due(ref request_t queue[$], input int channel);
    int start;
    bit due;
    if (queue.size() == 0) return -1;
    due = 0;
    foreach (queue[i]) if (queue[i].due <= cycle) due = 1;
    start = int'(mem_draw(MASTER, channel, queue.size(), due));
    for (int i = 0; i < queue.size(); i++) begin
      int index;
      index = (start + i) % queue.size();
      if (queue[index].due <= cycle) return index;
    end
    return -1;
  endfunction

  // read channels
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      read_pending.delete();
      read_id_open = '{default: 0};
      r_busy = 0;
    end else begin
      if (arvalid && arready) begin
        request_t request;
        check_address("AR", arid, araddr, arlen, arsize, arburst, arcache, arprot, 0);
        if (read_id_open[arid])
          fail($sformatf("master %0d AR: id %02h reused before its R", MASTER, arid));
        if (line_writes_open.exists(araddr[39:6]))
          fail($sformatf(
               "master %0d AR: line %010h read while its write-back awaits B", MASTER, araddr));
        read_id_open[arid] = 1;
        request.id = arid;
        request.line = araddr[39:6];
        request.due = due_time(MEM_READ);
        read_pending.push_back(request);
        mem_reads[MASTER]++;
        mem_reads_open[MASTER]++;
      end

      if (rvalid && rready) begin
        hl_tb_log::memory_read(r_current.line, r_current.id, rresp);
        read_id_open[r_current.id] = 0;
        mem_reads_open[MASTER]--;
        r_busy = 0;
      end
      if (!r_busy && !mem_cfg[MASTER].hold_r) begin
        int index;
        index = pick_due(read_pending, MEM_READ);
        if (index >= 0) begin
          r_current = read_pending[index];
          read_pending.delete(index);
          r_busy = 1;
          rid   <= r_current.id;
          rdata <= mem_line(r_current.line);
          rlast <= 1'b1;
          if (r_error_lines.exists(r_current.line) || chance(mem_cfg[MASTER].r_error_pct)) begin
            rresp <= ($urandom % 2) ? 2'd2 : 2'd3;
            mem_r_errors++;
          end else begin
            rresp <= 2'd0;
          end
        end
      end
      if (r_busy) begin
        if (!(rvalid && !rready)) rvalid <= chance(mem_cfg[MASTER].r_valid_pct);
      end else begin
        rvalid <= 1'b0;
      end
      arready <= chance(mem_cfg[MASTER].ar_ready_pct);
    end
  end

  // write channels
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_pending.delete();
      w_pending.delete();
      b_pending.delete();
      line_writes_open.delete();
      write_id_open = '{default: 0};
      b_busy = 0;
    end else begin
      if (awvalid && awready) begin
        request_t request;
        check_address("AW", awid, awaddr, awlen, awsize, awburst, awcache, awprot, 1);
        if (write_id_open[awid])
          fail($sformatf("master %0d AW: id %02h reused before its B", MASTER, awid));
        if (line_writes_open.exists(awaddr[39:6]))
          fail($sformatf(
               "master %0d AW: line %010h written again before the earlier B", MASTER, awaddr));
        hl_tb_log::memory_write(awaddr[39:6], awid);
        line_writes_open[awaddr[39:6]] = 1;
        write_id_open[awid] = 1;
        request.id = awid;
        request.line = awaddr[39:6];
        request.due = 0;
        aw_pending.push_back(request);
        mem_writes_open[MASTER]++;
      end
      if (wvalid && wready) begin
        beat_t beat;
        if (wstrb != '1) fail($sformatf("master %0d W: strobe %016h", MASTER, wstrb));
        if (!wlast) fail($sformatf("master %0d W: wlast low", MASTER));
        beat.data   = wdata;
        beat.poison = wuser;
        w_pending.push_back(beat);
      end

      // the write lands when address and data have both arrived
      while (aw_pending.size() > 0 && w_pending.size() > 0) begin
        request_t request;
        beat_t beat;
        mem_write_t record;
        request = aw_pending.pop_front();
        beat = w_pending.pop_front();
        mem_store[request.line] = beat.data;
        record.master = MASTER;
        record.line = request.line;
        record.data = beat.data;
        record.poison = beat.poison;
        record.cycle = cycle;
        mem_write_log.push_back(record);
        if (beat.poison && !poison_allowed)
          fail($sformatf(
               "master %0d W: line %010h written back poisoned", MASTER, {request.line, 6'd0}));
        if (beat.poison && auto_unsettle) unsettle_line(request.line, beat.data);
        if (beat.poison) poisoned_lines[request.line] = 1;
        else if (poisoned_lines.exists(request.line)) poisoned_lines.delete(request.line);
        mem_writes[MASTER]++;
        request.due = due_time(MEM_WRITE);
        b_pending.push_back(request);
      end

      if (bvalid && bready) begin
        line_writes_open.delete(b_current.line);
        write_id_open[b_current.id] = 0;
        mem_writes_open[MASTER]--;
        b_busy = 0;
      end
      if (!b_busy && !mem_cfg[MASTER].hold_b) begin
        int index;
        index = pick_due(b_pending, MEM_WRITE);
        if (index >= 0) begin
          b_current = b_pending[index];
          b_pending.delete(index);
          b_busy = 1;
          bid <= b_current.id;
          if (b_error_lines.exists(b_current.line) || chance(mem_cfg[MASTER].b_error_pct)) begin
            bresp <= ($urandom % 2) ? 2'd2 : 2'd3;
            mem_b_errors++;
          end else begin
            bresp <= 2'd0;
          end
        end
      end
      if (b_busy) begin
        if (!(bvalid && !bready)) bvalid <= chance(mem_cfg[MASTER].b_valid_pct);
      end else begin
        bvalid <= 1'b0;
      end
      awready <= chance(mem_cfg[MASTER].aw_ready_pct);
      wready  <= chance(mem_cfg[MASTER].w_ready_pct);
    end
  end

endmodule
