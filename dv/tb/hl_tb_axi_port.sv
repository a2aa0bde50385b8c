module hl_tb_axi_port #(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic [  7:0] awid,
    output logic [ 39:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic         awlock,
    output logic [  3:0] awcache,
    output logic [  2:0] awprot,
    output logic [  3:0] awqos,
    output logic [  3:0] awregion,
    output logic [ 15:0] awuser,
    output logic         awvalid,
    input  logic         awready,
    output logic [255:0] wdata,
    output logic [ 31:0] wstrb,
    output logic         wlast,
    output logic         wvalid,
    input  logic         wready,
    input  logic [  7:0] bid,
    input  logic [  1:0] bresp,
    input  logic         bvalid,
    output logic         bready,
    output logic [  7:0] arid,
    output logic [ 39:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic         arlock,
    output logic [  3:0] arcache,
    output logic [  2:0] arprot,
    output logic [  3:0] arqos,
    output logic [  3:0] arregion,
    output logic [ 15:0] aruser,
    output logic         arvalid,
    input  logic         arready,
    input  logic [  7:0] rid,
    input  logic [255:0] rdata,
    input  logic [  1:0] rresp,
    input  logic         rlast,
    input  logic         rvalid,
    output logic         rready
);
  import hl_tb_pkg::*;

  txn ar_current;
  txn aw_current;
  txn w_current;
  int w_beat;
  txn r_last_txn;

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void check_resp(txn t, bit [1:0] resp, string channel);
    if (resp != RESP_OKAY && resp != RESP_SLVERR)
      fail($sformatf("port %0d %s id %0h: response %0d is never returned", PORT, channel, t.id, resp
           ));
    if (resp == RESP_SLVERR) begin
      t.had_error = 1;
      if (t.expect_resp == EXPECT_OKAY)
        fail($sformatf(
             "port %0d %s id %0h addr %010h: SLVERR where OKAY was expected",
             PORT,
             channel,
             t.id,
             t.addr
             ));
    end else if (t.expect_resp == EXPECT_SLVERR) begin
      fail($sformatf(
           "port %0d %s id %0h addr %010h: OKAY where SLVERR was expected",
           PORT,
           channel,
           t.id,
           t.addr
           ));
    end
  endfunction

  // read address
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_current = null;
      arvalid <= 1'b0;
    end else begin
      if (ar_current != null && arvalid && arready) begin
        ar_current.issue_time = cycle;
        read_open[PORT][ar_current.id].push_back(ar_current);
        hl_tb_log::line_requests(ar_current);
        open_read_issue[ar_current.uid] = cycle;
        reads_outstanding[PORT]++;
        ar_current = null;
      end
      if (ar_current == null && ar_queue[PORT].size() > 0 &&
          (seq_replay || reads_outstanding[PORT] < port_cfg[PORT].max_reads) && chance(
              port_cfg[PORT].valid_pct
          )) begin
        ar_current = ar_queue[PORT].pop_front();
        seq_write_request(ar_current);
        arid <= ar_current.id;
        araddr <= ar_current.addr;
        arlen <= 8'(ar_current.len);
        arsize <= 3'(ar_current.size);
        arburst <= 2'(ar_current.burst);
        arlock <= ar_current.lock;
        arcache <= 4'b0011;
        arprot <= 3'd0;
        arqos <= ar_current.qos;
        arregion <= ar_current.region;
        aruser <= ar_current.user;
      end
      arvalid <= ar_current != null;
    end
  end

  // write address
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_current = null;
      awvalid <= 1'b0;
    end else begin
      if (aw_current != null && awvalid && awready) begin
        aw_current.issue_time = cycle;
        write_open[PORT][aw_current.id].push_back(aw_current);
        hl_tb_log::line_requests(aw_current);
        writes_outstanding[PORT]++;
        sb_write_issue(aw_current);
        aw_current = null;
      end
      if (aw_current == null && aw_queue[PORT].size() > 0 &&
          (seq_replay || writes_outstanding[PORT] < port_cfg[PORT].max_writes) &&
          chance(
              port_cfg[PORT].valid_pct
          )) begin
        aw_current = aw_queue[PORT].pop_front();
        seq_write_request(aw_current);
        awid <= aw_current.id;
        awaddr <= aw_current.addr;
        awlen <= 8'(aw_current.len);
        awsize <= 3'(aw_current.size);
        awburst <= 2'(aw_current.burst);
        awlock <= aw_current.lock;
        awcache <= 4'b0011;
        awprot <= 3'd0;
        awqos <= aw_current.qos;
        awregion <= aw_current.region;
        awuser <= aw_current.user;
      end
      awvalid <= aw_current != null;
    end
  end

  // write data, in AW order and possibly ahead of AW
  always @(posedge clk) begin
    if (!rst_n) begin
      w_current = null;
      w_beat = 0;
      wvalid <= 1'b0;
    end else begin
      w_edge[PORT] = cycle;
      if (w_current != null && wvalid && wready) begin
        w_current.beats_done++;
        w_beat++;
        if (w_beat > w_current.len) begin
          void'(w_queue[PORT].pop_front());
          w_current = null;
        end
      end
      if (!(wvalid && !wready)) begin
        if (w_current == null && w_queue[PORT].size() > 0) begin
          w_current = w_queue[PORT][0];
          w_beat = 0;
        end
        if (w_current != null && chance(port_cfg[PORT].valid_pct)) begin
          wdata  <= w_current.wdata[w_beat];
          wstrb  <= w_current.wstrb[w_beat];
          wlast  <= w_beat == w_current.len;
          wvalid <= 1'b1;
        end else begin
          wvalid <= 1'b0;
        end
      end
    end
  end

  // read data
  always @(posedge clk) begin
    if (!rst_n) begin
      rready <= 1'b0;
      r_last_txn = null;
    end else begin
      if (rvalid && rready) begin
        txn t;
        int beat;
        last_progress = cycle;
        if (read_open[PORT][rid].size() == 0) begin
          fail($sformatf("port %0d: R with id %0h and no read open", PORT, rid));
        end else begin
          t = read_open[PORT][rid][0];
          beat = t.beats_done;
          if (r_last_txn != null && r_last_txn != t && !r_last_txn.done) begin
            if (beat_addr(
                    r_last_txn, r_last_txn.beats_done
                ) >> 6 == beat_addr(
                    r_last_txn, r_last_txn.beats_done - 1
                ) >> 6)
              fail(
                  $sformatf(
                  "port %0d: id %0h interleaved into id %0h inside a line", PORT, rid, r_last_txn.id
                  ));
          end
          r_last_txn = t;
          if (t.first_time < 0) t.first_time = cycle;
          t.rdata.push_back(rdata);
          t.rresp.push_back(rresp);
          check_resp(t, rresp, "R");
          if (rresp == RESP_OKAY && t.check_data) sb_read_beat(t, beat, rdata);
          if (rlast != (beat == t.len))
            fail($sformatf(
                 "port %0d: id %0h beat %0d of %0d has rlast %0d", PORT, rid, beat, t.len + 1, rlast
                 ));
          t.beats_done++;
          if (beat == t.len) begin
            void'(read_open[PORT][rid].pop_front());
            t.done = 1;
            t.done_time = cycle;
            reads_outstanding[PORT]--;
            pending_total--;
            sb_read_done(t);
          end
        end
      end
      rready <= chance(port_cfg[PORT].r_ready_pct);
    end
  end

  // write response
  always @(posedge clk) begin
    if (!rst_n) begin
      bready <= 1'b0;
    end else begin
      if (bvalid && bready) begin
        txn t;
        last_progress = cycle;
        if (write_open[PORT][bid].size() == 0) begin
          fail($sformatf("port %0d: B with id %0h and no write open", PORT, bid));
        end else begin
          t = write_open[PORT][bid].pop_front();
          if (t.beats_done <= t.len)
            fail($sformatf("port %0d: B for id %0h before its last W beat", PORT, bid));
          t.bresp  = bresp;
          t.b_time = cycle;
          check_resp(t, bresp, "B");
          sb_write_done(t);
          t.done = 1;
          t.done_time = cycle;
          writes_outstanding[PORT]--;
          pending_total--;
        end
      end
      bready <= chance(port_cfg[PORT].b_ready_pct);
    end
  end

endmodule
