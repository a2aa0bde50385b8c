package hl_tb_pkg;

  localparam int PORTS = 4;
  localparam int MASTERS = 2;
  localparam int BANKS = 4;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  localparam int BURST_FIXED = 0;
  localparam int BURST_INCR = 1;
  localparam int BURST_WRAP = 2;
  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  // expected response of a transaction
  localparam int EXPECT_OKAY = 0;
  localparam int EXPECT_ANY = 1;
  localparam int EXPECT_SLVERR = 2;

  typedef bit [511:0] line_t;
  typedef bit [33:0] line_addr_t;
  typedef bit [39:0] addr_t;

  // run state
  longint cycle;
  int errors;
  int warnings;
  int set_w = 4;
  int num_sets = 16;
  int num_ways = 4;
  int num_mshrs = 4;
  int vb_entries = 16;
  longint last_progress;
  int uid_next;

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // address mapping
  function automatic int bank_of(addr_t address);
    bit [31:0] superblock;
    bit [ 1:0] bank;
    superblock = address[39:8];
    bank = 0;
    for (int i = 0; i < 16; i++) bank ^= superblock[2*i+:2];
    return bank;
  endfunction

  function automatic int set_of(addr_t address);
    bit [31:0] superblock;
    superblock = address[39:8];
    return int'((superblock >> 2) & ((1 << set_w) - 1));
  endfunction

  // address of line index within superblock in a chosen bank, set and tag
  function automatic addr_t make_addr(int bank, int set, longint tag, int line_index);
    bit [31:0] superblock;
    bit [ 1:0] fold;
    superblock = 0;
    superblock[31:2] = 30'((longint'(tag) << set_w) | longint'(set));
    fold = 0;
    for (int i = 1; i < 16; i++) fold ^= superblock[2*i+:2];
    superblock[1:0] = 2'(bank) ^ fold;
    return {superblock, 2'(line_index), 6'd0};
  endfunction

  // backing store, a deterministic pattern until written
  line_t mem_store[line_addr_t];

  function automatic byte unsigned pattern_byte(addr_t address);
    bit [31:0] hash;
    hash = address[39:6] * 32'h9e37_79b1;
    hash = hash ^ (hash >> 15);
    return 8'(hash[7:0] + address[5:0] * 8'd37);
  endfunction

  function automatic line_t pattern_line(line_addr_t line_address);
    line_t data;
    for (int i = 0; i < 64; i++) data[8*i+:8] = pattern_byte({line_address, 6'(i)});
    return data;
  endfunction

  // compressibility mix of the memory contents, in percent of raw, 2x, 4x and zero lines
  localparam int KIND_RAW = 0;
  localparam int KIND_2X = 1;
  localparam int KIND_4X = 2;
  localparam int KIND_ZERO = 3;

  bit mix_on;
  int mix_pct[4];
  int kind_write_pct;

  // kinds set line by line, ahead of the mix
  int line_kinds[line_addr_t];

  function automatic bit [31:0] mix_hash(line_addr_t line_address);
    bit [31:0] product;
    product = 32'(line_address) * 32'h2545_f491;
    return product >> 7;
  endfunction

  function automatic int line_kind(line_addr_t line_address);
    int k;
    if (line_kinds.exists(line_address)) return line_kinds[line_address];
    if (!mix_on) return KIND_RAW;
    k = int'(mix_hash(line_address) % 100);
    if (k < mix_pct[0]) return KIND_RAW;
    if (k < mix_pct[0] + mix_pct[1]) return KIND_2X;
    if (k < mix_pct[0] + mix_pct[1] + mix_pct[2]) return KIND_4X;
    return KIND_ZERO;
  endfunction

  // a 2x line codes to 236 bits and a 4x line to 104 bits whatever the hash
  function automatic line_t kind_data(bit [31:0] hash, int kind);
    line_t data;
    bit [31:0] first;
    data  = '0;
    first = 32'ha500_0000 | (hash & 32'h00ff_ffff);
    if (kind == KIND_ZERO) return data;
    data[31:0] = first;
    for (int i = 1; i < 8; i++) begin
      if (kind == KIND_4X && i > 3) break;
      data[32*i+:32] = (first & 32'hffff_ff00) | ((first + 32'(17 * i)) & 32'hff);
    end
    if (kind == KIND_2X)
      for (int i = 8; i < 16; i++) data[32*i+:32] = 32'(1 + ((hash >> 3) + 32'(i)) % 100);
    return data;
  endfunction

  function automatic line_t initial_line(line_addr_t line_address);
    int kind;
    kind = line_kind(line_address);
    if (kind == KIND_RAW) return pattern_line(line_address);
    return kind_data(mix_hash(line_address), kind);
  endfunction

  function automatic line_t mem_line(line_addr_t line_address);
    if (mem_store.exists(line_address)) return mem_store[line_address];
    return initial_line(line_address);
  endfunction

  function automatic byte unsigned mem_byte(addr_t address);
    line_t data;
    data = mem_line(address[39:6]);
    return data[8*address[5:0]+:8];
  endfunction

  // memory model settings, one set per master port
  typedef struct {
    int latency;
    int jitter;
    int ar_ready_pct;
    int r_valid_pct;
    int aw_ready_pct;
    int w_ready_pct;
    int b_valid_pct;
    bit hold_b;
    bit hold_r;
    int r_error_pct;
    int b_error_pct;
  } mem_cfg_t;

  mem_cfg_t mem_cfg[MASTERS];
  bit r_error_lines[line_addr_t];
  bit b_error_lines[line_addr_t];
  bit poisoned_lines[line_addr_t];
  bit poison_allowed;
  int mem_reads[MASTERS];
  int mem_writes[MASTERS];
  int mem_r_errors;
  int mem_b_errors;
  int mem_reads_open[MASTERS];
  int mem_writes_open[MASTERS];

  // every write-back that landed in memory, in landing order
  typedef struct {
    int master;
    line_addr_t line;
    line_t data;
    bit poison;
    longint cycle;
  } mem_write_t;

  mem_write_t mem_write_log[$];

  function automatic int count_write_backs(line_addr_t line_address, bit poison_only = 0);
    int count;
    count = 0;
    foreach (mem_write_log[i]) begin
      if (mem_write_log[i].line == line_address && (!poison_only || mem_write_log[i].poison))
        count++;
    end
    return count;
  endfunction

  function automatic int last_write_back(line_addr_t line_address);
    for (int i = mem_write_log.size() - 1; i >= 0; i--)
    if (mem_write_log[i].line == line_address) return i;
    return -1;
  endfunction

  function automatic void mem_defaults();
    for (int m = 0; m < MASTERS; m++) begin
      mem_cfg[m].latency = 64;
      mem_cfg[m].jitter = 8;
      mem_cfg[m].ar_ready_pct = 100;
      mem_cfg[m].r_valid_pct = 100;
      mem_cfg[m].aw_ready_pct = 100;
      mem_cfg[m].w_ready_pct = 100;
      mem_cfg[m].b_valid_pct = 100;
      mem_cfg[m].hold_b = 0;
      mem_cfg[m].hold_r = 0;
      mem_cfg[m].r_error_pct = 0;
      mem_cfg[m].b_error_pct = 0;
    end
  endfunction

  // slave port settings
  typedef struct {
    int r_ready_pct;
    int b_ready_pct;
    int valid_pct;
    int max_reads;
    int max_writes;
  } port_cfg_t;

  port_cfg_t port_cfg[PORTS];

  function automatic void port_defaults();
    for (int p = 0; p < PORTS; p++) begin
      port_cfg[p].r_ready_pct = 100;
      port_cfg[p].b_ready_pct = 100;
      port_cfg[p].valid_pct   = 100;
      port_cfg[p].max_reads   = 16;
      port_cfg[p].max_writes  = 16;
    end
  endfunction

  // one AXI burst on a slave port
  class txn;
    int uid;
    bit is_write;
    int port;
    bit [7:0] id;
    addr_t addr;
    int len;
    int size;
    int burst;
    bit [3:0] qos;
    bit lock;
    bit [3:0] region;
    bit [15:0] user;
    bit [255:0] wdata[$];
    bit [31:0] wstrb[$];
    bit [255:0] rdata[$];
    bit [1:0] rresp[$];
    bit [1:0] bresp;
    int expect_resp;
    bit check_data;
    longint push_time;
    longint issue_time;
    longint first_time;
    longint done_time;
    longint b_time;
    int beats_done;
    bit done;
    bit aborted;
    bit had_error;
    byte unsigned bytes[addr_t];
    byte unsigned observed[addr_t];

    function new();
      uid = uid_next++;
      expect_resp = EXPECT_OKAY;
      check_data = 1;
      issue_time = -1;
      first_time = -1;
      b_time = -1;
      done_time = -1;
    endfunction
  endclass

  // beat address and byte range of an AXI beat
  function automatic addr_t beat_addr(txn t, int beat);
    longint unsigned bytes_per_beat;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned lower;
    longint unsigned address;
    bytes_per_beat = 1 << t.size;
    aligned = t.addr & ~(bytes_per_beat - 1);
    if (t.burst == BURST_FIXED || beat == 0) return t.addr;
    address = aligned + beat * bytes_per_beat;
    if (t.burst == BURST_WRAP) begin
      total = bytes_per_beat * (t.len + 1);
      lower = t.addr & ~(total - 1);
      if (address >= lower + total) address -= total;
    end
    return addr_t'(address);
  endfunction

  function automatic int beat_last_byte(txn t, int beat);
    addr_t address;
    address = beat_addr(t, beat);
    return int'((address | ((1 << t.size) - 1)) % 32);
  endfunction

  // transactions in flight and per-ID order
  txn ar_queue[PORTS][$];
  txn aw_queue[PORTS][$];
  txn w_queue[PORTS][$];
  txn read_open[PORTS][256][$];
  txn write_open[PORTS][256][$];
  int reads_outstanding[PORTS];
  int writes_outstanding[PORTS];
  int pending_total;
  txn writes_by_uid[int];
  longint open_read_issue[int];

  // shadow memory, a list of candidate values per byte
  typedef struct {
    int uid;
    byte unsigned value;
    longint dead;
  } candidate_t;

  candidate_t shadow[addr_t][$];
  bit written_lines[line_addr_t];

  // bytes whose value the shadow cannot predict, such as memory bytes left by a poisoned
  // write-back. Reads skip them and the dump clears them in known=, until an OKAY write.
  bit [63:0] unsettled[line_addr_t];

  // A read issued before an unsettled byte was written again can still return the unpredicted
  // value, so the byte stays unchecked for reads issued up to that write's B.
  longint settled_at[addr_t];
  int checked_bytes;
  int ambiguous_bytes;

  function automatic bit write_before(int older_uid, txn newer);
    txn older;
    if (older_uid < 0) return 1;
    if (!writes_by_uid.exists(older_uid)) return 1;
    older = writes_by_uid[older_uid];
    if (older.port == newer.port && older.issue_time < newer.issue_time) return 1;
    if (older.b_time >= 0 && older.b_time < newer.issue_time) return 1;
    return 0;
  endfunction

  function automatic void build_write_bytes(txn t);
    addr_t address;
    int first_lane;
    int last_lane;
    t.bytes.delete();
    for (int beat = 0; beat <= t.len; beat++) begin
      address = beat_addr(t, beat);
      first_lane = address % 32;
      last_lane = beat_last_byte(t, beat);
      for (int lane = first_lane; lane <= last_lane; lane++) begin
        if (t.wstrb[beat][lane]) begin
          t.bytes[address-first_lane+lane] = t.wdata[beat][8*lane+:8];
        end
      end
    end
  endfunction

  function automatic void prune(addr_t address);
    longint oldest;
    oldest = cycle;
    foreach (open_read_issue[uid]) if (open_read_issue[uid] < oldest) oldest = open_read_issue[uid];
    for (int i = shadow[address].size() - 1; i >= 0; i--) begin
      if (shadow[address][i].dead < oldest) shadow[address].delete(i);
    end
  endfunction

  function automatic void sb_write_issue(txn t);
    candidate_t entry;
    writes_by_uid[t.uid] = t;
    build_write_bytes(t);
    foreach (t.bytes[address]) begin
      if (!shadow.exists(address)) begin
        entry.uid   = -1;
        entry.value = mem_byte(address);
        entry.dead  = NEVER;
        shadow[address].push_back(entry);
      end
      if (shadow[address].size() > 6) prune(address);
      entry.uid   = t.uid;
      entry.value = t.bytes[address];
      entry.dead  = NEVER;
      shadow[address].push_back(entry);
      written_lines[address[39:6]] = 1;
    end
  endfunction

  function automatic void sb_write_done(txn t);
    if (t.bresp != RESP_OKAY) return;
    foreach (t.bytes[address]) begin
      if (unsettled.exists(address[39:6]) && unsettled[address[39:6]][address[5:0]]) begin
        unsettled[address[39:6]][address[5:0]] = 1'b0;
        settled_at[address] = cycle;
      end
      for (int i = 0; i < shadow[address].size(); i++) begin
        if (shadow[address][i].uid != t.uid && write_before(shadow[address][i].uid, t)) begin
          if (shadow[address][i].dead > cycle) shadow[address][i].dead = cycle;
        end
      end
    end
  endfunction

  function automatic string candidate_text(addr_t address);
    string text;
    text = "";
    for (int i = 0; i < shadow[address].size(); i++) begin
      int uid;
      uid  = shadow[address][i].uid;
      text = {text, $sformatf(" (w%0d %02x", uid, shadow[address][i].value)};
      if (uid >= 0)
        text = {
          text,
          $sformatf(
              " port %0d id %0h AW %0d B %0d",
              writes_by_uid[uid].port,
              writes_by_uid[uid].id,
              writes_by_uid[uid].issue_time,
              writes_by_uid[uid].b_time
          )
        };
      if (shadow[address][i].dead != NEVER)
        text = {text, $sformatf(" retired %0d", shadow[address][i].dead)};
      text = {text, ")"};
    end
    return text;
  endfunction

  function automatic void sb_read_beat(txn t, int beat, bit [255:0] data);
    addr_t address;
    addr_t byte_address;
    int first_lane;
    int last_lane;
    byte unsigned value;
    int match_count;
    int match_uid;
    bit allowed;
    int bad;
    address = beat_addr(t, beat);
    first_lane = address % 32;
    last_lane = beat_last_byte(t, beat);
    bad = 0;
    for (int lane = first_lane; lane <= last_lane; lane++) begin
      byte_address = address - first_lane + lane;
      value = data[8*lane+:8];
      if (unsettled.exists(byte_address[39:6])) begin
        if (unsettled[byte_address[39:6]][byte_address[5:0]]) continue;
      end
      if (settled_at.exists(byte_address)) begin
        if (settled_at[byte_address] >= t.issue_time) continue;
      end
      checked_bytes++;
      if (!shadow.exists(byte_address)) begin
        if (value != mem_byte(byte_address)) begin
          if (bad < 4)
            fail($sformatf(
                 "port %0d read id %0h beat %0d byte %010h: got %02x expected %02x",
                 t.port,
                 t.id,
                 beat,
                 byte_address,
                 value,
                 mem_byte(
                     byte_address
                 )
                 ));
          bad++;
        end
        continue;
      end
      match_count = 0;
      match_uid   = -2;
      for (int i = 0; i < shadow[byte_address].size(); i++) begin
        allowed = shadow[byte_address][i].dead >= t.issue_time;
        if (shadow[byte_address][i].uid >= 0) begin
          if (writes_by_uid[shadow[byte_address][i].uid].issue_time > cycle) allowed = 0;
        end
        if (allowed && shadow[byte_address][i].value == value) begin
          match_count++;
          match_uid = shadow[byte_address][i].uid;
        end
      end
      if (match_count == 0) begin
        if (bad < 4)
          fail($sformatf(
               "port %0d read id %0h (AR at %0d) beat %0d byte %010h: got %02x, candidates%s",
               t.port,
               t.id,
               t.issue_time,
               beat,
               byte_address,
               value,
               candidate_text(
                   byte_address
               )
               ));
        bad++;
      end else begin
        t.observed[byte_address] = value;
      end
    end
  endfunction

  // a read that returned a value retires every other value that the order makes older
  function automatic void sb_read_done(txn t);
    open_read_issue.delete(t.uid);
    foreach (t.observed[address]) begin
      byte unsigned value;
      value = t.observed[address];
      for (int i = 0; i < shadow[address].size(); i++) begin
        int uid;
        bit retire;
        if (shadow[address][i].value == value) continue;
        uid = shadow[address][i].uid;
        retire = uid < 0;
        if (uid >= 0) begin
          if (writes_by_uid[uid].b_time >= 0 && writes_by_uid[uid].b_time < t.issue_time)
            retire = 1;
        end
        // by order only when every write that could have supplied the value is newer
        if (!retire) begin
          int sources;
          int newer;
          sources = 0;
          newer   = 0;
          for (int j = 0; j < shadow[address].size(); j++) begin
            if (shadow[address][j].value == value && shadow[address][j].dead >= t.issue_time) begin
              sources++;
              if (shadow[address][j].uid >= 0) begin
                if (write_before(uid, writes_by_uid[shadow[address][j].uid])) newer++;
              end
            end
          end
          retire = sources > 0 && newer == sources;
        end
        if (retire && shadow[address][i].dead > cycle) shadow[address][i].dead = cycle;
      end
    end
    t.observed.delete();
  endfunction

  // value expected at the end of a test
  function automatic byte unsigned final_byte(addr_t address, output bit ambiguous);
    int live;
    byte unsigned value;
    ambiguous = 0;
    if (!shadow.exists(address)) return mem_byte(address);
    live  = 0;
    value = shadow[address][$].value;
    for (int i = 0; i < shadow[address].size(); i++) begin
      if (shadow[address][i].dead == NEVER) begin
        if (live > 0 && shadow[address][i].value != value) ambiguous = 1;
        value = shadow[address][i].value;
        live++;
      end
    end
    return value;
  endfunction

  function automatic void dump_shadow(string path);
    int file;
    line_t data;
    bit [63:0] known;
    bit ambiguous;
    file = $fopen(path, "w");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    ambiguous_bytes = 0;
    foreach (written_lines[line_address]) begin
      known = '1;
      if (unsettled.exists(line_address)) known = ~unsettled[line_address];
      for (int i = 0; i < 64; i++) begin
        data[8*i+:8] = final_byte({line_address, 6'(i)}, ambiguous);
        if (ambiguous) begin
          ambiguous_bytes++;
          known[i] = 1'b0;
        end
      end
      if (known == '1) $fdisplay(file, "line=0x%09h data=0x%0128h", line_address, data);
      else $fdisplay(file, "line=0x%09h data=0x%0128h known=0x%016h", line_address, data, known);
    end
    $fclose(file);
    if (ambiguous_bytes > 0)
      note($sformatf("shadow dump has %0d bytes with more than one value", ambiguous_bytes));
  endfunction

  function automatic void dump_memory(string path);
    int file;
    file = $fopen(path, "w");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    foreach (mem_store[line_address])
    $fdisplay(file, "%09h %0128h", line_address, mem_store[line_address]);
    $fclose(file);
  endfunction

  // A poisoned write-back leaves memory bytes the shadow cannot predict, so with auto_unsettle
  // they are skipped until the next OKAY write. Runs with random memory errors set it.
  bit auto_unsettle;

  function automatic void unsettle_line(line_addr_t line_address, line_t data);
    bit [63:0] mask;
    bit ambiguous;
    mask = unsettled.exists(line_address) ? unsettled[line_address] : 64'h0;
    for (int i = 0; i < 64; i++)
    if (final_byte({line_address, 6'(i)}, ambiguous) != data[8*i+:8] || ambiguous) mask[i] = 1'b1;
    unsettled[line_address] = mask;
  endfunction

  // reset drops everything in flight, and memory then holds the truth
  function automatic void reset_traffic();
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < ar_queue[p].size(); i++) ar_queue[p][i].aborted = 1;
      for (int i = 0; i < aw_queue[p].size(); i++) aw_queue[p][i].aborted = 1;
      ar_queue[p].delete();
      aw_queue[p].delete();
      w_queue[p].delete();
      for (int id = 0; id < 256; id++) begin
        for (int i = 0; i < read_open[p][id].size(); i++) read_open[p][id][i].aborted = 1;
        for (int i = 0; i < write_open[p][id].size(); i++) write_open[p][id][i].aborted = 1;
        read_open[p][id].delete();
        write_open[p][id].delete();
      end
      reads_outstanding[p]  = 0;
      writes_outstanding[p] = 0;
    end
    pending_total = 0;
    shadow.delete();
    unsettled.delete();
    settled_at.delete();
    open_read_issue.delete();
    writes_by_uid.delete();
    for (int m = 0; m < MASTERS; m++) begin
      mem_reads_open[m]  = 0;
      mem_writes_open[m] = 0;
    end
  endfunction

  // transaction builders
  function automatic txn new_read(int port, bit [7:0] id, addr_t address, int len, int size,
                                  int burst);
    txn t;
    t = new();
    t.is_write = 0;
    t.port = port;
    t.id = id;
    t.addr = address;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.region = 4'(port);
    t.user = 16'(address[21:6]);
    return t;
  endfunction

  function automatic txn new_write(int port, bit [7:0] id, addr_t address, int len, int size,
                                   int burst, int strobe_mode);
    txn t;
    addr_t beat_address;
    int first_lane;
    int last_lane;
    bit [31:0] strobe;
    line_t pattern;
    bit compressible;
    t = new_read(port, id, address, len, size, burst);
    t.is_write = 1;
    compressible = 0;
    if (kind_write_pct > 0) begin
      compressible = ($urandom % 100) < kind_write_pct;
      pattern = kind_data($urandom, 1 + $urandom % 3);
    end
    for (int beat = 0; beat <= len; beat++) begin
      bit [255:0] data;
      for (int word = 0; word < 8; word++) data[32*word+:32] = $urandom;
      beat_address = beat_addr(t, beat);
      if (compressible) data = beat_address[5] ? pattern[511:256] : pattern[255:0];
      first_lane = beat_address % 32;
      last_lane = beat_last_byte(t, beat);
      strobe = 0;
      for (int lane = first_lane; lane <= last_lane; lane++) begin
        // strobe_mode 0 full, 1 random, 2 none
        if (strobe_mode == 0) strobe[lane] = 1;
        else if (strobe_mode == 1) strobe[lane] = $urandom % 2;
      end
      t.wdata.push_back(data);
      t.wstrb.push_back(strobe);
    end
    return t;
  endfunction

  function automatic void push(txn t);
    t.push_time = cycle;
    pending_total++;
    if (t.is_write) begin
      aw_queue[t.port].push_back(t);
      w_queue[t.port].push_back(t);
    end else begin
      ar_queue[t.port].push_back(t);
    end
    if (seq_out != 0) seq_note_push(t);
  endfunction

  function automatic bit idle();
    return pending_total == 0;
  endfunction

  // Sequence files. A recording run writes every request with the edge at which its port model
  // takes it for AR or AW and the edge at which the W channel first sees it, every random draw of
  // the memory models that can change their timing and the test's commands. A replaying run
  // pushes each request just before those edges, lets the port models take it without their own
  // limits and takes the memory draws from the file, so both simulators run the same cycles.
  // The edges are recorded rather than the push times because the port models race the test
  // thread and their own response blocks at every edge, and the simulators order them differently.
  localparam int CH_AR = 0;
  localparam int CH_AW = 1;
  localparam int CH_W = 2;
  localparam int MEM_READ = 0;
  localparam int MEM_WRITE = 1;

  typedef struct {
    longint at;
    txn t;
  } seq_push_t;

  typedef struct {
    longint at;
    string kind;
    int op;
    bit [63:0] first;
    bit [63:0] last;
    bit [31:0] ways;
    bit [31:0] banks;
  } seq_command_t;

  int seq_out;
  bit seq_replay;
  longint w_edge[PORTS];
  longint seq_w_seen[int];
  seq_push_t seq_pushes[PORTS][3][$];
  seq_command_t seq_commands[$];
  int unsigned seq_draws[MASTERS][2][$];
  bit seq_counted[int];
  int seq_draws_short;

  // a write pushed after its W block ran at this edge is first seen at the next one
  function automatic void seq_note_push(txn t);
    if (t.is_write) seq_w_seen[t.uid] = w_edge[t.port] == cycle ? cycle + 1 : cycle;
  endfunction

  // called by a port model as it takes a request at this edge
  function automatic void seq_write_request(txn t);
    string text;
    if (seq_out == 0) return;
    if (!t.is_write) begin
      $fdisplay(seq_out, "read %0d %0d %02h %010h %0d %0d %0d", cycle, t.port, t.id, t.addr, t.len,
                t.size, t.burst);
      return;
    end
    text = $sformatf(
        "write %0d %0d %0d %02h %010h %0d %0d %0d",
        cycle,
        seq_w_seen[t.uid],
        t.port,
        t.id,
        t.addr,
        t.len,
        t.size,
        t.burst
    );
    seq_w_seen.delete(t.uid);
    for (int beat = 0; beat <= t.len; beat++)
    text = {text, $sformatf(" %08h %064h", t.wstrb[beat], t.wdata[beat])};
    $fdisplay(seq_out, "%s", text);
  endfunction

  function automatic void seq_write_command(seq_command_t command);
    if (seq_out == 0) return;
    $fdisplay(seq_out, "%s %0d %0d %0h %0h %0h %0h", command.kind, command.at, command.op,
              command.first, command.last, command.ways, command.banks);
  endfunction

  // A draw the outcome does not depend on (keep clear) is neither written nor replayed.
  function automatic int unsigned mem_draw(int master, int channel, int unsigned range, bit keep);
    int unsigned value;
    if (seq_replay && !keep) return 0;
    if (seq_replay && seq_draws[master][channel].size() > 0)
      return seq_draws[master][channel].pop_front() % range;
    if (seq_replay) seq_draws_short++;
    value = $urandom % range;
    if (seq_out != 0 && keep) $fdisplay(seq_out, "draw %0d %0d %0d", master, channel, value);
    return value;
  endfunction

  function automatic void seq_words(string line, ref string words[$]);
    int first;
    words.delete();
    first = -1;
    for (int i = 0; i <= line.len(); i++) begin
      bit blank;
      blank = i == line.len() || line[i] == " " || line[i] == "\t" || line[i] == "\n";
      if (!blank && first < 0) first = i;
      if (blank && first >= 0) begin
        words.push_back(line.substr(first, i - 1));
        first = -1;
      end
    end
  endfunction

  function automatic longint seq_number(string word);
    longint value;
    if ($sscanf(word, "%d", value) != 1) fail($sformatf("sequence: %s is not a number", word));
    return value;
  endfunction

  function automatic bit [255:0] seq_hex(string word);
    bit [255:0] value;
    if ($sscanf(word, "%h", value) != 1) fail($sformatf("sequence: %s is not hexadecimal", word));
    return value;
  endfunction

  function automatic void seq_load(string path);
    int file;
    int count;
    string line;
    string words[$];
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open sequence %s", path));
      return;
    end
    seq_replay = 1;
    count = 0;
    while ($fgets(
        line, file
    ) > 0) begin
      seq_words(line, words);
      if (words.size() == 0 || words[0][0] == "#") continue;
      count++;
      if (words[0] == "read" || words[0] == "write") begin
        txn t;
        seq_push_t entry;
        longint at;
        longint w_at;
        int port;
        bit [7:0] id;
        addr_t address;
        int len;
        int size;
        int burst;
        int expected;
        if (words[0] == "read") begin
          w_at = 0;
          expected = $sscanf(line, "read %d %d %h %h %d %d %d", at, port, id, address, len, size,
                             burst) == 7 ? 8 : -1;
        end else begin
          expected = $sscanf(line, "write %d %d %d %h %h %d %d %d", at, w_at, port, id, address,
                             len, size, burst) == 8 ? 9 : -1;
        end
        if (expected > 8) expected += 2 * (len + 1);
        if (expected < 0 || words.size() != expected) begin
          fail($sformatf("sequence line %0d not understood: %s", count, line));
          continue;
        end
        t = new_read(port, id, address, len, size, burst);
        entry.t = t;
        entry.at = at;
        if (words[0] == "read") begin
          seq_pushes[port][CH_AR].push_back(entry);
          continue;
        end
        t.is_write = 1;
        for (int beat = 0; beat <= len; beat++) begin
          t.wstrb.push_back(32'(seq_hex(words[9+2*beat])));
          t.wdata.push_back(seq_hex(words[10+2*beat]));
        end
        seq_pushes[port][CH_AW].push_back(entry);
        entry.at = w_at;
        seq_pushes[port][CH_W].push_back(entry);
      end else if (words[0] == "draw" && words.size() == 4) begin
        seq_draws[seq_number(words[1])][seq_number(words[2])].push_back(int'(seq_number(words[3])));
      end else if ((words[0] == "reg" || words[0] == "mnt_range" || words[0] == "mnt_set_way") &&
                   words.size() == 7) begin
        seq_command_t command;
        command.kind  = words[0];
        command.at    = seq_number(words[1]);
        command.op    = int'(seq_number(words[2]));
        command.first = 64'(seq_hex(words[3]));
        command.last  = 64'(seq_hex(words[4]));
        command.ways  = 32'(seq_hex(words[5]));
        command.banks = 32'(seq_hex(words[6]));
        seq_commands.push_back(command);
      end else begin
        fail($sformatf("sequence line %0d not understood: %s", count, line));
      end
    end
    $fclose(file);
    note($sformatf("sequence %s: %0d lines", path, count));
  endfunction

  // called between edges, pushes what the port models take or first see at the coming edge
  function automatic void seq_push_due();
    for (int p = 0; p < PORTS; p++)
    for (int channel = 0; channel < 3; channel++)
    while (seq_pushes[p][channel].size() > 0 && seq_pushes[p][channel][0].at <= cycle) begin
      txn t;
      t = seq_pushes[p][channel].pop_front().t;
      if (!seq_counted.exists(t.uid)) begin
        seq_counted[t.uid] = 1;
        t.push_time = cycle;
        pending_total++;
      end
      if (channel == CH_AR) ar_queue[p].push_back(t);
      else if (channel == CH_AW) aw_queue[p].push_back(t);
      else w_queue[p].push_back(t);
    end
  endfunction

  function automatic bit seq_pushes_left();
    for (int p = 0; p < PORTS; p++)
    for (int channel = 0; channel < 3; channel++) if (seq_pushes[p][channel].size() > 0) return 1;
    return 0;
  endfunction

endpackage
