package mbst_pkg;

  // build sizes
  localparam int NUM_PARTITIONS = 16;
  localparam int NUM_CHAINS = 128;
  localparam int MAX_CHAIN_LENGTH = 512;
  localparam int NUM_GROUPS = 16;
  localparam int GROUP_MACROS = 16;
  localparam int NUM_MACROS = NUM_GROUPS * GROUP_MACROS;
  localparam int NUM_ENGINES = 8;
  localparam int MEM_ADDR_WIDTH = 12;
  localparam int MEM_DATA_WIDTH = 144;

  localparam int PART_W = $clog2(NUM_PARTITIONS);
  localparam int MACRO_W = $clog2(GROUP_MACROS);
  localparam int MACRO_ID_W = $clog2(NUM_MACROS);
  localparam int ENGINE_W = $clog2(NUM_ENGINES);
  localparam int CHAIN_W = $clog2(NUM_CHAINS);
  localparam int BIT_W = 8;
  localparam int BIT_COUNT_W = 8;

  // execution slots
  localparam int SLOT_LBIST_BASE = 0;
  localparam int SLOT_ENGINE_BASE = NUM_PARTITIONS;
  localparam int SLOT_OSC = NUM_PARTITIONS + NUM_ENGINES;
  localparam int NUM_SLOTS = SLOT_OSC + 1;
  localparam int SLOT_W = $clog2(NUM_SLOTS);

  // schedule and queues
  localparam int MAX_ENTRIES = 128;
  localparam int ENTRY_W = $clog2(MAX_ENTRIES);
  localparam int MAX_OFFLINE_TESTS = 64;
  localparam int RQ_DEPTH = 64;
  localparam int RQ_LEVEL_W = $clog2(RQ_DEPTH) + 1;
  localparam int SIG_DEPTH = 256;
  localparam int SIG_ADDR_W = $clog2(SIG_DEPTH);
  localparam int UCODE_DEPTH = 32;
  localparam int UCODE_ADDR_W = $clog2(UCODE_DEPTH);
  localparam int RANGE_ENTRIES = 16;
  localparam int RANGE_IDX_W = $clog2(RANGE_ENTRIES);
  localparam int TRIM_TABLE_ENTRIES = 32;
  localparam int SEED_DEPTH = 512;
  localparam int SEED_ADDR_W = $clog2(SEED_DEPTH);
  localparam int SEED_COUNT_W = SEED_ADDR_W + 1;
  localparam int SEED_PERIOD_LOG_W = 4;
  localparam int MAX_SEED_PERIOD_LOG = 8;
  localparam int SEEDS_PER_BLOCK = 3;
  localparam int SEED_BLOCKS = (SEED_DEPTH + SEEDS_PER_BLOCK - 1) / SEEDS_PER_BLOCK;
  localparam int SEED_BLOCK_W = $clog2(SEED_BLOCKS);
  localparam int MIN_SEED_SHIFTS = 8;

  // field widths
  localparam int WEIGHT_W = 8;
  localparam int BUDGET_W = 12;
  localparam int WDOG_W = 16;
  localparam int WDOG_UNIT_CYCLES = 1024;
  localparam int PATTERN_W = 24;
  localparam int MAX_PATTERNS = 1 << 20;
  localparam int CHAIN_LEN_W = 10;
  localparam int INTERVAL_LOG_W = 5;
  localparam int MAX_INTERVAL_LOG = 20;
  localparam int MIN_INTERVAL_SHIFTS = 8;
  localparam int MISR_W = 64;
  localparam int PRPG_W = 64;
  localparam int COMPACT_W = 64;
  localparam int COUNT_W = 20;
  localparam int WINDOW_W = 17;
  localparam int MIN_WINDOW = 256;
  localparam int MAX_WINDOW = 65536;
  localparam int COARSE_W = 5;
  localparam int FINE_W = 7;
  localparam int TEMP_W = 4;
  localparam int CRC_W = 32;
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 64;
  localparam int AXI_ID_W = 4;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int SPARE_ROWS = 2;
  localparam int SPARE_COLUMNS = 4;
  localparam int CAM_ENTRIES = 8;
  localparam int FAIL_QUEUE_DEPTH = 12;
  localparam int CAPTURE_TIMEOUT_CYCLES = 4096;
  localparam int CAPTURE_ENTRIES = 8;
  localparam int CAPTURE_IDX_W = $clog2(CAPTURE_ENTRIES);
  localparam int MAX_CAPTURE_USED = 4;
  localparam int PULSE_MASK_W = 4;
  localparam int LOCK_STABLE_CYCLES = 1024;

  // flash image
  localparam int RECORD_BYTES = 32;
  localparam int RECORD_BEATS = RECORD_BYTES / (AXI_DATA_W / 8);
  localparam int PAYLOAD_W = 192;
  localparam logic [31:0] FLASH_MAGIC = 32'h4D42_5354;

  // key
  localparam logic [31:0] KEY_FIRST = 32'h4D42_5354;
  localparam logic [31:0] KEY_SECOND = 32'hB2BD_ACAB;

  // test kinds
  typedef enum logic [1:0] {
    KIND_LBIST = 2'd0,
    KIND_MBIST = 2'd1,
    KIND_TRIM  = 2'd2,
    KIND_TRACE = 2'd3
  } test_kind_e;

  typedef enum logic [1:0] {
    BG_SOLID         = 2'd0,
    BG_CHECKERBOARD  = 2'd1,
    BG_ROW_STRIPE    = 2'd2,
    BG_COLUMN_STRIPE = 2'd3
  } background_e;

  // macro classes, two bits per position of every group
  typedef enum logic [1:0] {
    MACRO_SRAM    = 2'd0,
    MACRO_REGFILE = 2'd1,
    MACRO_TCAM    = 2'd2
  } macro_class_e;

  localparam int MACRO_CLASS_W = 2 * NUM_MACROS;

  // register files at positions 12 and 13, TCAMs at 14 and 15
  localparam logic [MACRO_CLASS_W-1:0] MACRO_CLASS_DEFAULT = {NUM_GROUPS{32'hA500_0000}};

  typedef enum logic [1:0] {
    POLICY_NONE    = 2'd0,
    POLICY_ALWAYS  = 2'd1,
    POLICY_ON_FAIL = 2'd2
  } reset_policy_e;

  typedef enum logic [1:0] {
    CLASS_NONE          = 2'd0,
    CLASS_RECOVERABLE   = 2'd1,
    CLASS_UNRECOVERABLE = 2'd2
  } fault_class_e;

  // result record
  typedef enum logic [2:0] {
    STATUS_PASS    = 3'd0,
    STATUS_RETRIED = 3'd1,
    STATUS_FAIL    = 3'd2,
    STATUS_TIMEOUT = 3'd3,
    STATUS_SKIPPED = 3'd4
  } result_status_e;

  typedef enum logic [4:0] {
    CAUSE_NONE             = 5'd0,
    CAUSE_MISMATCH         = 5'd1,
    CAUSE_WATCHDOG         = 5'd2,
    CAUSE_LOCK_LOSS        = 5'd3,
    CAUSE_LOCK_TIMEOUT     = 5'd4,
    CAUSE_QUIESCE_TIMEOUT  = 5'd5,
    CAUSE_QUIESCE_LOSS     = 5'd6,
    CAUSE_TARGET_TIMED_OUT = 5'd7,
    CAUSE_OVER_BUDGET      = 5'd8,
    CAUSE_UNREPAIRABLE     = 5'd9,
    CAUSE_TOLERANCE        = 5'd10,
    CAUSE_INVALID_WINDOW   = 5'd11,
    CAUSE_LIMIT            = 5'd12,
    CAUSE_CLKSEL_TIMEOUT   = 5'd13,
    CAUSE_CAPTURE_TIMEOUT  = 5'd14,
    CAUSE_CAPTURE_STUCK    = 5'd15,
    CAUSE_CLASS_ELEMENT    = 5'd16
  } cause_e;

  typedef enum logic [1:0] {
    REPAIR_NONE         = 2'd0,
    REPAIR_REPAIRED     = 2'd1,
    REPAIR_UNREPAIRABLE = 2'd2,
    REPAIR_DISABLED     = 2'd3
  } repair_outcome_e;

  // scan dumps
  typedef enum logic [2:0] {
    DUMP_NONE       = 3'd0,
    DUMP_COMPLETE   = 3'd1,
    DUMP_TRUNCATED  = 3'd2,
    DUMP_BUSY       = 3'd3,
    DUMP_BUS_ERROR  = 3'd4,
    DUMP_INCOMPLETE = 3'd5,
    DUMP_HUNG       = 3'd6,
    DUMP_OPEN       = 3'd7
  } dump_status_e;

  localparam int DUMP_SEQ_W = 8;
  localparam int DUMP_RECORD_SEQ_W = 5;

  typedef struct packed {
    logic [DUMP_RECORD_SEQ_W-1:0] seq;
    dump_status_e status;
  } dump_result_t;

  typedef struct packed {
    dump_result_t dump;
    logic [PATTERN_W-1:0] interval;
    logic [MISR_W-1:0] misr;
  } lbist_detail_t;

  // failure detail of a read, or the returned result of a search
  typedef struct packed {
    logic [BIT_COUNT_W-1:0] fail_bits;
    logic [BIT_W-1:0] low_bit;
  } read_fail_t;

  typedef struct packed {
    logic [1:0] reserved;
    logic [MEM_ADDR_WIDTH-1:0] index;
    logic multi_hit;
    logic hit;
  } search_result_t;

  typedef union packed {
    read_fail_t read;
    search_result_t search;
  } fail_detail_t;

  typedef struct packed {
    logic [59:0] reserved;
    logic search;
    logic cam_overflow;
    repair_outcome_e repair;
    fail_detail_t fail;
    logic [MEM_ADDR_WIDTH-1:0] address;
    logic [MACRO_W-1:0] macro;
  } mbist_detail_t;

  typedef struct packed {
    logic [51:0] reserved;
    logic [7:0] windows;
    logic [COUNT_W-1:0] count;
    logic [TEMP_W-1:0] temp;
    logic [FINE_W-1:0] fine;
    logic [COARSE_W-1:0] coarse;
  } osc_detail_t;

  localparam int DETAIL_W = 96;

  // cause bit 4 sits above the online bit, in what was a reserved bit
  typedef struct packed {
    logic [DETAIL_W-1:0] detail;
    logic [7:0] reserved;
    logic cause_high;
    logic online;
    logic [3:0] cause_low;
    logic [1:0] runs;
    result_status_e status;
    logic [PART_W-1:0] target;
    test_kind_e kind;
    logic [ENTRY_W-1:0] entry;
  } result_record_t;

  function automatic cause_e record_cause(input result_record_t record);
    return cause_e'({record.cause_high, record.cause_low});
  endfunction

  function automatic result_record_t record_with_cause(input result_record_t record,
                                                        input cause_e cause);
    result_record_t updated;
    updated = record;
    updated.cause_high = cause[4];
    updated.cause_low = cause[3:0];
    return updated;
  endfunction

  // test descriptor, the payload of a test record
  // capture procedure of one pattern
  typedef struct packed {
    logic los;
    logic [PULSE_MASK_W-1:0] mask;
  } capture_proc_t;

  typedef capture_proc_t [CAPTURE_ENTRIES-1:0] capture_table_t;

  // entry 1 is the two-pulse launch-on-capture of release 1.0, every other entry one pulse
  localparam capture_table_t CAPTURE_TABLE_RESET = {
    {6{capture_proc_t'{los: 1'b0, mask: 4'b0001}}},
    capture_proc_t'{los: 1'b0, mask: 4'b0011},
    capture_proc_t'{los: 1'b0, mask: 4'b0001}
  };

  typedef struct packed {
    logic [9:0] reserved;
    logic [1:0] capture_count;
    logic [CAPTURE_IDX_W-1:0] capture_first;
    logic at_speed;
    logic reserved_capture;
    logic [SIG_ADDR_W-1:0] sig_base;
    logic [INTERVAL_LOG_W-1:0] interval_log;
    logic [CHAIN_LEN_W-1:0] chain_length;
    logic [PATTERN_W-1:0] patterns;
    logic [PRPG_W-1:0] seed;
  } lbist_fields_t;

  typedef struct packed {
    logic [91:0] reserved;
    logic repair_enable;
    logic [1:0] read_latency;
    logic [BIT_W-1:0] data_width;
    background_e background;
    logic fast_row;
    logic [3:0] column_bits;
    logic [3:0] address_bits;
    logic [MACRO_W-1:0] last_macro;
    logic [MACRO_W-1:0] first_macro;
    logic builtin_program;
    logic [UCODE_ADDR_W-1:0] program_start;
  } mbist_fields_t;

  typedef struct packed {
    logic [62:0] reserved;
    logic [11:0] tolerance;
    logic [15:0] reciprocal;
    logic [WINDOW_W-1:0] window;
    logic [COUNT_W-1:0] target_count;
  } trim_fields_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0] samples;
    logic [WINDOW_W-1:0] window;
    logic [6:0] reserved_window;
    logic [COUNT_W-1:0] pll_high;
    logic [COUNT_W-1:0] pll_low;
    logic [COUNT_W-1:0] osc_high;
    logic [COUNT_W-1:0] osc_low;
  } trace_fields_t;

  typedef union packed {
    lbist_fields_t lbist;
    mbist_fields_t mbist;
    trim_fields_t  trim;
    trace_fields_t trace;
  } kind_fields_t;

  typedef struct packed {
    logic reserved_seed;
    logic [SEED_PERIOD_LOG_W-1:0] seed_period_log;
    logic [SEED_COUNT_W-1:0] seed_count;
    logic [SEED_ADDR_W-1:0] seed_base;
    logic [WDOG_W-1:0] watchdog;
    logic [WEIGHT_W-1:0] weight;
    logic [5:0] reserved_low;
    logic dump;
    logic retry;
    logic online;
    logic offline;
    logic [PART_W-1:0] target;
    test_kind_e kind;
  } test_common_t;

  typedef struct packed {
    kind_fields_t fields;
    test_common_t common;
  } test_desc_t;

  localparam int DESC_W = $bits(test_desc_t);

  // patterns of an LBIST run, the seeded top-up patterns included
  function automatic logic [PATTERN_W-1:0] lbist_total_patterns(input test_desc_t desc);
    logic [PATTERN_W-1:0] seeded;
    seeded = PATTERN_W'(desc.common.seed_count) << desc.common.seed_period_log;
    return desc.fields.lbist.patterns + seeded;
  endfunction

  // slot start and completion
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic run;
    logic online;
    test_desc_t desc;
  } slot_start_t;

  typedef enum logic [1:0] {
    DONE_PASS    = 2'd0,
    DONE_FAIL    = 2'd1,
    DONE_ABORTED = 2'd2,
    DONE_SKIPPED = 2'd3
  } done_status_e;

  typedef struct packed {
    logic [DETAIL_W-1:0] detail;
    logic new_repair;
    cause_e cause;
    done_status_e status;
  } slot_done_t;

  // flash records
  typedef enum logic [7:0] {
    RECORD_TEST       = 8'h01,
    RECORD_SIGNATURES = 8'h02,
    RECORD_MICROCODE  = 8'h03,
    RECORD_XMASK      = 8'h04,
    RECORD_RANGE_MASK = 8'h05,
    RECORD_TRIM_TABLE = 8'h06,
    RECORD_SEED_BLOCK = 8'h07,
    RECORD_CAPTURE_TABLE = 8'h08,
    RECORD_DUMP_BUFFER = 8'h09
  } record_type_e;

  typedef struct packed {
    logic [CRC_W-1:0] crc;
    logic [PAYLOAD_W-1:0] payload;
    logic [7:0] reserved;
    logic [7:0] count;
    logic [7:0] index;
    record_type_e kind;
  } flash_record_t;

  typedef struct packed {
    logic [CRC_W-1:0] crc;
    logic [47:0] reserved_high;
    logic [15:0] seed_count;
    logic [15:0] quiesce_timeout;
    logic [15:0] quiesce_debounce;
    logic [15:0] clksel_timeout;
    logic [15:0] lock_timeout;
    logic [2*NUM_PARTITIONS-1:0] reset_policy;
    logic [3:0] reserved_budget;
    logic [BUDGET_W-1:0] budget;
    logic [6:0] reserved_flags;
    logic bypass;
    logic [7:0] record_count;
    logic [31:0] magic;
  } flash_header_t;

  typedef struct packed {
    logic valid;
    logic [3:0] reserved;
    logic [PART_W-1:0] partition;
    logic [CHAIN_W-1:0] chain;
    logic [PATTERN_W-1:0] last_pattern;
    logic [PATTERN_W-1:0] first_pattern;
  } range_entry_t;

  // march microcode
  typedef enum logic [1:0] {
    ELEMENT_ONE_PORT = 2'd0,
    ELEMENT_TWO_PORT = 2'd1,
    ELEMENT_TCAM     = 2'd2,
    ELEMENT_BIT_WALK = 2'd3
  } march_element_e;

  typedef enum logic [1:0] {
    ACTION_WRITE  = 2'd0,
    ACTION_READ   = 2'd1,
    ACTION_SEARCH = 2'd2
  } march_action_e;

  // plane of a read or write
  localparam logic [1:0] PLANE_DATA = 2'd0;
  localparam logic [1:0] PLANE_MASK = 2'd1;

  // expected outcome of a search
  typedef enum logic [1:0] {
    OUTCOME_MISS            = 2'd0,
    OUTCOME_HIT_MULTI       = 2'd1,
    OUTCOME_HIT_SINGLE      = 2'd2,
    OUTCOME_HIT_MULTI_BELOW = 2'd3
  } search_outcome_e;

  // plane for reads and writes, outcome for searches
  typedef struct packed {
    logic [1:0] mode;
    logic invert;
    march_action_e action;
  } march_op_t;

  localparam int MARCH_OPS = 8;

  typedef struct packed {
    march_op_t [MARCH_OPS-1:0] ops;
    logic end_flag;
    logic solid;
    march_element_e element;
    logic [2:0] last_op;
    logic down;
  } march_instr_t;

  localparam int INSTR_W = $bits(march_instr_t);

  // repair words
  typedef struct packed {
    logic valid;
    logic [BIT_W-1:0] bit_index;
  } spare_column_t;

  typedef struct packed {
    logic valid;
    logic [MEM_ADDR_WIDTH-1:0] row;
  } spare_row_t;

  typedef struct packed {
    spare_column_t [SPARE_COLUMNS-1:0] columns;
    spare_row_t [SPARE_ROWS-1:0] rows;
  } repair_t;

  localparam int REPAIR_W = $bits(repair_t);

  typedef struct packed {
    logic [CRC_W-1:0] crc;
    logic [23:0] reserved_high;
    logic [MACRO_ID_W-1:0] macro;
    logic [63-REPAIR_W:0] reserved_low;
    repair_t repair;
  } fuse_word_t;

  localparam int FUSE_W = $bits(fuse_word_t);

  // reasons a fuse word is dropped at load
  typedef struct packed {
    logic conflict;
    logic macro;
    logic row;
    logic column;
    logic reserved;
    logic crc;
  } fuse_reject_t;

  typedef struct packed {
    logic [TEMP_W-1:0]   temp;
    logic [FINE_W-1:0]   fine;
    logic [COARSE_W-1:0] coarse;
  } trim_codes_t;

  // march to repair stream
  typedef enum logic [1:0] {
    FAIL_WORD = 2'd0,
    FAIL_MACRO_END = 2'd1,
    FAIL_RUN_END = 2'd2
  } fail_kind_e;

  // A fail word of a search carries its search_result_t in the low bits. A
  // fail word marked uncovered never reaches the CAM, and a run end marked
  // uncovered had a failure that repair cannot cover.
  typedef struct packed {
    logic run_failed;
    logic [MEM_DATA_WIDTH-1:0] bits;
    logic [MEM_ADDR_WIDTH-1:0] address;
    logic [MACRO_W-1:0] macro;
    logic search;
    logic uncovered;
    logic run_passed;
    fail_kind_e kind;
  } fail_entry_t;

  typedef struct packed {
    logic new_repair;
    logic cam_overflow;
    repair_outcome_e outcome;
  } repair_rsp_t;

  // fault sources
  typedef enum int unsigned {
    FAULT_LBIST_FAIL      = 0,
    FAULT_LBIST_TIMEOUT   = 1,
    FAULT_MBIST_FAIL      = 2,
    FAULT_MBIST_TIMEOUT   = 3,
    FAULT_OSC_FAIL        = 4,
    FAULT_OSC_TIMEOUT     = 5,
    FAULT_BOOT_FALLBACK   = 6,
    FAULT_BOOT_WATCHDOG   = 7,
    FAULT_FUSE_CRC        = 8,
    FAULT_LOCK_TIMEOUT    = 9,
    FAULT_LOCK_LOSS       = 10,
    FAULT_CLKSEL_TIMEOUT  = 11,
    FAULT_QUIESCE_TIMEOUT = 12,
    FAULT_QUIESCE_LOSS    = 13,
    FAULT_KEY_SEQUENCE    = 14,
    FAULT_PARITY          = 15,
    FAULT_CAPTURE_TIMEOUT = 16,
    FAULT_DUMP            = 17
  } fault_source_e;

  localparam int NUM_FAULT_SRC = 18;

  typedef logic [NUM_FAULT_SRC-1:0] fault_vec_t;

  // boot
  typedef enum logic [3:0] {
    BOOT_CAUSE_NONE          = 4'd0,
    BOOT_CAUSE_AXI_ERROR     = 4'd1,
    BOOT_CAUSE_HEADER_CRC    = 4'd2,
    BOOT_CAUSE_HEADER_FIELD  = 4'd3,
    BOOT_CAUSE_RECORD_CRC    = 4'd4,
    BOOT_CAUSE_RECORD_TYPE   = 4'd5,
    BOOT_CAUSE_RANGE         = 4'd6,
    BOOT_CAUSE_OFFLINE_COUNT = 4'd7,
    BOOT_CAUSE_WATCHDOG      = 4'd8,
    BOOT_CAUSE_SEED_CRC      = 4'd9,
    BOOT_CAUSE_SEED_ORDER    = 4'd10,
    BOOT_CAUSE_SEED_FIELD    = 4'd11
  } boot_cause_e;

  typedef struct packed {
    logic [ENTRY_W:0] entries;
    logic [7:0] failed_index;
    boot_cause_e cause;
    logic bypass;
    logic fallback;
    logic valid;
    logic done;
  } boot_status_t;

  // dump buffer, from the dump registers or the dump buffer record
  localparam int DUMP_LIMIT_W = 21;
  localparam int DUMP_TIMEOUT_W = 16;
  localparam int DUMP_SLOT_BYTES = 128;
  localparam int DUMP_HEADER_BEATS = 4;
  localparam int DUMP_BURST_BEATS = 16;
  localparam int DUMP_FIFO_WORDS = 32;
  localparam int DUMP_MAX_OUTSTANDING = 4;
  localparam int DUMP_LIMIT_MAX = 1 << 20;
  localparam logic [31:0] DUMP_MAGIC = 32'h4D42_4450;
  localparam logic [DUMP_TIMEOUT_W-1:0] DUMP_TIMEOUT_RESET = 16'h0400;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_ADDR_W-1:0] size;
    logic [DUMP_LIMIT_W-1:0] limit;
    logic [DUMP_TIMEOUT_W-1:0] timeout;
  } dump_config_t;

  localparam dump_config_t DUMP_CONFIG_RESET = '{
    base: '0,
    size: '0,
    limit: '0,
    timeout: DUMP_TIMEOUT_RESET
  };

  // dump buffer record payload
  typedef struct packed {
    logic [79:0] reserved;
    logic [DUMP_TIMEOUT_W-1:0] timeout;
    logic [31:0] limit;
    logic [31:0] size;
    logic [31:0] base;
  } dump_record_t;

  typedef struct packed {
    dump_config_t dump;
    logic [15:0] quiesce_timeout;
    logic [15:0] quiesce_debounce;
    logic [15:0] clksel_timeout;
    logic [15:0] lock_timeout;
    logic [2*NUM_PARTITIONS-1:0] reset_policy;
    logic [BUDGET_W-1:0] budget;
  } boot_config_t;

  // sessions
  typedef enum logic [2:0] {
    SESSION_RESET   = 3'd0,
    SESSION_BOOT    = 3'd1,
    SESSION_OFFLINE = 3'd2,
    SESSION_IDLE    = 3'd3,
    SESSION_ONLINE  = 3'd4,
    SESSION_CLOSING = 3'd5
  } session_state_e;

  localparam int ONLINE_TARGET_W = 5;
  localparam int ONLINE_TARGET_CLOCK = NUM_PARTITIONS;

  // configuration from the register block
  typedef struct packed {
    logic [BUDGET_W-1:0] budget;
    logic [15:0] quiesce_debounce;
    logic [15:0] quiesce_timeout;
    logic [15:0] lock_timeout;
    logic [15:0] clksel_timeout;
    logic [2*NUM_PARTITIONS-1:0] reset_policy;
    logic [2*NUM_FAULT_SRC-1:0] fault_class;
    fault_vec_t fault_irq_enable;
    logic session_irq_enable;
    logic queue_irq_enable;
    logic [RQ_LEVEL_W-1:0] queue_threshold;
    logic fuse_program_enable;
  } config_t;

  typedef struct packed {
    logic [ONLINE_TARGET_W-1:0] target;
    logic valid;
  } online_cmd_t;

  // memory macro shapes
  localparam int MACRO_SHAPES_MAX = 8;

  typedef struct packed {
    int depth;
    int width;
  } macro_shape_t;

  typedef macro_shape_t [MACRO_SHAPES_MAX-1:0] macro_table_t;

  // shape with the fewest allocated bits, then the fewest macros
  // Entries of zero depth or width are unused.
  function automatic int pick_ram_macro(input macro_table_t shapes, input int depth,
                                        input int width);
    int best = 0;
    longint best_bits = 0;
    int best_count = 0;
    for (int kind = 0; kind < MACRO_SHAPES_MAX; kind++) begin
      if (shapes[kind].depth > 0 && shapes[kind].width > 0) begin
        int rows = (depth + shapes[kind].depth - 1) / shapes[kind].depth;
        int cols = (width + shapes[kind].width - 1) / shapes[kind].width;
        longint bits = longint'(rows * cols) * shapes[kind].depth * shapes[kind].width;
        if (best_count == 0 || bits < best_bits ||
            (bits == best_bits && rows * cols < best_count)) begin
          best = kind;
          best_bits = bits;
          best_count = rows * cols;
        end
      end
    end
    return best;
  endfunction

  // register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_KEY = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_BOOT_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_SESSION_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_SESSION_CTRL = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_BUDGET = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_RESET_POLICY = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_CLASS0 = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_CLASS1 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_IRQ_EN = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_INJECT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT_STATUS = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_RQ_STATUS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_RQ_THRESHOLD = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_RQ_DATA0 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_RQ_DATA1 = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_RQ_DATA2 = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_RQ_DATA3 = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_RQ_POP = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_PARITY_INJECT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_QUIESCE_CFG = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_CLOCK_CFG = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_FUSE_CTRL = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_FUSE_STATUS = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_TRIM_STATUS = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE_TABLE0 = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE_TABLE1 = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_DUMP_BASE = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_DUMP_SIZE = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_DUMP_LIMIT = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_DUMP_TIMEOUT = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_DUMP_PTR = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_DUMP_STATUS = 12'h08C;

  localparam logic [31:0] ID_VALUE = 32'h4D42_0100;

  // field widths
  localparam int QUIESCE_DEBOUNCE_W = 16;
  localparam int QUIESCE_TIMEOUT_W = 16;
  localparam int TRIM_TOLERANCE_W = 12;
  localparam int FUSE_PAYLOAD_W = FUSE_W - CRC_W;

  // result queue pop
  localparam int RQ_SEQ_W = 8;
  localparam int RQ_SEQ_LSB = 16;

  // jtag
  localparam int JTAG_IR_W = 5;
  localparam logic [JTAG_IR_W-1:0] JTAG_IR_CAPTURE = 5'b00001;
  localparam logic [JTAG_IR_W-1:0] JTAG_IR_IDCODE = 5'b00001;
  localparam logic [JTAG_IR_W-1:0] JTAG_IR_DBG_CTRL = 5'b01000;
  localparam logic [JTAG_IR_W-1:0] JTAG_IR_DBG_ACCESS = 5'b01001;
  localparam logic [JTAG_IR_W-1:0] JTAG_IR_BYPASS = 5'b11111;
  localparam logic [31:0] JTAG_IDCODE_DEFAULT = 32'h14D4_2001;

  typedef enum logic [3:0] {
    TAP_RESET      = 4'd0,
    TAP_IDLE       = 4'd1,
    TAP_SELECT_DR  = 4'd2,
    TAP_CAPTURE_DR = 4'd3,
    TAP_SHIFT_DR   = 4'd4,
    TAP_EXIT1_DR   = 4'd5,
    TAP_PAUSE_DR   = 4'd6,
    TAP_EXIT2_DR   = 4'd7,
    TAP_UPDATE_DR  = 4'd8,
    TAP_SELECT_IR  = 4'd9,
    TAP_CAPTURE_IR = 4'd10,
    TAP_SHIFT_IR   = 4'd11,
    TAP_EXIT1_IR   = 4'd12,
    TAP_PAUSE_IR   = 4'd13,
    TAP_EXIT2_IR   = 4'd14,
    TAP_UPDATE_IR  = 4'd15
  } tap_state_e;

  // debug data registers
  localparam int DBG_IDCODE_W = 32;
  localparam int DBG_CTRL_W = 32;
  localparam int DBG_ACCESS_W = 46;
  localparam logic [3:0] DBG_VERSION = 4'd1;
  localparam int DBG_CTRL_LENGTH_LSB = 4;
  localparam int DBG_CTRL_BUSY_BIT = 16;
  localparam int DBG_CTRL_OUTSTANDING_BIT = 17;
  localparam int DBG_CTRL_CLEAR_BIT = 31;
  localparam int DBG_OP_LSB = 0;
  localparam int DBG_STATUS_LSB = 2;
  localparam int DBG_ADDR_LSB = 2;
  localparam int DBG_DATA_LSB = 14;

  typedef enum logic [1:0] {
    DBG_OP_NONE     = 2'd0,
    DBG_OP_READ     = 2'd1,
    DBG_OP_WRITE    = 2'd2,
    DBG_OP_RESERVED = 2'd3
  } dbg_op_e;

  typedef enum logic [2:0] {
    DBG_STATUS_NONE     = 3'd0,
    DBG_STATUS_DONE     = 3'd1,
    DBG_STATUS_ERROR    = 3'd2,
    DBG_STATUS_BUSY     = 3'd3,
    DBG_STATUS_DISABLED = 3'd4,
    DBG_STATUS_RESET    = 3'd5
  } dbg_status_e;

  // bridge payloads, tck to core and back
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] data;
  } dbg_request_t;

  typedef struct packed {
    dbg_status_e           status;
    logic [APB_DATA_W-1:0] data;
  } dbg_answer_t;

  // register block debug port
  typedef struct packed {
    logic                  error;
    logic [APB_DATA_W-1:0] data;
  } dbg_response_t;

endpackage
