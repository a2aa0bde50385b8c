bind hl_tag hl_oplog #(
    .BANK_ID (BANK_ID),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS)
) u_oplog (
    .clk(clk),
    .rst_n(rst_n),
    .log_valid(u_log.log_valid),
    .log_op(u_log.log_op),
    .log_line_addr(u_log.log_line_addr),
    .log_port(u_log.log_port),
    .log_index(u_log.log_index),
    .log_result(u_log.log_result),
    .log_way(u_log.log_way),
    .log_placed(u_log.log_placed),
    .log_alloc_mask(u_log.log_alloc_mask),
    .log_victim_valid(u_log.log_victim_valid),
    .log_victim_sb(u_log.log_victim_sb),
    .log_victim_lines(u_log.log_victim_lines),
    .log_victim_dirty(u_log.log_victim_dirty),
    .log_invalidate_ways(u_log.log_invalidate_ways),
    .log_fill_dirty(u_log.log_fill_dirty),
    .log_fill_poison(u_log.log_fill_poison),
    .log_fill_comp(u_log.log_fill_comp),
    .log_fill_zdet(u_log.log_fill_zdet),
    .log_class(u_log.log_class),
    .log_slot(u_log.log_slot),
    .log_zero(u_log.log_zero),
    .log_extract(u_log.log_extract),
    .log_victim_zero(u_log.log_victim_zero),
    .log_victim_slots(u_log.log_victim_slots),
    .log_wmask(u_log.log_wmask),
    .log_wdata(u_log.log_wdata),
    .log_mnt(u_log.log_mnt),
    .log_set(u_log.log_set),
    .log_wb(u_log.log_wb),
    .log_drop(u_log.log_drop),
    .log_repeat(u_log.log_repeat)
);

bind hl_tag_fill hl_oplog #(
    .BANK_ID (BANK_ID),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .ORDER(hl_oplog_pkg::ORDER_FILL),
    .RESET_RECORD(0)
) u_oplog (
    .clk(clk),
    .rst_n(rst_n),
    .log_valid(u_log.log_valid),
    .log_op(u_log.log_op),
    .log_line_addr(u_log.log_line_addr),
    .log_port(u_log.log_port),
    .log_index(u_log.log_index),
    .log_result(u_log.log_result),
    .log_way(u_log.log_way),
    .log_placed(u_log.log_placed),
    .log_alloc_mask(u_log.log_alloc_mask),
    .log_victim_valid(u_log.log_victim_valid),
    .log_victim_sb(u_log.log_victim_sb),
    .log_victim_lines(u_log.log_victim_lines),
    .log_victim_dirty(u_log.log_victim_dirty),
    .log_invalidate_ways(u_log.log_invalidate_ways),
    .log_fill_dirty(u_log.log_fill_dirty),
    .log_fill_poison(u_log.log_fill_poison),
    .log_fill_comp(u_log.log_fill_comp),
    .log_fill_zdet(u_log.log_fill_zdet),
    .log_class(u_log.log_class),
    .log_slot(u_log.log_slot),
    .log_zero(u_log.log_zero),
    .log_extract(u_log.log_extract),
    .log_victim_zero(u_log.log_victim_zero),
    .log_victim_slots(u_log.log_victim_slots),
    .log_wmask(u_log.log_wmask),
    .log_wdata(u_log.log_wdata),
    .log_mnt(u_log.log_mnt),
    .log_set(u_log.log_set),
    .log_wb(u_log.log_wb),
    .log_drop(u_log.log_drop),
    .log_repeat(u_log.log_repeat)
);

bind hl_bank hl_oplog_pred #(
    .BANK_ID(BANK_ID),
    .ENTRY_W(`HL_PRED_ENTRY_W)
) u_oplog_pred (
    .clk(clk),
    .rst_n(rst_n),
    .cw_valid(pred_cw_valid),
    .cw_entry(pred_cw_entry),
    .cw_value(pred_cw_value)
);

bind hl_pwr hl_oplog_duel #(
    .COUNT_W(COUNT_W),
    .MACRO_COUNT_W(MACRO_COUNT_W)
) u_oplog_duel (
    .clk(clk),
    .rst_n(rst_n),
    .duel_log_valid(duel_log_valid),
    .duel_log_comp(duel_log_comp),
    .duel_log_miss_c(duel_log_miss_c),
    .duel_log_miss_n(duel_log_miss_n),
    .duel_log_hit_c(duel_log_hit_c),
    .duel_log_hit_n(duel_log_hit_n),
    .duel_log_macro_c(duel_log_macro_c),
    .duel_log_macro_n(duel_log_macro_n)
);

bind hl_mshr hl_oplog_mshr u_oplog_mshr (
    .clk(clk),
    .rst_n(rst_n),
    .mq_valid(mq_valid),
    .mq_line_addr(mq_line_addr),
    .alloc(alloc)
);

bind hl_top hl_oplog_mem #(
    .NUM_MSHRS(NUM_MSHRS),
    .FILL_ENTRIES(FILL_ENTRIES),
    .NUM_TARGETS(NUM_TARGETS),
    .RSPQ_DEPTH(RSPQ_DEPTH),
    .QOS_WAIT_LIMIT(QOS_WAIT_LIMIT)
) u_oplog_mem (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready)
);
