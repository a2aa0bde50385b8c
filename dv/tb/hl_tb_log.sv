package hl_tb_log;

  // the logger's own cycle, never behind a record already written
  function automatic longint unsigned stamp();
    longint unsigned now;
    now = longint'(hl_tb_pkg::cycle);
    return now > hl_oplog_pkg::held_cycle ? now : hl_oplog_pkg::held_cycle;
  endfunction

  function automatic void register_write(bit [11:0] address, bit [31:0] data);
    longint unsigned now;
    now = stamp();
    hl_oplog_pkg::write(now, '0, $sformatf(
                        "reg cycle=%0d bank=0 addr=0x%03h data=0x%08h", now, address, data));
  endfunction

  // one record for every line request of the burst, a new one wherever a beat moves to
  // another line, so that a WRAP burst that returns to its first line names it twice
  function automatic void line_requests(hl_tb_pkg::txn t);
    longint unsigned  now;
    hl_tb_pkg::addr_t line;
    hl_tb_pkg::addr_t previous;
    now = stamp();
    for (int beat = 0; beat <= t.len; beat++) begin
      line = hl_tb_pkg::beat_addr(t, beat) >> 6;
      if (beat == 0 || line != previous)
        hl_oplog_pkg::write(now, '0, $sformatf(
                            "lreq cycle=%0d bank=0 port=%0d write=%0d line=0x%09h region=%0d user=0x%04h",
                            now,
                            t.port,
                            t.is_write,
                            line[33:0],
                            t.region,
                            t.user
                            ));
      previous = line;
    end
  endfunction

endpackage
