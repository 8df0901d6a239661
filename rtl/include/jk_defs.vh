// =============================================================================
// jk_defs.vh
// Shared widths, encodings and register offsets
// =============================================================================

`ifndef JK_DEFS_VH
`define JK_DEFS_VH

// -----------------------------------------------------------------------------
// Global sizes
// -----------------------------------------------------------------------------
`define JK_ADDR_W              40
`define JK_AXI_DATA_W          256
`define JK_AXI_ID_W            4
`define JK_LINE_BYTES          64
`define JK_BEAT_BYTES          32
`define JK_RECORD_W            64
`define JK_CHANNEL_W           4
`define JK_ENGINE_W            3
`define JK_MAX_ENGINES         8
`define JK_MAX_CHANNELS        16
`define JK_PARTITIONS          5
`define JK_PARTITION_W         3
`define JK_ROW_W               7
`define JK_COLUMN_W            7
`define JK_MAX_ROWS            68
`define JK_MAX_HEIGHT          4320
`define JK_MAX_FRAME_WIDTH     8192
`define JK_CTU_SIZE            64
`define JK_CTU_COUNT_W         16
`define JK_BIN_CAP_W           20
`define JK_WEIGHT_W            8
// A frame of 68 x 128 CTUs, five partitions each at the 20-bit bin cap, is
// 4.56e10 bins. At one bin in every 2^32 cycles, the slowest pace that the
// largest WATCHDOG_LIMIT lets pass, eight engines held idle for it cost
// 1.57e21 engine-cycles, which stays above the floor of -2^71.
`define JK_DEFICIT_W           72
`define JK_QUANTUM_LOG2        9

// -----------------------------------------------------------------------------
// Rings and the admission's credit check
// -----------------------------------------------------------------------------
`define JK_RING_INDEX_W        16
`define JK_RING_SIZE_LOG2_W    5
`define JK_RING_POSITION_W     32
// Sizes of a frame's record regions and of its whole reservation
`define JK_REGION_BYTES_W      32
// A new head is held out of ready for this many cycles, one for each register
// stage of the output-ring credit check, so that no check begun on the old
// head can end with a verdict for the new one.
`define JK_CREDIT_STAGES       3

// -----------------------------------------------------------------------------
// Frame status codes
// -----------------------------------------------------------------------------
`define JK_STATUS_W            4
`define JK_STATUS_OK           4'd0
`define JK_STATUS_DESC         4'd1
`define JK_STATUS_HEADER       4'd2
`define JK_STATUS_WINDOW       4'd3
`define JK_STATUS_READ         4'd4
`define JK_STATUS_SYNTAX       4'd5
`define JK_STATUS_OVERRUN      4'd6
`define JK_STATUS_TERMINATE    4'd7
`define JK_STATUS_BINCAP       4'd8
`define JK_STATUS_BUDGET       4'd9
`define JK_STATUS_WRITE        4'd10
`define JK_STATUS_WATCHDOG     4'd11
`define JK_STATUS_RESTORE      4'd12

