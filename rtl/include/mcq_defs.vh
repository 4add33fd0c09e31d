// Memmingen-CICQ shared definitions

`ifndef MCQ_DEFS_VH
`define MCQ_DEFS_VH

// Port count of the build, 32 unless the build defines it (4 for the small build)
`ifndef MCQ_NUM_PORTS
`define MCQ_NUM_PORTS           32
`endif

// Identification
`define MCQ_ID_VALUE            32'h4D43_5101
`define MCQ_VERSION             16'h0001

// Link word and SECDED lanes
`define MCQ_WORD_W              256
`define MCQ_WORD_BYTES          32
`define MCQ_LANE_W              64
`define MCQ_LANES               4
`define MCQ_CHECK_W             8
`define MCQ_LANE_CODE_W         72
`define MCQ_CODE_W              288

// Crosspoint data RAM word: code, then side bits
`define MCQ_SIDE_W              32
`define MCQ_RAM_W               320
`define MCQ_SIDE_STAMP_LSB      0
`define MCQ_SIDE_STAMP_W        16
`define MCQ_SIDE_ERROR          16
`define MCQ_SIDE_PARITY         17

// Crosspoint geometry
`define MCQ_XP_DEPTH            128
`define MCQ_XP_ADDR_W           7
`define MCQ_XP_USED_W           8

// Classes
`define MCQ_CLASSES             4
`define MCQ_CLASS_W             2
`define MCQ_MODE_W              2
`define MCQ_MODE_ONE            2'd0
`define MCQ_MODE_TWO            2'd1
`define MCQ_MODE_FOUR           2'd2

// Packet sizes
`define MCQ_MIN_BYTES           32
`define MCQ_MAX_BYTES           320
`define MCQ_MAX_WORDS           10
`define MCQ_WORDS_W             4
`define MCQ_UNITS_W             7
`define MCQ_LEN_W               16

// Fabric header in the first word
`define MCQ_HDR_MASK_LSB        0
`define MCQ_HDR_MASK_W          32
`define MCQ_HDR_LEN_LSB         32
`define MCQ_HDR_LEN_W           16
`define MCQ_HDR_CLASS_LSB       48
`define MCQ_HDR_CLASS_W         2
`define MCQ_HDR_RSVD_LSB        50
`define MCQ_HDR_RSVD_W          14
`define MCQ_HDR_CHECKED_W       64
`define MCQ_HDR_CRC_LSB         64
`define MCQ_HDR_CRC_W           16

// CRC-16, polynomial x^16 + x^12 + x^5 + 1, preset all ones, MSB first
`define MCQ_CRC_W               16
`define MCQ_CRC_POLY            16'h1021
`define MCQ_CRC_INIT            16'hFFFF

// Credit sideband word
`define MCQ_CREDIT_W            64
`define MCQ_COUNT_W             8
`define MCQ_CREDIT_COUNTS       4
`define MCQ_CREDIT_COUNT_LSB    0
`define MCQ_CREDIT_GROUP_LSB    32
`define MCQ_CREDIT_GROUP_W      5
`define MCQ_CREDIT_MODE_LSB     37
`define MCQ_CREDIT_EPOCH        39
`define MCQ_CREDIT_RSVD_LSB     40
`define MCQ_CREDIT_RSVD_W       8
`define MCQ_CREDIT_CHECKED_W    48
`define MCQ_CREDIT_CRC_LSB      48

// Descriptor: length in 4-byte units, error, discard mark, then SECDED check
`define MCQ_DESC_UNITS_LSB      0
`define MCQ_DESC_ERROR          7
`define MCQ_DESC_MARK           8
`define MCQ_DESC_DATA_W         9
`define MCQ_DESC_W              17

// Pipeline and FIFO sizes
`define MCQ_ROW_STAGES          4
`define MCQ_DEP_STAGES          4
`define MCQ_XP_RD_LAT           2
`define MCQ_TREE_STAGES         3
`define MCQ_IN_FIFO_DEPTH       16
`define MCQ_IN_FIFO_ADDR_W      4
`define MCQ_EG_FIFO_DEPTH       16
`define MCQ_EG_FIFO_ADDR_W      4
`define MCQ_EG_CREDIT_W         5
`define MCQ_CR_FIFO_DEPTH       8
`define MCQ_CR_FIFO_ADDR_W      3
`define MCQ_WIN_DEPTH           8
`define MCQ_WIN_ADDR_W          3
`define MCQ_WIN_CREDIT_W        4
`define MCQ_TAG_W               4
`define MCQ_STAMP_W             16

