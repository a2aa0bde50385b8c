`ifndef HL_DEFS_VH
`define HL_DEFS_VH

// shared widths, field positions and codes

// address split
`define HL_ADDR_W 40
`define HL_OFFSET_W 6
`define HL_LINE_IDX_W 2
`define HL_LINE_ADDR_W (`HL_ADDR_W - `HL_OFFSET_W)
`define HL_SB_ADDR_W (`HL_LINE_ADDR_W - `HL_LINE_IDX_W)
`define HL_LINES_PER_SB 4
`define HL_LINE_BYTES 64
`define HL_LINE_W 512
`define HL_MASK_W 64

// ports and banks
`define HL_NUM_PORTS 4
`define HL_PORT_W 2
`define HL_NUM_BANKS 4
`define HL_BANK_W 2
`define HL_NUM_MASTERS 2

// slave AXI
`define HL_S_DATA_W 256
`define HL_S_STRB_W 32
`define HL_S_ID_W 8
`define HL_S_USER_W 16
`define HL_QOS_W 4
`define HL_REGION_W 4
`define HL_SIG_W 16

// master AXI
`define HL_M_DATA_W 512
`define HL_M_STRB_W 64
`define HL_M_ID_W 8

// AXI codes
`define HL_BURST_FIXED 2'd0
`define HL_BURST_INCR 2'd1
`define HL_BURST_WRAP 2'd2
`define HL_RESP_OKAY 2'd0
`define HL_RESP_EXOKAY 2'd1
`define HL_RESP_SLVERR 2'd2
`define HL_RESP_DECERR 2'd3

// bank request index: {is_write, entry}
`define HL_IDX_W 7
`define HL_ENTRIES (1 << (`HL_IDX_W - 1))

// data macros
`define HL_MACROS_PER_WAY 4
`define HL_MACRO_DATA_W 128
`define HL_MACRO_CHECK_W 9
`define HL_MACRO_W (`HL_MACRO_DATA_W + `HL_MACRO_CHECK_W)

// RAM wake-up time after the sleep pin falls, in cycles
`define HL_RAM_WAKE_CYCLES 16

// way class
`define HL_CLASS_W 2
`define HL_CLASS_64 2'd0
`define HL_CLASS_32 2'd1
`define HL_CLASS_16 2'd2
`define HL_CLASS_NONE 2'd3

// CTRL.COMP_MODE, 0 and 2 compress, 3 acts as 1
`define HL_COMP_MODE_W 2
`define HL_COMP_MODE_OFF 2'd1
`define HL_COMP_MODE_OFF_ALSO 2'd3

// per-line tag fields, one group per line of the superblock
`define HL_SLOT_W 2
`define HL_LSTATE_VALID 0
`define HL_LSTATE_DIRTY 1
`define HL_LSTATE_ZERO 2
`define HL_LSTATE_POISON 3
`define HL_LSTATE_SLOT 4
`define HL_LSTATE_W 6
`define HL_LINE_STATE_W (`HL_LINES_PER_SB * `HL_LSTATE_W)

// replacement
`define HL_RRPV_W 3
`define HL_RRPV_MAX 3'd7
`define HL_RRPV_INSERT 3'd6
`define HL_RRPV_HIT 3'd0

// signature predictor: line size in 16 B units, counter table entry
`define HL_SIZE_W 3
`define HL_PRED_ENTRY_W 11

// placement candidate taken by a fill
`define HL_PLACE_W 2
`define HL_PLACE_SLOT 2'd0
`define HL_PLACE_OPEN 2'd1
`define HL_PLACE_EMPTY 2'd2
`define HL_PLACE_JOIN 2'd3

// dirty victims of one fill in write-back order: data lines by slot, then zero lines
`define HL_VIC_SLOT 0
`define HL_VIC_LINE 2
`define HL_VIC_POISON 4
`define HL_VIC_ZERO 5
`define HL_VIC_VALID 6
`define HL_VIC_W 7
`define HL_VICS_W (`HL_LINES_PER_SB * `HL_VIC_W)

// bank operation kinds
`define HL_OP_W 3
`define HL_OP_READ 3'd0
`define HL_OP_WRITE 3'd1
`define HL_OP_FILL 3'd2
`define HL_OP_SCRUB_TAG 3'd3
`define HL_OP_SCRUB_DATA 3'd4
`define HL_OP_POISON 3'd5
`define HL_OP_MAINT 3'd6

// tag decision results
`define HL_RESULT_W 2
`define HL_RESULT_HIT 2'd0
`define HL_RESULT_MISS 2'd1
`define HL_RESULT_TAG_ERROR 2'd2
`define HL_RESULT_NONE 2'd3

// data array operation kinds
`define HL_DOP_W 3
`define HL_DOP_READ 3'd0
`define HL_DOP_WRITE 3'd1
`define HL_DOP_VICTIM 3'd2
`define HL_DOP_SCRUB 3'd3
`define HL_DOP_EXTRACT 3'd4

// error log types
`define HL_ERR_TYPE_W 4
`define HL_ERR_NONE 4'd0
`define HL_ERR_TAG_CORRECTED 4'd1
`define HL_ERR_TAG_UNCORRECTABLE 4'd2
`define HL_ERR_DATA_CORRECTED 4'd3
`define HL_ERR_DATA_UNCORRECTABLE 4'd4
`define HL_ERR_MEM_READ 4'd5
`define HL_ERR_MEM_WRITE 4'd6
`define HL_SYNDROME_W 9

// counter events, one pulse per bank per cycle
`define HL_EV_W 6
`define HL_EV_READ_HIT 0
`define HL_EV_READ_MISS 1
`define HL_EV_WRITE_HIT 2
`define HL_EV_WRITE_MISS 3
`define HL_EV_FILL 4
`define HL_EV_WRITEBACK 5
`define HL_HIT_MACROS_W 3

// tag pipeline timing, in cycles after admission
`define HL_TAG_WRITE_STAGE 5

// admission wait limits in cycles, after which a source holds the ones that could keep it out
`define HL_FILL_WAIT_LIMIT 8
`define HL_MAINT_WAIT_LIMIT 7


// register port
`define HL_APB_ADDR_W 12
`define HL_APB_DATA_W 32
`define HL_WAY_MASK_W 16
`define HL_INJ_MASK_W 64
`define HL_SET_LOG_W 10
`define HL_WAY_LOG_W 4
`define HL_MSHR_ID_W 6

// SECDED check bits for k data bits: Hamming bits plus overall parity
`define HL_SECDED_CHECK_W(k) (((k) <= 4) ? 4 : ((k) <= 11) ? 5 : ((k) <= 26) ? 6 : ((k) <= 57) ? 7 : ((k) <= 120) ? 8 : ((k) <= 247) ? 9 : 10)

`endif