// Error partition field: 0 to 4 name a partition
`define JK_LOCATION_SLICE      3'd5
`define JK_LOCATION_FRAME      3'd6
`define JK_LOCATION_NONE       3'd7

// -----------------------------------------------------------------------------
// Frame header (byte offsets from the bitstream address)
// -----------------------------------------------------------------------------
`define JK_HEADER_MAGIC        32'h4243_4B4A
`define JK_HEADER_VERSION      8'd1
`define JK_HEADER_BYTES        64
`define JK_HEADER_MAGIC_OFFSET 0
`define JK_HEADER_FORMAT_OFFSET 4
`define JK_HEADER_SIZE_OFFSET  8
`define JK_HEADER_IMAGE_OFFSET 12
`define JK_HEADER_IMAGE_HI_OFFSET 16
`define JK_TABLE_OFFSET        64
`define JK_TABLE_ENTRY_BYTES   8

// -----------------------------------------------------------------------------
// Descriptor (32 bytes, eight little-endian words)
// -----------------------------------------------------------------------------
`define JK_DESC_BYTES          32
`define JK_DESC_BYTES_LOG2     5
`define JK_DESC_WORD_W         32
`define JK_DESC_WORD_ADDR_LO   0
`define JK_DESC_WORD_ADDR_HI   1
`define JK_DESC_WORD_LENGTH    2
`define JK_DESC_WORD_FORMAT    3
`define JK_DESC_WORD_BUDGET    4
`define JK_DESC_WORD_TAG       5
// Word fields
`define JK_DESC_ADDR_LO_LSB    0
`define JK_DESC_ADDR_LO_MSB    31
`define JK_DESC_ADDR_HI_LSB    0
`define JK_DESC_ADDR_HI_MSB    7
`define JK_DESC_LENGTH_LSB     0
`define JK_DESC_LENGTH_MSB     31
`define JK_DESC_SLICES_LSB     0
`define JK_DESC_SLICES_MSB     1
`define JK_DESC_ROWS_LSB       8
`define JK_DESC_ROWS_MSB       14
`define JK_DESC_BUDGET_LSB     0
`define JK_DESC_BUDGET_MSB     31
`define JK_DESC_TAG_LSB        0
`define JK_DESC_TAG_MSB        31
// Field widths
`define JK_DESC_LENGTH_W       32
`define JK_DESC_BUDGET_W       32
`define JK_DESC_TAG_W          32

// -----------------------------------------------------------------------------
// Completion entry (64 bytes, sixteen little-endian words)
// -----------------------------------------------------------------------------
`define JK_COMPLETION_BYTES    64
`define JK_COMPLETION_WORD_TAG 0
`define JK_COMPLETION_WORD_STATUS 1
`define JK_COMPLETION_WORD_INDEX 2
`define JK_COMPLETION_WORD_BYTES 4
`define JK_COMPLETION_WORD_CTUS 12
// Completion entries written and not yet answered
`define JK_COMPLETION_OUTSTANDING 8
// Status word fields
`define JK_ENTRY_STATUS_LSB    0
`define JK_ENTRY_STATUS_MSB    3
`define JK_ENTRY_PARTITION_LSB 4
`define JK_ENTRY_PARTITION_MSB 6
`define JK_ENTRY_ROW_LSB       8
`define JK_ENTRY_ROW_MSB       14
`define JK_ENTRY_COLUMN_LSB    16
`define JK_ENTRY_COLUMN_MSB    22
`define JK_ENTRY_SLICES_LSB    24
`define JK_ENTRY_SLICES_MSB    25
`define JK_ENTRY_SLICE_LSB     27
`define JK_ENTRY_SLICE_MSB     29

// -----------------------------------------------------------------------------
// Records (64-bit words, type in the top nibble)
// -----------------------------------------------------------------------------
`define JK_RECORD_TYPE_MSB     63
`define JK_RECORD_TYPE_LSB     60
`define JK_RECORD_CTU          4'd1
`define JK_RECORD_CU           4'd2
`define JK_RECORD_TU           4'd3
`define JK_RECORD_RUN_LEVEL    4'd4

// CTU record
`define JK_CTU_ROW_MSB         59
`define JK_CTU_ROW_LSB         53
`define JK_CTU_COLUMN_MSB      52
`define JK_CTU_COLUMN_LSB      46

