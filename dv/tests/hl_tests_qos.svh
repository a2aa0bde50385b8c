// mixed AxQOS at full load on every port, with port 0 at QoS 0 under higher-QoS streams to bank 0
localparam int QOS_MIX_BURSTS = 240;
localparam int QOS_MIX_COLD_PCT = 5;

txn qos_mix_sent[PORTS][$];

// hot lines 0 to 23 of a bank sit at line index 0 to 2, so a two-line burst stays in its superblock
function automatic addr_t qos_mix_line(int bank, int i);
  if (bank == 0) return qos_line(i % 24);
  return line_at(bank, i % 8, 940, (i / 8) % 3);
endfunction

task automatic qos_mix_burst(int port, int bank, int qos, int kind);
  txn t;
  addr_t address;
  bit [7:0] id;
  address = qos_mix_line(bank, $urandom % 24);
  if (kind != 0 && bank == 0 && $urandom % 100 < QOS_MIX_COLD_PCT)
    address = line_at(0, $urandom % NUM_SETS, 1000 + $urandom % 64);
  id = 8'($urandom % 4);
  case (kind)
    0: t = read_burst(port, id, address + 40'(32 * ($urandom % 2)), 0, 5, BURST_INCR);
    1: t = read_burst(port, id, address, 3, 5, BURST_INCR);
    2: t = write_burst(port, id, address, 1, 5, BURST_INCR);
    default: t = write_burst(port, id, address, 3, 5, BURST_INCR, $urandom % 2);
  endcase
  t.qos = 4'(qos);
  qos_mix_sent[port].push_back(t);
endtask

// ports 1 to 3, QoS 8 to 15, four in five bursts to bank 0
task automatic qos_mix_high(int port);
  for (int i = 0; i < QOS_MIX_BURSTS; i++) begin
    int pick;
    pick = $urandom % 100;
    qos_mix_burst(port, pick < 80 ? 0 : 1 + pick % 3, 8 + $urandom % 8, $urandom % 4);
    wait_queue(port, 4);
  end
endtask

// port 0, two-line QoS 0 reads and writes to bank 0 between its own QoS 15 single-beat reads
task automatic qos_mix_low();
  for (int i = 0; i < QOS_MIX_BURSTS; i++) begin
    if (i % 2 == 0) qos_mix_burst(0, 0, 15, 0);
    else qos_mix_burst(0, 0, 0, i % 4 == 1 ? 1 : 3);
    wait_queue(0, 4);
  end
endtask

task automatic qos_mix_report(int port, int checked_reads, int checked_writes, int checked_mixed,
                              longint worst_taken, longint worst_limit, int worst_answer,
                              int worst_beats);
  longint read_worst[2];
  longint write_worst[2];
  int low;
  read_worst  = '{0, 0};
  write_worst = '{0, 0};
  foreach (qos_mix_sent[port][i]) begin
    txn t;
    t   = qos_mix_sent[port][i];
    low = t.qos == 0;
    if (t.is_write && t.done_time - t.issue_time > write_worst[low])
      write_worst[low] = t.done_time - t.issue_time;
    if (!t.is_write && t.done_time - t.issue_time > read_worst[low])
      read_worst[low] = t.done_time - t.issue_time;
  end
  $display("MEASURE qos_mix port %0d read %0d write %0d cycles, QoS 0 read %0d write %0d cycles",
           port, read_worst[0], write_worst[0], read_worst[1], write_worst[1]);
  $display(
      "MEASURE qos_mix_bound port %0d %0d reads %0d writes checked, %0d mixed, worst %0d of %0d cycles (L %0d, P %0d)",
      port, checked_reads, checked_writes, checked_mixed, worst_taken, worst_limit, worst_answer,
      worst_beats);
  if (checked_mixed == 0)
    fail($sformatf("port %0d: no burst checked against the mixed bound", port));
endtask

task automatic test_qos_mix();
  start();
  for (int bank = 0; bank < BANKS; bank++)
    for (int i = 0; i < 24; i++) read_line_sync(i % PORTS, qos_mix_line(bank, i));
  for (int p = 0; p < PORTS; p++) port_cfg[p].max_reads = 32;
  fork
    qos_mix_low();
    qos_mix_high(1);
    qos_mix_high(2);
    qos_mix_high(3);
  join
  wait_idle();

  // worst times, and the checkers' worst share of the mixed bound
  qos_mix_report(0, u_dut.g_port[0].u_port.u_port_order_chk.checked_reads,
                 u_dut.g_port[0].u_port.u_port_order_chk.checked_writes,
                 u_dut.g_port[0].u_port.u_port_order_chk.checked_mixed,
                 u_dut.g_port[0].u_port.u_port_order_chk.worst_taken[1],
                 u_dut.g_port[0].u_port.u_port_order_chk.worst_limit[1],
                 u_dut.g_port[0].u_port.u_port_order_chk.worst_answer[1],
                 u_dut.g_port[0].u_port.u_port_order_chk.worst_beats[1]);
  qos_mix_report(1, u_dut.g_port[1].u_port.u_port_order_chk.checked_reads,
                 u_dut.g_port[1].u_port.u_port_order_chk.checked_writes,
                 u_dut.g_port[1].u_port.u_port_order_chk.checked_mixed,
                 u_dut.g_port[1].u_port.u_port_order_chk.worst_taken[1],
                 u_dut.g_port[1].u_port.u_port_order_chk.worst_limit[1],
                 u_dut.g_port[1].u_port.u_port_order_chk.worst_answer[1],
                 u_dut.g_port[1].u_port.u_port_order_chk.worst_beats[1]);
  qos_mix_report(2, u_dut.g_port[2].u_port.u_port_order_chk.checked_reads,
                 u_dut.g_port[2].u_port.u_port_order_chk.checked_writes,
                 u_dut.g_port[2].u_port.u_port_order_chk.checked_mixed,
                 u_dut.g_port[2].u_port.u_port_order_chk.worst_taken[1],
                 u_dut.g_port[2].u_port.u_port_order_chk.worst_limit[1],
                 u_dut.g_port[2].u_port.u_port_order_chk.worst_answer[1],
                 u_dut.g_port[2].u_port.u_port_order_chk.worst_beats[1]);
  qos_mix_report(3, u_dut.g_port[3].u_port.u_port_order_chk.checked_reads,
                 u_dut.g_port[3].u_port.u_port_order_chk.checked_writes,
                 u_dut.g_port[3].u_port.u_port_order_chk.checked_mixed,
                 u_dut.g_port[3].u_port.u_port_order_chk.worst_taken[1],
                 u_dut.g_port[3].u_port.u_port_order_chk.worst_limit[1],
                 u_dut.g_port[3].u_port.u_port_order_chk.worst_answer[1],
                 u_dut.g_port[3].u_port.u_port_order_chk.worst_beats[1]);
  final_readback();
endtask

// dispatch
`HL_TB_TEST("qos-mix", test_qos_mix())
