bind hl_tag hl_oplog #(
    .BANK_ID (BANK_ID),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS)
) u_oplog (
    .clk(clk),
    .rst_n(rst_n),
    .log_valid(log_valid),
    .log_op(log_op),
    .log_line_addr(log_line_addr),
    .log_port(log_port),
    .log_index(log_index),
    .log_result(log_result),
    .log_way(log_way),
    .log_placed(log_placed),
    .log_alloc_mask(log_alloc_mask),
    .log_victim_valid(log_victim_valid),
    .log_victim_sb(log_victim_sb),
    .log_victim_lines(log_victim_lines),
    .log_victim_dirty(log_victim_dirty),
    .log_invalidate_ways(log_invalidate_ways),
    .log_fill_dirty(log_fill_dirty),
    .log_fill_poison(log_fill_poison),
    .log_wmask(log_wmask),
    .log_wdata(log_wdata)
);