// CU record
`define JK_CU_X_MSB            59
`define JK_CU_X_LSB            57
`define JK_CU_Y_MSB            56
`define JK_CU_Y_LSB            54
`define JK_CU_SIZE_MSB         53
`define JK_CU_SIZE_LSB         52
`define JK_CU_SKIP             51
`define JK_CU_INTRA            50
`define JK_CU_MERGE            49
`define JK_CU_MERGE_INDEX_MSB  48
`define JK_CU_MERGE_INDEX_LSB  46
`define JK_CU_MVP              45
`define JK_CU_MVD_X_MSB        44
`define JK_CU_MVD_X_LSB        29
`define JK_CU_MVD_Y_MSB        28
`define JK_CU_MVD_Y_LSB        13
`define JK_CU_MPM              12
`define JK_CU_MPM_INDEX_MSB    11
`define JK_CU_MPM_INDEX_LSB    10
`define JK_CU_REM_MODE_MSB     9
`define JK_CU_REM_MODE_LSB     5
`define JK_CU_CHROMA_MODE_MSB  4
`define JK_CU_CHROMA_MODE_LSB  2

// TU record
`define JK_TU_COMPONENT_MSB    59
`define JK_TU_COMPONENT_LSB    58
`define JK_TU_SIZE_MSB         57
`define JK_TU_SIZE_LSB         56
`define JK_TU_X_MSB            55
`define JK_TU_X_LSB            52
`define JK_TU_Y_MSB            51
`define JK_TU_Y_LSB            48
`define JK_TU_LAST_X_MSB       47
`define JK_TU_LAST_X_LSB       43
`define JK_TU_LAST_Y_MSB       42
`define JK_TU_LAST_Y_LSB       38

// Run-level record
`define JK_RL_POSITION_MSB     58
`define JK_RL_POSITION_LSB     49
`define JK_RL_RUN_MSB          48
`define JK_RL_RUN_LSB          39
`define JK_RL_LEVEL_MSB        38
`define JK_RL_LEVEL_LSB        23

// Components
`define JK_COMPONENT_LUMA      2'd0
`define JK_COMPONENT_CB        2'd1
`define JK_COMPONENT_CR        2'd2

// -----------------------------------------------------------------------------
// Records and tokens between partitions
// -----------------------------------------------------------------------------
// CU descriptor, partition 0 to partitions 1 and 2
`define JK_CU_DESC_W           11
`define JK_CU_DESC_X_MSB       2
`define JK_CU_DESC_X_LSB       0
`define JK_CU_DESC_Y_MSB       5
`define JK_CU_DESC_Y_LSB       3
`define JK_CU_DESC_SIZE_MSB    7
`define JK_CU_DESC_SIZE_LSB    6
`define JK_CU_DESC_SKIP        8
`define JK_CU_DESC_INTRA       9
`define JK_CU_DESC_LAST        10

// Chain token, partition 2 to 3 and 3 to 4: kind in the top two bits
`define JK_TOKEN_W             66
`define JK_TOKEN_KIND_MSB      65
`define JK_TOKEN_KIND_LSB      64
`define JK_TOKEN_TU            2'd0
`define JK_TOKEN_CTU_END       2'd1
`define JK_TOKEN_GROUP         2'd2
// Group token payload (partition 3 to 4)
`define JK_GROUP_MAP_MSB       15
`define JK_GROUP_MAP_LSB       0
`define JK_GROUP_INDEX_MSB     21
`define JK_GROUP_INDEX_LSB     16

// Neighbor property of one 8x8 column
`define JK_NEIGHBOR_W          8
`define JK_NEIGHBOR_DEPTH_MSB  1
`define JK_NEIGHBOR_DEPTH_LSB  0
`define JK_NEIGHBOR_SKIP       2
`define JK_NEIGHBOR_INTRA      3

// -----------------------------------------------------------------------------
// Arithmetic decoder requests
// -----------------------------------------------------------------------------
`define JK_BIN_KIND_W          2
`define JK_BIN_CONTEXT         2'd0
`define JK_BIN_BYPASS          2'd1
`define JK_BIN_TERMINATE       2'd2
`define JK_BIN_INIT            2'd3
`define JK_CONTEXT_INDEX_W     7
`define JK_CONTEXT_STATE_W     64
`define JK_BANK_DEPTH          128
`define JK_WINDOW_BITS         32

