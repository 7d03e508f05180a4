// ============================================================================
// cvh_defs.vh
// Widths, opcodes and fields shared by the whole block
// ============================================================================
`ifndef CVH_DEFS_VH
`define CVH_DEFS_VH

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
`define CVH_CORES           32
`define CVH_CORE_W          5
`define CVH_SLICES          8
`define CVH_SLICE_W         3
`define CVH_PA_W            48
`define CVH_LA_W            42
`define CVH_LINE_OFS_W      6
`define CVH_DATA_W          256
`define CVH_STRB_W          32
`define CVH_BEATS           2
`define CVH_TXN_W           8
`define CVH_HTID_W          8
`define CVH_TRK_W           6
`define CVH_VIC_W           6
`define CVH_STATE_W         2
`define CVH_GSTATE_W        2

// ----------------------------------------------------------------------------
// Home transaction ID: the two top bits select the entry kind
// ----------------------------------------------------------------------------
`define CVH_HTID_KIND       7:6
`define CVH_HTID_TRK        2'b00
`define CVH_HTID_VIC        2'b01
`define CVH_HTID_LB         2'b10
`define CVH_LB_W            6

// AXI IDs: bit 6 selects reads of line buffers or writes of victim entries
`define CVH_AXI_ID_RD       1'b0
`define CVH_AXI_ID_WR       1'b1

// ----------------------------------------------------------------------------
// Request opcodes (s_req_opcode)
// ----------------------------------------------------------------------------
`define CVH_REQ_OP_W        4
`define CVH_REQ_READ_SHARED 4'h0
`define CVH_REQ_READ_UNIQUE 4'h1
`define CVH_REQ_MAKE_UNIQUE 4'h2
`define CVH_REQ_WRITE_BACK  4'h3
`define CVH_REQ_EVICT       4'h4
`define CVH_REQ_ATOMIC      4'h5
`define CVH_REQ_IO_READ     4'h8
`define CVH_REQ_IO_WRITE    4'h9
// Tracker opcode of an I/O write with all 64 strobes set, never on s_req
`define CVH_REQ_IO_WRITE_FULL 4'hA

// ----------------------------------------------------------------------------
// Request classes
// ----------------------------------------------------------------------------
`define CVH_CLASS_W         2
`define CVH_CLASS_READ      2'd0
`define CVH_CLASS_WREVICT   2'd1
`define CVH_CLASS_ATOMIC    2'd2
`define CVH_CLASS_IO        2'd3
`define CVH_REQ_CLASSES     3

// ----------------------------------------------------------------------------
// Atomic operations (s_req_atop) and operand sizes
// ----------------------------------------------------------------------------
`define CVH_ATOP_W          3
`define CVH_ATOP_SWAP       3'd0
`define CVH_ATOP_ADD        3'd1
`define CVH_ATOP_SMIN       3'd2
`define CVH_ATOP_SMAX       3'd3
`define CVH_ATOP_UMIN       3'd4
`define CVH_ATOP_UMAX       3'd5
`define CVH_ATOP_CAS        3'd6
`define CVH_ATSIZE_32       1'b0
`define CVH_ATSIZE_64       1'b1

// ----------------------------------------------------------------------------
// Inbound response messages (s_rsp_opcode, two slots per transfer)
// ----------------------------------------------------------------------------
`define CVH_RSP_OP_W        2
`define CVH_RSP_COMP_ACK    2'd0
`define CVH_RSP_SNP_RESP    2'd1
`define CVH_RSP_SNP_FWDED   2'd2
`define CVH_RSP_SLOTS       2

// ----------------------------------------------------------------------------
// Inbound data messages (s_dat_opcode)
// ----------------------------------------------------------------------------
`define CVH_SDAT_OP_W       1
`define CVH_SDAT_WRITE_DATA 1'b0
`define CVH_SDAT_SNP_DATA   1'b1

// ----------------------------------------------------------------------------
// Snoops (m_snp_opcode)
// ----------------------------------------------------------------------------
`define CVH_SNP_OP_W        3
`define CVH_SNP_SHARED_FWD  3'd0
`define CVH_SNP_UNIQUE_FWD  3'd1
`define CVH_SNP_INVALIDATE  3'd2
`define CVH_SNP_UNIQUE      3'd3
`define CVH_SNP_COPY        3'd4
`define CVH_SNP_RECALL      3'd5
`define CVH_SNP_INV_SET     3'd6

// ----------------------------------------------------------------------------
// Outbound responses (m_rsp_opcode)
// ----------------------------------------------------------------------------
`define CVH_MRSP_OP_W       3
`define CVH_MRSP_GRANT      3'd0
`define CVH_MRSP_COMP_UPG   3'd1
`define CVH_MRSP_COMP       3'd2
`define CVH_MRSP_WDATA_GO   3'd3
`define CVH_MRSP_RETRY_ACK  3'd4
`define CVH_MRSP_PCRD_GRANT 3'd5

