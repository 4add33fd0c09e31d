// Memmingen-CICQ shared definitions

`ifndef MCQ_DEFS_VH
`define MCQ_DEFS_VH

// Port count of the build, 32 unless the build defines it (4 for the small build)
`ifndef MCQ_NUM_PORTS
`define MCQ_NUM_PORTS                   32
`endif

// Identification
`define MCQ_ID_VALUE                    32'h4D43_5101
`define MCQ_VERSION                     16'h0001

// Link word and SECDED lanes
`define MCQ_WORD_W                      256
`define MCQ_WORD_BYTES                  32
`define MCQ_LANE_W                      64
`define MCQ_LANES                       4
`define MCQ_CHECK_W                     8
`define MCQ_LANE_CODE_W                 72
`define MCQ_CODE_W                      288

// Crosspoint data RAM word: code, then side bits
`define MCQ_SIDE_W                      32
`define MCQ_RAM_W                       320
`define MCQ_SIDE_STAMP_LSB              0
`define MCQ_SIDE_STAMP_W                24
`define MCQ_SIDE_ERROR                  24
`define MCQ_SIDE_PARITY                 26
`define MCQ_SIDE_STAMPED                25
`define MCQ_SIDE_AGED                   27
`define MCQ_SIDE_CONGESTED              28

// Crosspoint geometry
`define MCQ_XP_DEPTH                    128
`define MCQ_XP_ADDR_W                   7
`define MCQ_XP_USED_W                   8

// Classes
`define MCQ_CLASSES                     4
`define MCQ_CLASS_W                     2
`define MCQ_MODE_W                      2
`define MCQ_MODE_ONE                    2'd0
`define MCQ_MODE_TWO                    2'd1
`define MCQ_MODE_FOUR                   2'd2

// Packet sizes
`define MCQ_MIN_BYTES                   32
`define MCQ_MAX_BYTES                   320
`define MCQ_MAX_WORDS                   10
`define MCQ_WORDS_W                     4
`define MCQ_UNITS_W                     7
`define MCQ_LEN_W                       16

// Fabric header in the first word
`define MCQ_HDR_MASK_LSB                0
`define MCQ_HDR_MASK_W                  32
`define MCQ_HDR_LEN_LSB                 32
`define MCQ_HDR_LEN_W                   16
`define MCQ_HDR_CLASS_LSB               48
`define MCQ_HDR_CLASS_W                 2
`define MCQ_HDR_PLANE_LSB               50
`define MCQ_HDR_PLANE_W                 2
`define MCQ_HDR_SEQ_LSB                 52
`define MCQ_HDR_SEQ_W                   12
`define MCQ_HDR_CHECKED_W               64
`define MCQ_HDR_CRC_LSB                 64
`define MCQ_HDR_CRC_W                   16
`define MCQ_HDR_SOURCE_LSB              80
`define MCQ_HDR_SOURCE_W                5
`define MCQ_HDR_MARK_BIT                85
`define MCQ_HDR_RES_LSB                 88
`define MCQ_HDR_RES_W                   16
`define MCQ_HDR_W                       128

// CRC-16, polynomial x^16 + x^12 + x^5 + 1, preset all ones, MSB first
`define MCQ_CRC_W                       16
`define MCQ_CRC_POLY                    16'h1021
`define MCQ_CRC_INIT                    16'hFFFF

// Credit sideband word
`define MCQ_CREDIT_W                    64
`define MCQ_COUNT_W                     8
`define MCQ_CREDIT_COUNTS               4
`define MCQ_CREDIT_COUNT_LSB            0
`define MCQ_CREDIT_GROUP_LSB            32
`define MCQ_CREDIT_GROUP_W              5
`define MCQ_CREDIT_MODE_LSB             37
`define MCQ_CREDIT_EPOCH                39
`define MCQ_CREDIT_RSVD_LSB             40
`define MCQ_CREDIT_RSVD_W               8
`define MCQ_CREDIT_CHECKED_W            48
`define MCQ_CREDIT_CRC_LSB              48