// Context image: 256 words of 32 bits, partition p starts at word base p
`define JK_IMAGE_WORDS         256
`define JK_IMAGE_BYTES         1024
`define JK_IMAGE_BASE_0        0
`define JK_IMAGE_BASE_1        16
`define JK_IMAGE_BASE_2        32
`define JK_IMAGE_BASE_3        96
`define JK_IMAGE_BASE_4        192
`define JK_CONTEXTS_0          15
`define JK_CONTEXTS_1          7
`define JK_CONTEXTS_2          64
`define JK_CONTEXTS_3          94
`define JK_CONTEXTS_4          15
// Image word fields
`define JK_IMAGE_ESTIMATE_MSB  14
`define JK_IMAGE_ESTIMATE_LSB  0
`define JK_IMAGE_SHIFT0_MSB    19
`define JK_IMAGE_SHIFT0_LSB    16
`define JK_IMAGE_SHIFT1_MSB    23
`define JK_IMAGE_SHIFT1_LSB    20
// Image writes of the staging unit: estimate and both shifts of a word, one
// lane per bank and two more for the odd halves of partitions 3 and 2
`define JK_IMAGE_FIELD_W       23
`define JK_IMAGE_LANES         7
`define JK_IMAGE_FIELDS_W      (`JK_IMAGE_LANES * `JK_IMAGE_FIELD_W)

// -----------------------------------------------------------------------------
// Memory interface requesters
// -----------------------------------------------------------------------------
`define JK_READ_KIND_W         3
`define JK_READ_DESCRIPTOR     3'd0
`define JK_READ_HEADER         3'd1
`define JK_READ_CONTEXT        3'd2
`define JK_READ_STREAM_0       3'd3
`define JK_READ_SLOTS          32
`define JK_READ_SLOTS_CONTEXT  16

// -----------------------------------------------------------------------------
// Register map: global page, then one page per channel
// -----------------------------------------------------------------------------
`define JK_REG_ADDR_W          12
`define JK_REG_ID              12'h000
`define JK_REG_VERSION         12'h004
`define JK_REG_PARAMS          12'h008
`define JK_REG_CONTROL         12'h00C
`define JK_REG_IRQ_STATUS      12'h010
`define JK_REG_IRQ_ENABLE      12'h014
`define JK_REG_WATCHDOG_LIMIT  12'h018
`define JK_REG_ENGINE_BUSY     12'h01C
`define JK_REG_PREEMPT_THRESHOLD 12'h020
`define JK_REG_ID_VALUE        32'h4A4B_4342
`define JK_REG_VERSION_VALUE   32'h0001_0000
`define JK_REG_WATCHDOG_RESET  32'h0001_0000
`define JK_REG_THRESHOLD_RESET 32'h0010_0000

`define JK_CHANNEL_PAGE_BASE   12'h100
`define JK_CHANNEL_PAGE_BYTES  12'h080
`define JK_CH_CONTROL          7'h00
`define JK_CH_STATUS           7'h04
`define JK_CH_WEIGHT           7'h08
`define JK_CH_BIN_CAP          7'h0C
`define JK_CH_WINDOW_BASE      7'h10
`define JK_CH_WINDOW_LIMIT     7'h14
`define JK_CH_DESC_BASE_LO     7'h18
`define JK_CH_DESC_BASE_HI     7'h1C
`define JK_CH_DESC_SIZE        7'h20
`define JK_CH_DESC_PRODUCER    7'h24
`define JK_CH_DESC_CONSUMER    7'h28
`define JK_CH_OUT_BASE_LO      7'h2C
`define JK_CH_OUT_BASE_HI      7'h30
`define JK_CH_OUT_SIZE         7'h34
`define JK_CH_OUT_CONSUMER     7'h38
`define JK_CH_OUT_PRODUCER     7'h3C
`define JK_CH_FRAMES_LO        7'h40
`define JK_CH_FRAMES_HI        7'h44
`define JK_CH_FAILED_LO        7'h48
`define JK_CH_FAILED_HI        7'h4C
`define JK_CH_BINS_LO          7'h50
`define JK_CH_BINS_HI          7'h54
`define JK_CH_CYCLES_LO        7'h58
`define JK_CH_CYCLES_HI        7'h5C
`define JK_CH_LAST_TAG         7'h60
`define JK_CH_LAST_STATUS      7'h64
`define JK_CH_SAVE_BASE        7'h68
`define JK_CH_SUSPENDS         7'h6C

// Channel CONTROL bits
`define JK_CONTROL_ENABLE      0
`define JK_CONTROL_PREEMPT     1

// -----------------------------------------------------------------------------
// Save area of a suspended frame, from SAVE_BASE x 4096
// -----------------------------------------------------------------------------
`define JK_SAVE_GRANULES       3
`define JK_SAVE_CONTEXT_BYTES  1024
`define JK_SAVE_STATE_OFFSET   8192
`define JK_SAVE_STATE_BYTES    64
`define JK_SAVE_LINE_OFFSET    8704

`endif
