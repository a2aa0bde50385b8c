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

  function automatic void memory_read(bit [33:0] line, bit [7:0] id, bit [1:0] resp);
    longint unsigned now;
    now = stamp();
    hl_oplog_pkg::write(now, '0, $sformatf(
                        "mrd cycle=%0d bank=0 line=0x%09h id=0x%02h resp=%0d", now, line, id, resp
                        ));
  endfunction

  function automatic void memory_write(bit [33:0] line, bit [7:0] id);
    longint unsigned now;
    now = stamp();
    hl_oplog_pkg::write(now, '0, $sformatf(
                        "mwr cycle=%0d bank=0 line=0x%09h id=0x%02h", now, line, id));
  endfunction

  // A ternary of two literals is padded to the longer one in Verilator, which breaks the record.
  function automatic string target_name(bit target);
    if (target) return "data";
    return "tag";
  endfunction

  // the line whose fill took an armed error injection, and the error counters read back
  function automatic void fault_site(int bank, bit [33:0] line, bit target, int bits);
    longint unsigned now;
    now = stamp();
    hl_oplog_pkg::write(now, '0, $sformatf(
                        "fault cycle=%0d bank=%0d line=0x%09h target=%s bits=%0d",
                        now,
                        bank,
                        line,
                        target_name(
                            target
                        ),
                        bits
                        ));
  endfunction

  // an injection armed without knowing which write will take it, and an error log entry read
  function automatic void injection(int bank, bit target, int bits);
    longint unsigned now;
    now = stamp();
    hl_oplog_pkg::write(
        now, '0, $sformatf(
        "inject cycle=%0d bank=%0d target=%s bits=%0d", now, bank, target_name(target), bits));
  endfunction

  function automatic void error_entry(int kind, int bank, int set, int way, int macro,
                                      bit overflow);
    longint unsigned now;
    now = stamp();
    hl_oplog_pkg::write(now, '0, $sformatf(
                        "errlog cycle=%0d bank=%0d type=%0d set=%0d way=%0d macro=%0d overflow=%0d",
                        now,
                        bank,
                        kind,
                        set,
                        way,
                        macro,
                        overflow
                        ));
  endfunction

  function automatic void error_counts(bit [31:0] corrected, bit [31:0] uncorrectable);
    longint unsigned now;
    now = stamp();
    hl_oplog_pkg::write(
        now, '0, $sformatf(
        "errcnt cycle=%0d bank=0 corrected=%0d uncorrectable=%0d", now, corrected, uncorrectable));
  endfunction

endpackage