// Descriptor: length in 4-byte units, error, discard mark, then SECDED check
`define MCQ_DESC_UNITS_LSB              0
`define MCQ_DESC_ERROR                  7
`define MCQ_DESC_MARK                   8
`define MCQ_DESC_DATA_W                 9
`define MCQ_DESC_W                      17

// Pipeline and FIFO sizes
`define MCQ_ROW_STAGES                  4
`define MCQ_DEP_STAGES                  4
`define MCQ_XP_RD_LAT                   2
`define MCQ_TREE_STAGES                 3
`define MCQ_IN_FIFO_DEPTH               16
`define MCQ_IN_FIFO_ADDR_W              4
`define MCQ_EG_FIFO_DEPTH               16
`define MCQ_EG_FIFO_ADDR_W              4
`define MCQ_EG_CREDIT_W                 5
`define MCQ_CR_FIFO_DEPTH               8
`define MCQ_CR_FIFO_ADDR_W              3
`define MCQ_WIN_DEPTH                   8
`define MCQ_WIN_ADDR_W                  3
`define MCQ_WIN_CREDIT_W                4
`define MCQ_TAG_W                       4
`define MCQ_STAMP_W                     16
`define MCQ_TIME_W                      24
`define MCQ_AGE_BIT                     22
`define MCQ_RES_SATURATED               16'hFFFF

// Ingress FIFO entry kinds
`define MCQ_KIND_W                      1
`define MCQ_KIND_WORD                   1'b0
`define MCQ_KIND_TRUNCATE               1'b1

// Data bit set in the first truncate marker of a link reset
`define MCQ_MARKER_FIRST                0

// Column command operations
`define MCQ_OP_READ                     1'b0
`define MCQ_OP_DISCARD                  1'b1

// APB
`define MCQ_APB_ADDR_W                  16
`define MCQ_APB_DATA_W                  32

// Register offsets
`define MCQ_REG_ID                      16'h0000
`define MCQ_REG_PARAM                   16'h0004
`define MCQ_REG_IN_ENABLE               16'h0010
`define MCQ_REG_OUT_ENABLE              16'h0014
`define MCQ_REG_HOL_TIMEOUT             16'h0018
`define MCQ_REG_GLOBAL_COMMIT           16'h001C
`define MCQ_REG_INT_STATUS              16'h0020
`define MCQ_REG_INT_ENABLE              16'h0024
`define MCQ_REG_INT_SET                 16'h0028
`define MCQ_REG_ROW_COMMIT              16'h0030
`define MCQ_REG_COL_COMMIT              16'h0034
`define MCQ_REG_ROW_PENDING             16'h0038
`define MCQ_REG_COL_PENDING             16'h003C
`define MCQ_REG_DRAIN_CTRL              16'h0040
`define MCQ_REG_DRAIN_STATUS            16'h0044
`define MCQ_REG_GLOBAL_PENDING          16'h0048
`define MCQ_REG_COMMIT_ERROR            16'h004C
`define MCQ_REG_ROW_EPOCH               16'h0054
`define MCQ_REG_ROW_BASE                16'h0100
`define MCQ_REG_ROW_STRIDE              8
`define MCQ_REG_ROW_MODE                16'h0000
`define MCQ_REG_ROW_REGION              16'h0004
`define MCQ_REG_COL_BASE                16'h0200
`define MCQ_REG_COL_STRIDE              8
`define MCQ_REG_COL_MODE                16'h0000
`define MCQ_REG_COL_QUANTA              16'h0004
`define MCQ_REG_ECC_INJECT              16'h0050
`define MCQ_REG_ECC_CORR                16'h0800
`define MCQ_REG_ECC_UNCORR              16'h0804
`define MCQ_REG_CREDIT_VIOL             16'h0808
`define MCQ_REG_PROTO_ERRORS            16'h080C
`define MCQ_REG_STAT_BASE               16'h1000
`define MCQ_REG_STAT_STRIDE             256
`define MCQ_REG_STAT_CLASS_STRIDE       32
`define MCQ_REG_STAT_IN_PKTS            16'h0000
`define MCQ_REG_STAT_IN_BYTES_LO        16'h0004
`define MCQ_REG_STAT_IN_BYTES_HI        16'h0008
`define MCQ_REG_STAT_OUT_PKTS           16'h000C
`define MCQ_REG_STAT_OUT_BYTES_LO       16'h0010
`define MCQ_REG_STAT_OUT_BYTES_HI       16'h0014
`define MCQ_REG_STAT_IN_PROTO           16'h0080
`define MCQ_REG_STAT_IN_DISABLED        16'h0084
`define MCQ_REG_STAT_IN_MARKED          16'h0088
`define MCQ_REG_STAT_IN_CREDIT_VIOL     16'h008C
`define MCQ_REG_STAT_IN_LINK_LOSS       16'h0090
`define MCQ_REG_STAT_IN_LENGTH          16'h0094
`define MCQ_REG_STAT_OUT_DISC_MARKED    16'h0098
`define MCQ_REG_STAT_OUT_DISC_ERRORED   16'h009C
`define MCQ_REG_STAT_OUT_DISC_TIMEOUT   16'h00A0
`define MCQ_REG_STAT_OUT_DISC_DISABLED  16'h00A4
`define MCQ_REG_STAT_OUT_DISC_DRAIN     16'h00A8
`define MCQ_REG_STAT_OUT_POISONED       16'h00AC
`define MCQ_REG_STAT_MAX_RES            16'h00B0
`define MCQ_REG_STAT_ECC_DATA_CORR      16'h00B4
`define MCQ_REG_STAT_ECC_DATA_UNCORR    16'h00B8
`define MCQ_REG_STAT_ECC_DESC_CORR      16'h00BC
`define MCQ_REG_STAT_ECC_DESC_UNCORR    16'h00C0
`define MCQ_REG_STAT_IN_PLANE           16'h00C4
`define MCQ_REG_STAT_OUT_CONGESTED      16'h00C8
`define MCQ_REG_STAT_LAST               16'h00C8

