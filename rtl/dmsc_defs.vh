// Shared widths, message layouts and encodings of the cache and home agent.
`ifndef DMSC_DEFS_VH
`define DMSC_DEFS_VH

// ADDRESSES
`define DMSC_ADDR_W 48
`define DMSC_OFFSET_W 6
`define DMSC_LA_W 42  // line address, byte address bits 47:6
`define DMSC_LINE_BYTES 64

// IDENTIFIERS
// Message fields are sized for the top of the parameter range at every build.
`define DMSC_HOST_ID_W 6
`define DMSC_RID_W 8  // host request ID
`define DMSC_SLICE_ID_W 4
`define DMSC_TRACKER_ID_W 8
`define DMSC_HOME_ID_W 12  // {slice, tracker}
`define DMSC_HOME_TRACKER_LSB 0
`define DMSC_HOME_SLICE_LSB 8

// TRACKER GROUPS
// The double-bit flags of a P7 read reach the tracker entries decoded by groups of 16.
`define DMSC_TRACKER_GROUP_W 4
`define DMSC_TRACKER_GROUPS(trackers) \
    (((trackers) + (1 << `DMSC_TRACKER_GROUP_W) - 1) >> `DMSC_TRACKER_GROUP_W)

// LINE ADDRESS SPLIT
// Sets start just above the slice bits of the line address.
`define DMSC_SET_LSB(slices) (((slices) > 1) ? $clog2(slices) : 0)
// Tags keep the slice bits only when the slice count is not a power of two, since the slice
// hash implies them otherwise.
`define DMSC_TAG_SLICE_W(slices) ((((slices) & ((slices) - 1)) != 0) ? $clog2(slices) : 0)
`define DMSC_TAG_W(slices, sets) \
    (`DMSC_LA_W - $clog2(sets) - `DMSC_SET_LSB(slices) + `DMSC_TAG_SLICE_W(slices))

// DATA
`define DMSC_BEAT_W 256
`define DMSC_BEAT_MASK_W 32
`define DMSC_BEAT_WORDS 4  // 64-bit words per beat, one poison bit each
`define DMSC_LINE_W 512
`define DMSC_LINE_MASK_W 64
`define DMSC_LINE_WORDS 8
`define DMSC_WORD_W 64

// REQUEST CHANNEL, HOST TO HOME
`define DMSC_REQ_OP_W 3
`define DMSC_REQ_READ_SHARED 3'd0
`define DMSC_REQ_READ_OWN 3'd1
`define DMSC_REQ_READ_ONCE 3'd2
`define DMSC_REQ_WRITE_NO_SNOOP 3'd3
`define DMSC_REQ_WRITE_BACK 3'd4
`define DMSC_REQ_CLEAN_EVICT 3'd5
`define DMSC_REQ_PREFETCH 3'd6  // internal to the block, illegal at a host port
`define DMSC_REQ_OP_LSB 0
`define DMSC_REQ_RID_LSB 3
`define DMSC_REQ_LA_LSB 11
`define DMSC_REQ_W 53

// SNOOP CHANNEL, HOME TO HOST
`define DMSC_SNP_OP_W 1
`define DMSC_SNP_INV 1'd0
`define DMSC_SNP_DATA 1'd1
`define DMSC_SNP_OP_LSB 0
`define DMSC_SNP_HOME_LSB 1
`define DMSC_SNP_LA_LSB 13
`define DMSC_SNP_W 55

// RESPONSE CHANNEL, HOST TO HOME
`define DMSC_RSPI_OP_W 2
`define DMSC_RSPI_COMP_ACK 2'd0
`define DMSC_RSPI_SNP_RESP 2'd1
`define DMSC_RSPI_OP_LSB 0
`define DMSC_RSPI_HOME_LSB 2
`define DMSC_RSPI_STATE_BIT 14  // snoop response final state, 1 for S
`define DMSC_RSPI_DATA_BIT 15  // snoop data follows
`define DMSC_RSPI_W 16

// RESPONSE CHANNEL, HOME TO HOST
`define DMSC_RSPO_OP_W 2
`define DMSC_RSPO_WRITE_GRANT 2'd0
`define DMSC_RSPO_WB_CANCEL 2'd1
`define DMSC_RSPO_COMP 2'd2
`define DMSC_RSPO_ERROR 2'd3
`define DMSC_RSPO_OP_LSB 0
`define DMSC_RSPO_RID_LSB 2
`define DMSC_RSPO_HOME_LSB 10
`define DMSC_RSPO_W 22

// DATA CHANNEL, HOST TO HOME
`define DMSC_DATI_KIND_WRITE 1'b0
`define DMSC_DATI_KIND_SNOOP 1'b1
`define DMSC_DATI_HOME_LSB 0
`define DMSC_DATI_BEAT_BIT 12
`define DMSC_DATI_KIND_BIT 13
`define DMSC_DATI_POISON_LSB 14
`define DMSC_DATI_MASK_LSB 18
`define DMSC_DATI_DATA_LSB 50
`define DMSC_DATI_W 306

// DATA CHANNEL, HOME TO HOST
`define DMSC_STATE_W 2
`define DMSC_GRANT_I 2'd0  // ReadOnce snapshot
`define DMSC_GRANT_SC 2'd1  // shared clean
`define DMSC_GRANT_UC 2'd2  // unique clean
`define DMSC_DATO_RID_LSB 0
`define DMSC_DATO_HOME_LSB 8
`define DMSC_DATO_BEAT_BIT 20
`define DMSC_DATO_STATE_LSB 21
`define DMSC_DATO_POISON_LSB 23
`define DMSC_DATO_DATA_LSB 27
`define DMSC_DATO_W 283

// SNOOP RESPONSE INSIDE THE BLOCK
// A fenced port answers for its removed host with this flag set.
`define DMSC_SNP_RESULT_I 1'b0
`define DMSC_SNP_RESULT_S 1'b1

// DIRECTORY ENTRY STATES
`define DMSC_DIR_STATE_W 2
`define DMSC_DIR_I 2'd0
`define DMSC_DIR_SHARED 2'd1  // pointers or sharer vector
`define DMSC_DIR_BROADCAST 2'd2
`define DMSC_DIR_EXCLUSIVE 2'd3

// CACHE LINE STATES
`define DMSC_LINE_STATE_W 2
`define DMSC_LINE_INVALID 2'd0
`define DMSC_LINE_CLEAN 2'd1
`define DMSC_LINE_DIRTY 2'd2
`define DMSC_LINE_PREFETCHED 2'd3  // filled by a prefetch, clean until its first demand hit

// RRIP
`define DMSC_RRPV_W 2
`define DMSC_RRPV_INSERT 2'd2
`define DMSC_RRPV_DISTANT 2'd3

// AXI
`define DMSC_AXI_ID_W 8
`define DMSC_AXI_DATA_W 512
`define DMSC_AXI_STRB_W 64
`define DMSC_AXI_USER_W 8  // poison per 64-bit word
`define DMSC_AXI_SIZE_LINE 3'd6
`define DMSC_AXI_BURST_INCR 2'b01
`define DMSC_AXI_RESP_OKAY 2'b00
`define DMSC_AXI_RESP_EXOKAY 2'b01
`define DMSC_AXI_RESP_SLVERR 2'b10
`define DMSC_AXI_RESP_DECERR 2'b11

// MEMORY REQUEST TAGS INSIDE THE BLOCK
`define DMSC_MEM_TAG_W 8  // tracker index for reads, write-table index for writes

// CLASSES
// A request carries its host's class from the port to the slice. The field is sized for the
// top of the range at every build, like the identifiers.
`define DMSC_CLASS_W 4
`define DMSC_CLASS_MAX 16
`define DMSC_CHARGE_LINES_W 2  // memory lines charged by one pass, 1 or 2

// BANDWIDTH REGULATION
// Token counts are in 1/1024 line. Rates are lines per 1024 cycles and bursts are lines.
`define DMSC_BW_FRACTION_W 10
`define DMSC_BW_RATE_W 11  // 1 to 1024
`define DMSC_BW_BURST_W 12  // 0 to 4095
`define DMSC_BW_FLOOR_LINES 4096  // debt floor, in lines
`define DMSC_BW_COUNT_W 24  // signed, floor to burst

// PREFETCH
// The region is 4 KiB shifted left by its code, up to 2 MiB at code 9. Strides are in lines.
`define DMSC_PF_REGION_W 4
`define DMSC_PF_REGION_MAX 9
`define DMSC_PF_REGION_LINES_LOG2 6  // lines of the 4 KiB region
`define DMSC_PF_DEGREE_W 3  // 1 to 4
`define DMSC_PF_DEGREE_MAX 4
`define DMSC_PF_DISTANCE_W 6  // 1 to 32
`define DMSC_PF_DISTANCE_MAX 32
`define DMSC_PF_STRIDE_W 7  // signed, 1 to 63 either way
`define DMSC_PF_QUEUE 4
`define DMSC_PF_AGE 16  // cycles at the port head, in the router register or at P0
`define DMSC_PF_DROP_W 3  // prefetches one port can drop in a cycle

// APB
`define DMSC_APB_ADDR_W 12
`define DMSC_APB_DATA_W 32

// ERROR REPORTS
// A slice reports on three channels in one cycle, in log order: the P6 data error, the P4
// tag or directory error and the protocol error.
`define DMSC_ERROR_CHANNELS 3
`define DMSC_ERROR_DATA 0
`define DMSC_ERROR_TAG 1
`define DMSC_ERROR_PROTOCOL 2

// A host port reports the errors of one cycle together, with their number, 1 to 4.
`define DMSC_HOST_ERRORS_W 3

// HASHES
// The memory port takes (fold * count) >> 16 on a 16-bit fold of the line address.
`define DMSC_FOLD_W 16

// MAINTENANCE COMMANDS
// The codes are the MAINT_CMD opcodes.
`define DMSC_MAINT_OP_W 3
`define DMSC_MAINT_NONE 3'd0
`define DMSC_MAINT_FLUSH 3'd1
`define DMSC_MAINT_INVALIDATE 3'd2
`define DMSC_MAINT_SCRUB 3'd3
`define DMSC_MAINT_REMOVE 3'd4
`define DMSC_MAINT_RELEASE 3'd5

`endif