// Ingress FIFO entry kinds
`define MCQ_KIND_W              1
`define MCQ_KIND_WORD           1'b0
`define MCQ_KIND_TRUNCATE       1'b1

// Column command operations
`define MCQ_OP_READ             1'b0
`define MCQ_OP_DISCARD          1'b1

// APB
`define MCQ_APB_ADDR_W          12
`define MCQ_APB_DATA_W          32

// Register offsets
`define MCQ_REG_ID              12'h000
`define MCQ_REG_PARAM           12'h004
`define MCQ_REG_IN_ENABLE       12'h010
`define MCQ_REG_OUT_ENABLE      12'h014
`define MCQ_REG_HOL_TIMEOUT     12'h018
`define MCQ_REG_GLOBAL_COMMIT   12'h01C
`define MCQ_REG_INT_STATUS      12'h020
`define MCQ_REG_INT_ENABLE      12'h024
`define MCQ_REG_INT_SET         12'h028
`define MCQ_REG_ROW_COMMIT      12'h030
`define MCQ_REG_COL_COMMIT      12'h034
`define MCQ_REG_ROW_PENDING     12'h038
`define MCQ_REG_COL_PENDING     12'h03C
`define MCQ_REG_DRAIN_CTRL      12'h040
`define MCQ_REG_DRAIN_STATUS    12'h044
`define MCQ_REG_GLOBAL_PENDING  12'h048
`define MCQ_REG_COMMIT_ERROR    12'h04C
`define MCQ_REG_ROW_BASE        12'h100
`define MCQ_REG_ROW_STRIDE      8
`define MCQ_REG_ROW_MODE        12'h000
`define MCQ_REG_ROW_REGION      12'h004
`define MCQ_REG_COL_BASE        12'h200
`define MCQ_REG_COL_STRIDE      8
`define MCQ_REG_COL_MODE        12'h000
`define MCQ_REG_COL_QUANTA      12'h004
`define MCQ_REG_STAT_BASE       12'h400
`define MCQ_REG_STAT_STRIDE     32
`define MCQ_REG_STAT_IN_PKTS    12'h000
`define MCQ_REG_STAT_IN_DROPS   12'h004
`define MCQ_REG_STAT_IN_MARKED  12'h008
`define MCQ_REG_STAT_OUT_PKTS   12'h00C
`define MCQ_REG_STAT_OUT_WORDS  12'h010
`define MCQ_REG_STAT_OUT_DISC   12'h014
`define MCQ_REG_STAT_OUT_ERRORS 12'h018
`define MCQ_REG_STAT_MAX_RES    12'h01C
`define MCQ_REG_ECC_CORR        12'h800
`define MCQ_REG_ECC_UNCORR      12'h804
`define MCQ_REG_CREDIT_VIOL     12'h808
`define MCQ_REG_PROTO_ERRORS    12'h80C

// Register fields
`define MCQ_COL_MODE_CT         0
`define MCQ_COL_MODE_THR_LSB    4
`define MCQ_COL_MODE_THR_W      4
`define MCQ_ROW_REGION_SIZE_W   8
`define MCQ_QUANTUM_W           8
`define MCQ_TIMEOUT_W           16
`define MCQ_TIMEOUT_TICK        1024
`define MCQ_COMMIT_INDEX_W      5
`define MCQ_COMMIT_GO           31
`define MCQ_DRAIN_INDEX_W       5
`define MCQ_DRAIN_DISCARD       8
`define MCQ_DRAIN_RESUME        30
`define MCQ_DRAIN_GO            31

// Interrupt causes
`define MCQ_INT_W               8
`define MCQ_INT_PROTOCOL        0
`define MCQ_INT_CREDIT_VIOL     1
`define MCQ_INT_DESC_UNCORR     2
`define MCQ_INT_DATA_UNCORR     3
`define MCQ_INT_CORRECTED       4
`define MCQ_INT_DRAIN_DONE      5
`define MCQ_INT_TIMEOUT         6
`define MCQ_INT_LINK_LOSS       7

`endif