// Statistics counter widths
`define MCQ_STAT_W                      32
`define MCQ_BYTES_W                     48

// Discard reasons, lowest code first when several apply
`define MCQ_DISC_W                      3
`define MCQ_DISC_MARKED                 3'd0
`define MCQ_DISC_ERRORED                3'd1
`define MCQ_DISC_DISABLED               3'd2
`define MCQ_DISC_DRAIN                  3'd3
`define MCQ_DISC_TIMEOUT                3'd4

// Register fields
`define MCQ_COL_MODE_CT                 0
`define MCQ_COL_MODE_THR_LSB            4
`define MCQ_COL_MODE_THR_W              4
`define MCQ_ROW_REGION_SIZE_W           8
`define MCQ_QUANTUM_W                   8
`define MCQ_TIMEOUT_W                   16
`define MCQ_TIMEOUT_TICK                1024
`define MCQ_TICK_W                      10
`define MCQ_MIN_REGION                  10
`define MCQ_COMMIT_INDEX_W              5
`define MCQ_COMMIT_GO                   31
`define MCQ_DRAIN_INDEX_W               5
`define MCQ_DRAIN_DISCARD               8
`define MCQ_DRAIN_RESUME                30
`define MCQ_DRAIN_GO                    31
`define MCQ_DRAIN_CONFIRM               32
`define MCQ_DRAIN_CONFIRM_W             6
`define MCQ_INJECT_ROW_LSB              0
`define MCQ_INJECT_COL_LSB              8
`define MCQ_INJECT_INDEX_W              5
`define MCQ_INJECT_TARGET_LSB           16
`define MCQ_INJECT_TARGET_W             2
`define MCQ_INJECT_DATA                 2'd0
`define MCQ_INJECT_SIDE                 2'd1
`define MCQ_INJECT_DESC                 2'd2
`define MCQ_INJECT_LANE_LSB             20
`define MCQ_INJECT_LANE_W               2
`define MCQ_INJECT_DOUBLE               24
`define MCQ_INJECT_ARM                  31

// Port ganging registers and fields
`define MCQ_GANG_LANES                  4
`define MCQ_REG_GANG                    16'h0058
`define MCQ_REG_GANG_STATUS             16'h005C
`define MCQ_GANG_STATUS_ACTIVE_LSB      0
`define MCQ_GANG_STATUS_PENDING_LSB     8
`define MCQ_GANG_STATUS_FIELD_W         8
`define MCQ_GLOBAL_PENDING_GANG         1
`define MCQ_GANG_CONFIRM                32
`define MCQ_GANG_CONFIRM_W              6

// Plane and stamp registers and fields
`define MCQ_REG_PLANE_ID                16'h0060
`define MCQ_REG_STAMP_CTRL              16'h0064
`define MCQ_PLANE_ID_LSB                0
`define MCQ_PLANE_ID_W                  2
`define MCQ_PLANE_CHECK                 8
`define MCQ_STAMP_SOURCE                0
`define MCQ_STAMP_RESIDENCE             1

// Congestion marking register and fields
`define MCQ_REG_COL_MARK_BASE           16'h0300
`define MCQ_REG_COL_MARK_STRIDE         16'h0004
`define MCQ_MARK_THR_W                  5
`define MCQ_MARK_THR_STRIDE             8
`define MCQ_MARK_THRS_W                 20
`define MCQ_MARK_ENABLE                 31

// Interrupt causes
`define MCQ_INT_W                       8
`define MCQ_INT_PROTOCOL                0
`define MCQ_INT_CREDIT_VIOL             1
`define MCQ_INT_DESC_UNCORR             2
`define MCQ_INT_DATA_UNCORR             3
`define MCQ_INT_CORRECTED               4
`define MCQ_INT_DRAIN_DONE              5
`define MCQ_INT_TIMEOUT                 6
`define MCQ_INT_LINK_LOSS               7

`endif