// ----------------------------------------------------------------------------
// Outbound data (m_dat_opcode) and granted states (m_dat_state)
// ----------------------------------------------------------------------------
`define CVH_MDAT_OP_W       1
`define CVH_MDAT_COMP_DATA  1'b0
`define CVH_MDAT_ATOMIC     1'b1
`define CVH_GSTATE_I        2'd0
`define CVH_GSTATE_S        2'd1
`define CVH_GSTATE_E        2'd2
`define CVH_GSTATE_M        2'd3

// ----------------------------------------------------------------------------
// Snoop-filter entry states
// ----------------------------------------------------------------------------
`define CVH_SF_I            2'd0
`define CVH_SF_S            2'd1
`define CVH_SF_O            2'd2
`define CVH_SF_U            2'd3

// ----------------------------------------------------------------------------
// Snoop-filter rows: 12 entries of tag, state, presence and forwarder, each
// with 8 check bits, in four banks with a write queue of three shared slots
// ----------------------------------------------------------------------------
`define CVH_SF_BANKS        4
`define CVH_SF_SLOTS        3
`define CVH_SF_ROW_W(sets)  (12 * (`CVH_LA_W - 3 - $clog2(sets) + `CVH_STATE_W + `CVH_CORES + `CVH_CORE_W + 8))
`define CVH_SF_ROW_ADDR_W(rows) (((rows) > 1) ? $clog2(rows) : 1)

// ----------------------------------------------------------------------------
// AXI4 encodings
// ----------------------------------------------------------------------------
`define CVH_AXI_ID_W        7
`define CVH_IO_ID_W         8
`define CVH_AXI_RESP_OKAY   2'b00
`define CVH_AXI_RESP_EXOKAY 2'b01
`define CVH_AXI_RESP_SLVERR 2'b10
`define CVH_AXI_RESP_DECERR 2'b11
`define CVH_AXI_BURST_FIXED 2'b00
`define CVH_AXI_BURST_INCR  2'b01
`define CVH_AXI_BURST_WRAP  2'b10
`define CVH_AXI_LINE_LEN    8'd1
`define CVH_AXI_LINE_SIZE   3'd5

// ----------------------------------------------------------------------------
// APB4
// ----------------------------------------------------------------------------
`define CVH_APB_ADDR_W      16
`define CVH_APB_DATA_W      32

// ----------------------------------------------------------------------------
// Data buffer row: 256 data bits, four 8-bit check fields, one poison bit.
// Each check field covers 64 data bits and the row's poison bit.
// ----------------------------------------------------------------------------
`define CVH_DB_WORD_W       64
`define CVH_DB_CHECK_W      8
`define CVH_DB_WORDS        4
`define CVH_DB_ROW_W        289
`define CVH_DB_POISON_BIT   288

// ----------------------------------------------------------------------------
// Ingress buffer depths, which are also the initial credits
// ----------------------------------------------------------------------------
`define CVH_CRD_READ        8
`define CVH_CRD_WREVICT     4
`define CVH_CRD_ATOMIC      2
`define CVH_CRD_RSP         4
`define CVH_CRD_DAT         4

// ----------------------------------------------------------------------------
// I/O line operations between the bridge and the slices
// ----------------------------------------------------------------------------
`define CVH_IO_TAG_W        6
`define CVH_LINE_W          512
`define CVH_LINE_STRB_W     64

// ----------------------------------------------------------------------------
// Error reports to the error unit, one slot per source. A report is built as
// {la, beat, way, htid_valid, htid, syndrome, unit, count, class, valid}.
// ----------------------------------------------------------------------------
`define CVH_ERR_REP_W           77
`define CVH_ERR_REP_VALID       0
`define CVH_ERR_REP_CLASS       4:1
`define CVH_ERR_REP_COUNT       8:5
`define CVH_ERR_REP_UNIT        12:9
`define CVH_ERR_REP_SYNDROME    20:13
`define CVH_ERR_REP_HTID        28:21
`define CVH_ERR_REP_HTID_VALID  29
`define CVH_ERR_REP_WAY         33:30
`define CVH_ERR_REP_BEAT        34
`define CVH_ERR_REP_LA          76:35
`define CVH_ERR_REP_COUNT_W     4
`define CVH_ERR_REP_CLASS_LSB   1
`define CVH_ERR_REP_COUNT_LSB   5
`define CVH_ERR_REP_LA_LSB      35

`define CVH_ERR_SLOTS           16
`define CVH_ERR_SLOT_SF_CORR    0
`define CVH_ERR_SLOT_SF_UNCORR  1
`define CVH_ERR_SLOT_SCR_CORR   2
`define CVH_ERR_SLOT_SCR_UNCORR 3
`define CVH_ERR_SLOT_LB_CORR    4
`define CVH_ERR_SLOT_LB_UNCORR  5
`define CVH_ERR_SLOT_VD_CORR    6
`define CVH_ERR_SLOT_VD_UNCORR  7
`define CVH_ERR_SLOT_MEM_READ   8
`define CVH_ERR_SLOT_MEM_WRITE  9
`define CVH_ERR_SLOT_TIMEOUT    10
`define CVH_ERR_SLOT_INGRESS    11
`define CVH_ERR_SLOT_RSP_SNOOP  12
`define CVH_ERR_SLOT_RSP_TRK    13
`define CVH_ERR_SLOT_DAT        14
`define CVH_ERR_SLOT_RSP_VIC    15

// ----------------------------------------------------------------------------
// Tracker minimums per class
// ----------------------------------------------------------------------------
`define CVH_TRK_MIN_WREVICT 4
`define CVH_TRK_MIN_ATOMIC  1
`define CVH_TRK_MIN_IO      2

`endif
