bind hl_cmp hl_cmp_chk #(
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY)
) u_hl_cmp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_line(in_line),
    .in_zero_en(in_zero_en),
    .in_tag(in_tag),
    .out_valid(out_valid),
    .out_class(out_class),
    .out_payload(out_payload),
    .out_tag(out_tag)
);

bind hl_dcmp hl_dcmp_chk #(
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY)
) u_hl_dcmp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_tag(in_tag),
    .out_valid(out_valid),
    .out_tag(out_tag)
);
