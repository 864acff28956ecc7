// Yarram-SDA shared definitions

package yr_pkg;

  // Tenants, sequences and pages
  localparam int unsigned NUM_TENANTS = 16;
  localparam int unsigned TENANT_W = 4;
`ifdef YR_REDUCED
  localparam int unsigned NUM_SEQS = 64;
  localparam int unsigned NUM_PAGES = 16384;
`else
  localparam int unsigned NUM_SEQS = 512;
  localparam int unsigned NUM_PAGES = 65536;
`endif
  localparam int unsigned SEQ_W = $clog2(NUM_SEQS);
  localparam int unsigned PAGE_W = $clog2(NUM_PAGES);
  localparam int unsigned POOL_PAGES_W = PAGE_W + 1;
  localparam int unsigned PAGE_TOKENS = 16;
  localparam int unsigned SLOT_IN_PAGE_W = 4;
  localparam int unsigned MAX_TOKENS = 32768;
  localparam int unsigned LEN_W = 16;
  localparam int unsigned MAX_SEQ_PAGES = 2048;
  localparam int unsigned BLOCK_W = 11;
  localparam int unsigned NUM_FREE_LISTS = 16;
  localparam int unsigned LIST_W = 4;
  localparam int unsigned COUNT_W = 8;
  localparam logic [COUNT_W-1:0] COUNT_MAX = 8'd255;

  // Attention geometry
  localparam int unsigned HEAD_DIM = 128;
  localparam int unsigned MAX_NODES = 64;
  localparam int unsigned NODE_W = 6;
  localparam int unsigned NODE_CNT_W = 7;
  localparam int unsigned MAX_ROWS = 64;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned GROUP_TOKENS = 4;
  localparam int unsigned NUM_CONTEXTS = 4;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned BF16_W = 16;
  localparam int unsigned FP32_W = 32;
  localparam int unsigned ROW_BITS = HEAD_DIM * BF16_W;
  localparam int unsigned ACC_ROW_BITS = HEAD_DIM * FP32_W;

  // Memory layout in bytes
  localparam int unsigned ROW_BYTES = 256;
  localparam int unsigned KV_HALF_BYTES = 4096;
  localparam int unsigned PAGE_BYTES = 8192;
  localparam int unsigned TABLE_BYTES = 4096;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned SAVE_BYTES = 33 * 1024;
  localparam int unsigned MAX_TABLE_SLOTS = 1024;
  localparam int unsigned SLOT_W = 10;
  localparam int unsigned RING_IDX_W = 12;
  localparam int unsigned MAX_RING_ENTRIES = 4096;

  // Block-table cache
  localparam int unsigned BT_LINE_ENTRIES = 16;
  localparam int unsigned BT_LINES = 256;
  localparam int unsigned BT_WAYS = 4;
  localparam int unsigned BT_SETS = 64;
  localparam int unsigned BT_SET_W = 6;
  localparam int unsigned BT_LINE_IDX_W = 7;
  localparam int unsigned BT_LINE_BITS = BT_LINE_ENTRIES * PAGE_W;

  // AXI4 manager
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_RID_W = 4;
  localparam int unsigned AXI_WID_W = 3;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned NUM_RD_TAGS = 16;
  localparam int unsigned NUM_WR_TAGS = 8;
  localparam int unsigned MAX_BURST_BEATS = 64;
  localparam int unsigned BEATS_W = 6;
  localparam int unsigned STREAM_TAGS_MAX = 12;
  localparam int unsigned STREAM_TAGS_HELD = 9;
  localparam int unsigned STREAM_TAGS_LOADING = 6;
  // Read tag that only a descriptor fetch may take
  localparam int unsigned RD_DESC_TAG = NUM_RD_TAGS - 1;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_QOS_W = 4;

  // Access classes, each with its own PROT, CACHE and QOS
  typedef enum logic [2:0] {
    ACCESS_OPERAND = 3'd0,
    ACCESS_TABLE   = 3'd1,
    ACCESS_SAVE    = 3'd2,
    ACCESS_RING    = 3'd3,
    ACCESS_CPL     = 3'd4
  } access_kind_e;
  localparam int unsigned NUM_ACCESS_KINDS = 5;

  typedef struct packed {
    access_kind_e kind;
    logic         urgent;
  } access_sel_t;

  typedef struct packed {
    logic [AXI_PROT_W-1:0]  prot;
    logic [AXI_CACHE_W-1:0] cache;
    logic [AXI_QOS_W-1:0]   qos;
  } axi_attr_t;

  typedef struct packed {
    axi_attr_t [NUM_ACCESS_KINDS-1:0] kind;
    logic [AXI_QOS_W-1:0]             urgent_qos;
  } axi_attr_cfg_t;

  // Reorder buffer
  localparam int unsigned ROB_WORD_W = 1024;
  localparam int unsigned ROB_WORDS = 256;
  localparam int unsigned ROB_BEATS_PER_WORD = ROB_WORD_W / AXI_DATA_W;
  localparam int unsigned ROB_WORDS_PER_TAG = MAX_BURST_BEATS / ROB_BEATS_PER_WORD;

  // AXI4-Lite subordinate
  localparam int unsigned AXIL_ADDR_W = 17;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [TENANT_W-1:0] tenant_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  // Commands
  typedef enum logic [7:0] {
    OP_SEQ_NEW = 8'd1,
    OP_APPEND  = 8'd2,
    OP_FORK    = 8'd3,
    OP_TREE    = 8'd4,
    OP_ACCEPT  = 8'd5,
    OP_FREE    = 8'd6
  } opcode_e;

  typedef enum logic [7:0] {
    ST_OK                = 8'd0,
    ST_QUOTA_EXCEEDED    = 8'd1,
    ST_POOL_EMPTY        = 8'd2,
    ST_FOREIGN_SEQUENCE  = 8'd3,
    ST_MALFORMED_TREE    = 8'd4,
    ST_COUNT_OVERFLOW    = 8'd5,
    ST_AXI_ERROR         = 8'd6,
    ST_MALFORMED_COMMAND = 8'd7
  } status_e;

  typedef enum logic [1:0] {
    LOCK_IDLE     = 2'd0,
    LOCK_BUSY     = 2'd1,
    LOCK_READING  = 2'd2,
    LOCK_DRAINING = 2'd3
  } lock_e;

  // Submission descriptor, 64 bytes, byte 0 in bits [7:0]
  typedef struct packed {
    logic [127:0] reserved;
    logic [63:0]  addr4;
    logic [63:0]  addr3;
    logic [63:0]  addr2;
    logic [63:0]  addr1;
    logic [63:0]  addr0;
    logic [15:0]  count;
    logic [15:0]  arg;
    logic [15:0]  seq;
    logic [7:0]   grp;
    logic [7:0]   opcode;
  } desc_t;

  // Completion entry, 16 bytes, byte 0 in bits [7:0]
  typedef struct packed {
    logic [55:0] reserved;
    logic [7:0]  flags;
    logic [15:0] length;
    logic [15:0] seq;
    logic [7:0]  opcode;
    logic [7:0]  status;
    logic [15:0] index;
  } cpl_t;

  localparam int unsigned CPL_FLAG_PHASE = 0;

  // Decoded command from the ring front end
  typedef struct packed {
    opcode_e   opcode;
    tenant_t   tenant;
    ring_idx_t index;
    seq_t      seq;
    seq_t      seq2;
    len_t      count;
    logic [NODE_CNT_W-1:0] grp;
    slot_t     slot;
    logic [63:0] path;
    addr_t     addr0;
    addr_t     addr1;
    addr_t     addr2;
    addr_t     addr3;
    addr_t     addr4;
    len_t      length;
  } cmd_t;

  // Command outcome to the completion unit; seq is the descriptor's field as read
  typedef struct packed {
    tenant_t     tenant;
    ring_idx_t   index;
    opcode_e     opcode;
    logic [15:0] seq;
    status_e   status;
    len_t      length;
  } done_t;

  // Page ticket through the stream
  typedef struct packed {
    ctx_t                  ctx;
    tenant_t               tenant;
    logic [ROW_W-1:0]      rows_m1;
    logic [4:0]            tokens;
    logic                  tree;
    logic [NODE_W-1:0]     node_base;
    logic                  first;
    logic                  last;
  } ticket_t;

  // Read clients of the AXI read path
  typedef enum logic [2:0] {
    RD_STREAM = 3'd0,
    RD_SETUP  = 3'd1,
    RD_DESC   = 3'd2,
    RD_CFILL  = 3'd3,
    RD_WALK   = 3'd4,
    RD_KVW    = 3'd5
  } rd_client_e;
  localparam int unsigned NUM_RD_CLIENTS = 6;

  typedef struct packed {
    addr_t                addr;
    logic [BEATS_W-1:0]   beats_m1;
  } rd_req_t;

  // One reorder-buffer word of up to four beats
  typedef struct packed {
    logic [ROB_WORD_W-1:0] data;
    logic [1:0]            beats_m1;
    logic                  last;
    logic                  err;
  } rd_word_t;

  // Write clients of the AXI write port
  typedef enum logic [2:0] {
    WR_CPL   = 3'd0,
    WR_SPILL = 3'd1,
    WR_OUT   = 3'd2,
    WR_WB    = 3'd3,
    WR_WALK  = 3'd4,
    WR_KVW   = 3'd5
  } wr_client_e;
  localparam int unsigned NUM_WR_CLIENTS = 6;
  localparam int unsigned WR_COOKIE_W = 8;

  typedef struct packed {
    addr_t                    addr;
    logic [BEATS_W-1:0]       beats_m1;
    logic [WR_COOKIE_W-1:0]   cookie;
  } wr_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wr_beat_t;

  typedef struct packed {
    logic [WR_COOKIE_W-1:0] cookie;
    logic                   err;
  } wr_rsp_t;

  // Sequence table entry as seen by its users
  typedef struct packed {
    logic                  live;
    lock_e                 lock;
    logic                  fault;
    tenant_t               tenant;
    len_t                  length;
    logic [NODE_CNT_W-1:0] draft;
    slot_t                 slot;
    logic [LIST_W-1:0]     list_offset;
  } seq_entry_t;

  // Sequence table update; each write flag selects the fields taken from entry, and
  // unless_draining drops the whole update when the sequence is DRAINING
  typedef struct packed {
    seq_t       seq;
    logic       unless_draining;
    logic       write_fields;
    logic       write_lock;
    logic       write_live;
    logic       write_fault;
    seq_entry_t entry;
  } seq_upd_t;

  // Command handed to an executing unit with the entry read at dispatch
  typedef struct packed {
    cmd_t       cmd;
    seq_entry_t entry;
  } dispatch_t;

  // Block-table cache access
  typedef struct packed {
    logic   write;
    logic   no_fill;
    seq_t   seq;
    slot_t  slot;
    block_t block;
    page_t  page;
  } bt_req_t;

  typedef struct packed {
    page_t page;
    logic  err;
  } bt_rsp_t;

  // Touch of a table line ahead of its first read, with no answer
  typedef struct packed {
    seq_t                     seq;
    slot_t                    slot;
    logic [BT_LINE_IDX_W-1:0] line;
  } bt_touch_t;

  // Table-walk probe of the cache and its write-back buffer
  typedef struct packed {
    logic                     invalidate;
    seq_t                     seq;
    logic [BT_LINE_IDX_W-1:0] line;
  } bt_probe_req_t;

  typedef struct packed {
    logic                   hit;
    logic [BT_LINE_BITS-1:0] data;
  } bt_probe_rsp_t;

  // Stream page request from the scheduler to the KV fetch unit
  typedef struct packed {
    ctx_t                  ctx;
    tenant_t               tenant;
    seq_t                  seq;
    slot_t                 slot;
    logic                  tree;
    block_t                block;
    addr_t                 key_addr;
    addr_t                 value_addr;
    logic [4:0]            tokens;
    logic [NODE_W-1:0]     node_base;
    logic [ROW_W-1:0]      rows_m1;
    logic                  first;
    logic                  last;
  } page_req_t;

  // Page that the KV fetch unit refused
  typedef struct packed {
    ctx_t    ctx;
    status_e status;
  } page_fail_t;

  // Draft-row copy requested by job setup
  typedef struct packed {
    tenant_t               tenant;
    seq_t                  seq;
    seq_entry_t            entry;
    addr_t                 key_addr;
    addr_t                 value_addr;
    logic [NODE_CNT_W-1:0] nodes;
  } scratch_req_t;

  typedef enum logic [1:0] {
    SCRATCH_RESERVED = 2'd0,
    SCRATCH_WRITTEN  = 2'd1,
    SCRATCH_RELEASED = 2'd2
  } scratch_event_e;

  typedef struct packed {
    seq_t           seq;
    scratch_event_e event_kind;
    status_e        status;
  } scratch_rsp_t;

  // Steps of a KV write command context
  typedef enum logic [5:0] {
    KV_IDLE,
    KV_START,
    KV_LOOK,
    KV_DEC,
    KV_LAST_COUNT,
    KV_LAST_COUNT_WAIT,
    KV_RESERVE,
    KV_RESERVE_WAIT,
    KV_COW_TAKE,
    KV_COW_TAKE_WAIT,
    KV_COW_COPY,
    KV_COW_DRAIN,
    KV_COW_SWITCH,
    KV_COW_SWITCH_WAIT,
    KV_COW_DEC,
    KV_COW_DEC_WAIT,
    KV_BLOCK,
    KV_TAKE,
    KV_TAKE_WAIT,
    KV_TABLE,
    KV_TABLE_WAIT,
    KV_RUN,
    KV_DRAIN,
    KV_MOVE,
    KV_MOVE_RUN,
    KV_MOVE_DRAIN,
    KV_TRIMMED,
    KV_UNDO,
    KV_UNDO_COW,
    KV_UNDO_COW_WAIT,
    KV_UNDO_LOST,
    KV_UNDO_LOST_WAIT,
    KV_UNDO_PAGES,
    KV_RECALL,
    KV_UNDONE,
    KV_RELEASE,
    KV_RELEASE_WAIT,
    KV_UPDATE,
    KV_REPORT,
    KV_PUSH
  } kv_step_e;

  // Job retire notice
  typedef struct packed {
    tenant_t tenant;
    seq_t    seq;
  } retire_t;

  // Page allocator requests
  localparam int unsigned NUM_COUNT_LANES = 4;
  localparam int unsigned PAGE_ENTRY_W = PAGE_W - LIST_W;

  typedef enum logic {
    RSV_RESERVE = 1'b0,
    RSV_RELEASE = 1'b1
  } reserve_op_e;

  typedef struct packed {
    reserve_op_e              op;
    tenant_t                  tenant;
    logic [POOL_PAGES_W-1:0]  pages;
  } reserve_req_t;

  typedef struct packed {
    status_e status;
  } reserve_rsp_t;

  typedef struct packed {
    tenant_t            tenant;
    logic [LIST_W-1:0]  list;
  } alloc_req_t;

  typedef enum logic [1:0] {
    CNT_INC = 2'd0,
    CNT_DEC = 2'd1,
    CNT_READ = 2'd2
  } count_op_e;

  typedef struct packed {
    count_op_e op;
    page_t     page;
  } count_req_t;

  typedef struct packed {
    page_t   page;
    count_t  count;
    tenant_t owner;
    logic    overflow;
    logic    released;
    logic    deferred;
  } count_rsp_t;

  // Free list of block i of a sequence
  function automatic logic [LIST_W-1:0] alloc_list(input logic [LIST_W-1:0] offset,
                                                    input logic [LIST_W-1:0] block_low);
    return offset + block_low;
  endfunction

  // Register block
  localparam int unsigned TABLE_SLOTS_W = SLOT_W + 1;
  localparam int unsigned RING_SIZE_W = RING_IDX_W + 1;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned STINT_W = 16;

  typedef logic [POOL_PAGES_W-1:0] page_count_t;
  typedef logic [RING_SIZE_W-1:0] ring_size_t;

  typedef struct packed {
    logic                     enable;
    addr_t                    pool_base;
    page_count_t              pool_pages;
    addr_t                    table_base;
    logic [TABLE_SLOTS_W-1:0] table_slots;
    logic [FP32_W-1:0]        softmax_scale;
    logic [QUANTUM_W-1:0]     quantum;
    logic [STINT_W-1:0]       stint;
    axi_attr_cfg_t            attr;
  } regs_cfg_t;

  typedef struct packed {
    logic                   ring_enable;
    addr_t                  sq_base;
    ring_size_t             sq_size;
    ring_idx_t              sq_tail;
    addr_t                  cq_base;
    ring_size_t             cq_size;
    ring_idx_t              cq_head;
    addr_t                  msi_addr;
    logic [AXIL_DATA_W-1:0] msi_data;
    logic [WEIGHT_W-1:0]    weight;
    page_count_t            reserve;
    page_count_t            limit;
    addr_t                  save_base;
    addr_t                  win_base;
    addr_t                  win_size;
  } tenant_cfg_t;

  typedef struct packed {
    logic msi_error;
    logic cpl_error;
    logic desc_error;
    logic halted;
  } ring_status_t;

  typedef struct packed {
    logic valid;
    seq_t seq;
  } fault_seq_t;

  // Events of one cycle, each counted by its own register. Up to four faults (descriptor fetch,
  // completion write, MSI write and table write-back) and two failed bursts (read and write) can
  // meet in one cycle.
  localparam int unsigned FAULT_COUNT_W = 3;
  localparam int unsigned AXI_ERROR_COUNT_W = 2;

  typedef logic [FAULT_COUNT_W-1:0] fault_count_t;

  typedef struct packed {
    logic                         fill;
    logic                         spill;
    logic [AXI_ERROR_COUNT_W-1:0] axi_error;
    logic                         cpl_error;
    logic                         cpl_written;
    fault_count_t                 fault;
  } reg_events_t;

  // Stream datapath
  localparam int unsigned WORDS_PER_ROW = ROW_BITS / ROB_WORD_W;
  localparam int unsigned GROUP_WORDS = GROUP_TOKENS * WORDS_PER_ROW;
  localparam int unsigned GROUP_WORD_W = $clog2(GROUP_WORDS);
  localparam int unsigned PAGE_GROUPS = PAGE_TOKENS / GROUP_TOKENS;
  localparam int unsigned PAGE_GROUP_W = $clog2(PAGE_GROUPS);
  localparam int unsigned PAGE_TOKEN_CNT_W = $clog2(PAGE_TOKENS + 1);
  localparam int unsigned ROW_BEATS = ROW_BYTES / BEAT_BYTES;
  localparam int unsigned BURST_ROWS = MAX_BURST_BEATS / ROW_BEATS;
  localparam int unsigned OUT_BUF_ROWS = MAX_ROWS;
  localparam int unsigned CTX_RAM_LAT = 1;

  typedef logic [ROW_W-1:0] row_idx_t;

  // Slot of one query row in the array pipeline
  typedef struct packed {
    ctx_t     ctx;
    row_idx_t row;
    logic     fin;
    logic     first;
    logic     group_start;
    logic     page_end;
    logic     pass_end;
    logic     err;
    logic     v_slot;
  } row_tag_t;

  // Row leaving the QK issue stage
  typedef struct packed {
    row_tag_t                tag;
    logic                    tree;
    logic [NODE_W-1:0]       node;
    logic [GROUP_TOKENS-1:0] tokens;
  } qk_issue_t;

  // Loaded group waiting for issue
  typedef struct packed {
    ctx_t                    ctx;
    tenant_t                 tenant;
    row_idx_t                rows_m1;
    logic                    first;
    logic                    page_end;
    logic                    err;
    logic                    tree;
    logic [NODE_W-1:0]       node;
    logic [GROUP_TOKENS-1:0] tokens;
    logic                    v_slot;
  } group_desc_t;

  // Scaled and masked scores of one row, log2 domain
  typedef struct packed {
    row_tag_t                                 tag;
    logic [GROUP_TOKENS-1:0]                  visible;
    logic [GROUP_TOKENS-1:0][FP32_W-1:0]      score;
  } score_row_t;

  // Rescale factor and probabilities of one row
  typedef struct packed {
    row_tag_t                                 tag;
    logic [GROUP_TOKENS-1:0]                  visible;
    logic                                     acc_read;
    logic [FP32_W-1:0]                        alpha;
    logic [GROUP_TOKENS-1:0][FP32_W-1:0]      prob;
  } prob_row_t;

  // V word forwarded to the PV load buffers
  typedef struct packed {
    logic                    slot;
    logic [GROUP_WORD_W-1:0] index;
    logic [ROB_WORD_W-1:0]   data;
  } v_word_t;

  // Finalize request, also passed to the output writer
  typedef struct packed {
    ctx_t     ctx;
    row_idx_t rows_m1;
    addr_t    out;
  } fin_req_t;

  // Page retire and finalize completion
  typedef struct packed {
    ctx_t ctx;
    logic err;
  } stream_done_t;

  // Context access by the scheduler
  typedef struct packed {
    ctx_t                ctx;
    row_idx_t            row;
    logic [ROW_BITS-1:0] data;
  } q_wr_t;

  typedef struct packed {
    ctx_t                 ctx;
    row_idx_t             row;
    logic [MAX_NODES-1:0] mask;
  } mask_wr_t;

  typedef struct packed {
    ctx_t     ctx;
    row_idx_t row;
  } ctx_row_t;

  typedef struct packed {
    logic [FP32_W-1:0] m;
    logic [FP32_W-1:0] l;
    logic              seen;
  } row_stat_t;

  typedef struct packed {
    ctx_t      ctx;
    row_idx_t  row;
    row_stat_t stat;
  } stat_wr_t;

  typedef struct packed {
    ctx_t                    ctx;
    row_idx_t                row;
    logic [ACC_ROW_BITS-1:0] data;
  } acc_wr_t;

  // Softmax stages, counted from the cycle a row enters
  typedef struct packed {
    int unsigned old_ready;
    int unsigned max_join;
    int unsigned max_done;
    int unsigned exp_start;
    int unsigned exp_done;
    int unsigned recip_done;
    int unsigned out;
    int unsigned sum_join;
    int unsigned write;
  } softmax_timing_t;

  // PV stages, counted from the cycle a row enters
  typedef struct packed {
    int unsigned mul_start;
    int unsigned sum_done;
    int unsigned acc_read;
    int unsigned acc_ready;
    int unsigned add_start;
    int unsigned write;
    int unsigned out;
  } pv_timing_t;

  function automatic int unsigned max_of(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic softmax_timing_t softmax_timing(
      int unsigned ram_lat, int unsigned add_lat, int unsigned mul_lat, int unsigned max_lat,
      int unsigned exp2_lat, int unsigned recip_lat);
    softmax_timing_t t;
    t.old_ready = ram_lat + 1;
    t.max_join = max_of(t.old_ready, 2 * max_lat);
    t.max_done = t.max_join + max_lat;
    t.exp_start = t.max_done + add_lat + 1;
    t.exp_done = t.exp_start + exp2_lat;
    t.recip_done = t.old_ready + recip_lat;
    t.out = max_of(t.exp_done, t.recip_done) + 1;
    t.sum_join = t.out + max_of(mul_lat, 2 * add_lat);
    t.write = t.sum_join + add_lat;
    return t;
  endfunction

  // The accumulator banks need an odd read-to-write distance, so an even one gets a register
  function automatic pv_timing_t pv_timing(int unsigned ram_lat, int unsigned add_lat,
                                           int unsigned mul_lat, int unsigned prod_lat,
                                           int unsigned round_lat);
    pv_timing_t t;
    int unsigned span;
    t.mul_start = 1;
    t.sum_done = t.mul_start + prod_lat + 2 * add_lat;
    t.acc_read = (t.sum_done > mul_lat + ram_lat + 1) ? t.sum_done - mul_lat - ram_lat - 1 : 0;
    t.acc_ready = t.acc_read + ram_lat + 1;
    t.add_start = max_of(t.sum_done, t.acc_ready + mul_lat);
    span = t.add_start + add_lat - t.acc_read;
    t.write = t.add_start + add_lat + ((span & 1) ^ 1);
    t.out = t.add_start + add_lat + round_lat;
    return t;
  endfunction

  // Fewest cycles between two group starts, even, so that each row's statistics and
  // accumulator are written before the next group reads them
  function automatic int unsigned stream_group_cycles(int unsigned stat_write,
                                                      int unsigned acc_read,
                                                      int unsigned acc_write);
    int unsigned gap;
    gap = max_of(stat_write + 1, acc_write - acc_read + 1);
    return gap + (gap & 1);
  endfunction

endpackage
