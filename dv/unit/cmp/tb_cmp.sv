`include "hl_defs.vh"

module tb;

  parameter TAG_W = 16;

  localparam MAX_VECTORS = 8192;
  localparam PAYLOAD_W = 256;
  localparam DCMP_LATENCY_LIMIT = 9;
  localparam RESET_CYCLES = 8;
  localparam DRAIN_CYCLES = 40;
  localparam WATCHDOG_CYCLES = 100000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // vectors written by cmp_vectors.py
  reg [`HL_LINE_W+3:0] cmp_in_vectors[0:MAX_VECTORS-1];
  reg [PAYLOAD_W+3:0] cmp_out_vectors[0:MAX_VECTORS-1];
  reg [PAYLOAD_W-1:0] dcmp_in_vectors[0:MAX_VECTORS-1];
  reg [`HL_LINE_W-1:0] dcmp_out_vectors[0:MAX_VECTORS-1];
  reg [31:0] counts[0:1];
  int cmp_count;
  int dcmp_count;

  // compressor
  reg cmp_in_valid = 1'b0;
  wire cmp_in_ready;
  reg [`HL_LINE_W-1:0] cmp_in_line = '0;
  reg cmp_in_zero_en = 1'b0;
  reg [TAG_W-1:0] cmp_in_tag = '0;
  wire cmp_out_valid;
  wire [`HL_CLASS_W-1:0] cmp_out_class;
  wire [PAYLOAD_W-1:0] cmp_out_payload;
  wire [TAG_W-1:0] cmp_out_tag;

  hl_cmp #(
      .TAG_W(TAG_W)
  ) cmp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmp_in_valid),
      .in_ready(cmp_in_ready),
      .in_line(cmp_in_line),
      .in_zero_en(cmp_in_zero_en),
      .in_tag(cmp_in_tag),
      .out_valid(cmp_out_valid),
      .out_class(cmp_out_class),
      .out_payload(cmp_out_payload),
      .out_tag(cmp_out_tag)
  );

  // decompressor
  reg dcmp_in_valid = 1'b0;
  reg [PAYLOAD_W-1:0] dcmp_in_payload = '0;
  reg [TAG_W-1:0] dcmp_in_tag = '0;
  wire dcmp_out_valid;
  wire [`HL_LINE_W-1:0] dcmp_out_line;
  wire [TAG_W-1:0] dcmp_out_tag;

  hl_dcmp #(
      .TAG_W(TAG_W)
  ) dcmp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dcmp_in_valid),
      .in_payload(dcmp_in_payload),
      .in_tag(dcmp_in_tag),
      .out_valid(dcmp_out_valid),
      .out_line(dcmp_out_line),
      .out_tag(dcmp_out_tag)
  );

  longint cycle = 0;
  int errors = 0;
  bit reset_noise = 1'b1;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // compressor stimulus: the first half back to back, the rest with random gaps
  int cmp_next = 0;
  int cmp_sustained = 0;
  longint cmp_accept[0:MAX_VECTORS-1];
  longint cmp_first_accept = -1;
  longint cmp_last_sustained = -1;
  bit cmp_running = 1'b0;

  // random valid in reset, which must be ignored
  always @(posedge clk) begin
    if (!cmp_running) begin
      cmp_in_valid <= reset_noise && 1'($urandom());
    end else begin
      if (cmp_in_valid && cmp_in_ready) begin
        cmp_accept[cmp_next] = cycle;
        if (cmp_next < cmp_sustained) begin
          if (cmp_first_accept < 0) cmp_first_accept = cycle;
          cmp_last_sustained = cycle;
        end
        cmp_next++;
      end
      if (!cmp_in_valid || cmp_in_ready) begin
        if (cmp_next < cmp_count && (cmp_next < cmp_sustained || $urandom_range(3) != 0)) begin
          cmp_in_valid <= 1'b1;
          cmp_in_zero_en <= cmp_in_vectors[cmp_next][`HL_LINE_W];
          cmp_in_line <= cmp_in_vectors[cmp_next][`HL_LINE_W-1:0];
          cmp_in_tag <= TAG_W'(cmp_next);
        end else begin
          cmp_in_valid <= 1'b0;
          cmp_in_line  <= {`HL_LINE_W / 32{$urandom()}};
          cmp_in_tag   <= TAG_W'($urandom());
        end
      end
    end
  end

  // compressor results, in order at one latency
  int cmp_done = 0;
  longint cmp_latency = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (cmp_out_valid) fail("cmp out_valid in reset");
    end else if (cmp_out_valid) begin
      if (cmp_done >= cmp_next) begin
        fail($sformatf("cmp result tag %0d without a line", cmp_out_tag));
      end else begin
        check_cmp(cmp_done);
        cmp_done++;
      end
    end
  end

  task automatic check_cmp(int index);
    reg [`HL_CLASS_W-1:0] expected_class;
    reg [PAYLOAD_W-1:0] expected_payload;
    longint latency;
    expected_class = cmp_out_vectors[index][PAYLOAD_W+`HL_CLASS_W-1:PAYLOAD_W];
    expected_payload = cmp_out_vectors[index][PAYLOAD_W-1:0];
    latency = cycle - cmp_accept[index];
    if (cmp_latency < 0) cmp_latency = latency;
    if (latency != cmp_latency)
      fail($sformatf("cmp vector %0d latency %0d, earlier %0d", index, latency, cmp_latency));
    if (cmp_out_tag != TAG_W'(index))
      fail($sformatf("cmp vector %0d returned tag %0d", index, cmp_out_tag));
    if (cmp_out_class != expected_class) begin
      fail($sformatf(
           "cmp vector %0d class %0d, expected %0d, zero_en %0d line %h",
           index,
           cmp_out_class,
           expected_class,
           cmp_in_vectors[index][`HL_LINE_W],
           cmp_in_vectors[index][`HL_LINE_W-1:0]
           ));
    end else if ((expected_class == `HL_CLASS_16 || expected_class == `HL_CLASS_32) &&
                 cmp_out_payload != expected_payload) begin
      fail($sformatf(
           "cmp vector %0d payload %h, expected %h, line %h",
           index,
           cmp_out_payload,
           expected_payload,
           cmp_in_vectors[index][`HL_LINE_W-1:0]
           ));
    end
  endtask

  // decompressor stimulus: the first half one line per cycle, the rest with random gaps
  int dcmp_next = 0;
  int dcmp_sustained = 0;
  longint dcmp_issue[0:MAX_VECTORS-1];
  bit dcmp_running = 1'b0;

  always @(posedge clk) begin
    if (!dcmp_running) begin
      dcmp_in_valid <= reset_noise && 1'($urandom());
    end else begin
      if (dcmp_in_valid) begin
        dcmp_issue[dcmp_next] = cycle;
        dcmp_next++;
      end
      if (dcmp_next < dcmp_count && (dcmp_next < dcmp_sustained || $urandom_range(3) != 0)) begin
        dcmp_in_valid <= 1'b1;
        dcmp_in_payload <= dcmp_in_vectors[dcmp_next];
        dcmp_in_tag <= TAG_W'(dcmp_next);
      end else begin
        dcmp_in_valid <= 1'b0;
        dcmp_in_payload <= {PAYLOAD_W / 32{$urandom()}};
        dcmp_in_tag <= TAG_W'($urandom());
      end
    end
  end

  // decompressor results
  int dcmp_done = 0;
  longint dcmp_latency = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (dcmp_out_valid) fail("dcmp out_valid in reset");
    end else if (dcmp_out_valid) begin
      if (dcmp_done >= dcmp_next) begin
        fail($sformatf("dcmp result tag %0d without a payload", dcmp_out_tag));
      end else begin
        check_dcmp(dcmp_done);
        dcmp_done++;
      end
    end
  end

  task automatic check_dcmp(int index);
    longint latency;
    latency = cycle - dcmp_issue[index];
    if (dcmp_latency < 0) dcmp_latency = latency;
    if (latency != dcmp_latency)
      fail($sformatf("dcmp vector %0d latency %0d, earlier %0d", index, latency, dcmp_latency));
    if (dcmp_out_tag != TAG_W'(index))
      fail($sformatf("dcmp vector %0d returned tag %0d", index, dcmp_out_tag));
    if (dcmp_out_line != dcmp_out_vectors[index])
      fail($sformatf(
           "dcmp vector %0d line %h, expected %h, payload %h",
           index,
           dcmp_out_line,
           dcmp_out_vectors[index],
           dcmp_in_vectors[index]
           ));
  endtask

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("TEST FAILED: watchdog at cycle %0d, cmp %0d of %0d, dcmp %0d of %0d", cycle,
             cmp_done, cmp_count, dcmp_done, dcmp_count);
      $finish;
    end
  end

  initial begin
    string folder;
    real   cmp_rate;
    if (!$value$plusargs("vectors=%s", folder)) begin
      $error("TEST FAILED: no +vectors=FOLDER");
      $finish;
    end
    counts[0] = 0;
    counts[1] = 0;
    $readmemh({folder, "/counts.hex"}, counts);
    cmp_count  = counts[0];
    dcmp_count = counts[1];
    if (cmp_count == 0 || cmp_count > MAX_VECTORS || dcmp_count == 0 ||
        dcmp_count > MAX_VECTORS) begin
      $error("TEST FAILED: vector counts %0d and %0d", cmp_count, dcmp_count);
      $finish;
    end
    $readmemh({folder, "/cmp_in.hex"}, cmp_in_vectors, 0, cmp_count - 1);
    $readmemh({folder, "/cmp_out.hex"}, cmp_out_vectors, 0, cmp_count - 1);
    $readmemh({folder, "/dcmp_in.hex"}, dcmp_in_vectors, 0, dcmp_count - 1);
    $readmemh({folder, "/dcmp_out.hex"}, dcmp_out_vectors, 0, dcmp_count - 1);
    cmp_sustained  = cmp_count / 2;
    dcmp_sustained = dcmp_count / 2;

    repeat (RESET_CYCLES) @(posedge clk);
    reset_noise = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cmp_running  = 1'b1;
    dcmp_running = 1'b1;

    wait (cmp_done == cmp_count && dcmp_done == dcmp_count);
    repeat (DRAIN_CYCLES) @(posedge clk);

    cmp_rate = real'(cmp_sustained) / real'(cmp_last_sustained - cmp_first_accept + 2);
    $display("MEASURE cmp_lines_per_cycle=%0.3f limit 0.500 (%0d lines back to back)", cmp_rate,
             cmp_sustained);
    $display("MEASURE cmp_latency=%0d", cmp_latency);
    $display("MEASURE dcmp_latency=%0d limit %0d", dcmp_latency, DCMP_LATENCY_LIMIT);
    $display("cmp lines %0d, dcmp lines %0d", cmp_done, dcmp_done);
    if (cmp_rate < 0.5) fail($sformatf("cmp accepts %0.3f lines per cycle", cmp_rate));
    if (dcmp_latency > DCMP_LATENCY_LIMIT)
      fail($sformatf("dcmp latency %0d above %0d", dcmp_latency, DCMP_LATENCY_LIMIT));

    if (errors != 0) $error("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
